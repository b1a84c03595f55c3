// =============================================================================
// tb_tests_loss.svh : peer-loss declaration tests
// =============================================================================

class tb_loss extends tb_gaps;
  localparam int C_CTL_PEER_LOST = 'h10CC;
  localparam int LOSS_OUTAGE     = 8000;    // well past the loss time of 1,024 cycles
  localparam int LOSS_ROUNDS     = 2;

  // Epochs seen on data cells, per sending device and session
  bit     epoch_seen[TB_DEVS][LOSS_ROUNDS+1][4];
  longint stream_cells[int];
  int     session_index;
  bit     epoch_watch;

  function new(virtual tb_ctl_if #(.DEVS(TB_DEVS)) ctl_if, virtual tb_apb_if apb0, virtual tb_apb_if apb1);
    super.new(ctl_if, apb0, apb1);
  endfunction

  virtual task run_feature(string name, output bit found);
    found = 1;
    case (name)
      "peer_loss_twice": test_peer_loss_twice();
      default:           super.run_feature(name, found);
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Epoch watch
  // ---------------------------------------------------------------------------

  function int device_index(int id);
    for (int d = 0; d < TB_DEVS; d++) if (dev_id[d] == id) return d;
    return -1;
  endfunction

  // Every context stream of the fabric model takes the epoch of the cell it
  // was last given, so a stream whose cell count moved shows the epoch that
  // its sender stamps. Loopback cells never reach the fabric.
  task watch_epochs();
    while (epoch_watch) begin
      @(posedge ctl.clk);
      foreach (fe.streams[k]) begin
        int sender;
        int receiver;
        sender = device_index(fe.streams[k].src_dev);
        receiver = device_index(fe.streams[k].dst_dev);
        if (sender < 0 || receiver < 0 || sender == receiver) continue;
        if (stream_cells.exists(k) && stream_cells[k] == fe.streams[k].st_cells) continue;
        stream_cells[k] = fe.streams[k].st_cells;
        epoch_seen[sender][session_index][fe.streams[k].epoch & 3] = 1;
      end
    end
  endtask

  function string epoch_list(int d, int s);
    string text;
    text = "";
    for (int e = 0; e < 4; e++) if (epoch_seen[d][s][e]) text = {text, $sformatf(" %0d", e)};
    return text == "" ? " none" : text;
  endfunction

  // ---------------------------------------------------------------------------
  // Two outages of every link of device 2
  // ---------------------------------------------------------------------------

  // Each outage outlasts the loss time, so both devices declare each other
  // lost and resynchronize once the links are back and the hold-off has
  // passed. The data cells of each session must carry other epochs than
  // those of the session before, at both senders. Traffic stops and drains
  // before each outage, so that no packet is in flight when a peer is
  // declared lost and the delivery check holds exactly.
  task test_peer_loss_twice();
    int lost_before[TB_DEVS];
    int sessions_before;
    int data;
    faults = 1;
    fe.allow_unroutable = 1;
    bring_up(6, 300);
    backpressure(900, 0, 0);
    for (int d = 0; d < TB_DEVS; d++) begin
      traffic(d, -1, 1, 1);
      ing[d].cfg.len_mode = LEN_RANGE;
      ing[d].cfg.len_min = 64;
      ing[d].cfg.len_max = 1500;
      ing[d].cfg.gap_permille = 1000;
      ing[d].cfg.gap_max = 40;
    end

    session_index = 0;
    epoch_watch = 1;
    fork
      watch_epochs();
    join_none
    wait_cycles(4000 + rng.range(0, 1000));

    for (int round = 1; round <= LOSS_ROUNDS; round++) begin
      for (int d = 0; d < TB_DEVS; d++) ing[d].cfg.remaining = 0;
      wait_drivers_idle();
      drain();
      for (int d = 0; d < TB_DEVS; d++) begin
        reg_read(d, C_CTL_PEER_LOST, data);
        lost_before[d] = data;
      end
      sessions_before = fe.sessions[0][1];

      // Outage
      for (int l = 0; l < TB_LINKS; l++) begin
        fe.fail_link(1, l, LOSS_OUTAGE);
        link_bounced[1][l] = 1;
      end
      wait_cycles(LOSS_OUTAGE / 2);
      session_index = round;
      for (int d = 0; d < TB_DEVS; d++) begin
        reg_read(d, C_CTL_PEER_LOST, data);
        if (data == lost_before[d])
          tb_log::error($sformatf("device %0d did not declare its peer lost in outage %0d", dev_id[d], round));
      end

      // Next session
      wait_synced(40000);
      if (fe.sessions[0][1] == sessions_before)
        tb_log::error($sformatf("no new session of devices %0d and %0d after outage %0d", dev_id[0], dev_id[1],
                                round));
      tb_log::info($sformatf("outage %0d: session restarted at cycle %0d, epochs %01h", round,
                             fe.session_start[0][1], fe.ack_epochs[0][1]));
      backpressure(900, 0, 0);
      for (int d = 0; d < TB_DEVS; d++) traffic(d, -1, 1, 1);
      wait_cycles(6000 + rng.range(0, 1000));
    end

    for (int d = 0; d < TB_DEVS; d++) ing[d].cfg.remaining = 0;
    wait_drivers_idle();
    sweep();
    drain();
    epoch_watch = 0;

    for (int d = 0; d < TB_DEVS; d++) begin
      for (int s = 0; s <= LOSS_ROUNDS; s++)
        tb_log::info($sformatf("device %0d session %0d: data cells to its peer with epoch%s", dev_id[d], s,
                               epoch_list(d, s)));
      for (int s = 1; s <= LOSS_ROUNDS; s++) begin
        bit any_now;
        bit any_before;
        any_now = 0;
        any_before = 0;
        for (int e = 0; e < 4; e++) begin
          any_now |= epoch_seen[d][s][e];
          any_before |= epoch_seen[d][s-1][e];
          if (epoch_seen[d][s][e] && epoch_seen[d][s-1][e])
            tb_log::error($sformatf("device %0d sent data cells with epoch %0d in session %0d and in the session before",
                                    dev_id[d], e, s));
        end
        if (!any_now || !any_before)
          tb_log::error($sformatf("device %0d sent no data cell to its peer in session %0d or %0d", dev_id[d], s - 1,
                                  s));
      end
    end
    end_of_test();
  endtask
endclass
