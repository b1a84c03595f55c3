// =============================================================================
// tb_tests_mesh.svh : tests of the reduced mesh build
// =============================================================================

class tb_mesh_tests extends tb_reboot;
  // Arrival of the last control cell seen on each wire, by sending device
  longint ctrl_due_seen[TB_DEVS][TB_LINKS];

  function new(virtual tb_ctl_if #(.DEVS(TB_DEVS)) ctl_if, virtual tb_apb_if apb0, virtual tb_apb_if apb1);
    super.new(ctl_if, apb0, apb1);
    for (int d = 0; d < TB_DEVS; d++)
      for (int l = 0; l < TB_LINKS; l++) ctrl_due_seen[d][l] = -1;
  endfunction

  virtual task run_feature(string name, output bit found);
    found = 1;
    case (name)
      "mesh_random":    test_mesh_random();
      "mesh_link_fail": test_mesh_link_fail();
      "mesh_reset_one": test_mesh_reset_one();
      default:          super.run_feature(name, found);
    endcase
  endtask

  function mesh_model mesh();
    mesh_model m;
    void'($cast(m, fe));
    return m;
  endfunction

  // The mesh has no fabric queue, so a Sync request is booked once, while
  // on the wire, at the cycle it reaches the peer. The model may take a
  // word off the wire before this runs in the same cycle.
  virtual function void note_requests();
    mesh_model m;
    m = mesh();
    for (int s = 0; s < TB_DEVS; s++)
      for (int l = 0; l < TB_LINKS; l++)
        foreach (m.in_flight[s][l][i]) begin
          mesh_word_t w;
          w = m.in_flight[s][l][i];
          if (w.kind != FT_CTRL || w.due <= ctrl_due_seen[s][l]) continue;
          ctrl_due_seen[s][l] = w.due;
          if (carries(w.frame, MSG_SYNC_REQ, dev_id[s])) request_at[m.peer(s)].push_back(w.due);
        end
  endfunction

  // Packets delivered per (source, destination) pair since the given counts
  function void pairs_delivered(output longint count[TB_DEVS][TB_DEVS]);
    for (int s = 0; s < TB_DEVS; s++)
      for (int d = 0; d < TB_DEVS; d++) count[s][d] = sb.delivered_pair[s][d];
  endfunction

  // Every pair, the own device through the loopback included, must have
  // delivered packets since the snapshot
  function void check_pairs_moved(longint snapshot[TB_DEVS][TB_DEVS], string when);
    for (int s = 0; s < TB_DEVS; s++)
      for (int d = 0; d < TB_DEVS; d++)
        if (sb.delivered_pair[s][d] == snapshot[s][d])
          tb_log::error($sformatf("no packet from device %0d to device %0d delivered %s", dev_id[s], dev_id[d], when));
  endfunction

  // Random traffic both ways and to the own ports, with egress backpressure
  // and xoff, over links skewed up to the specification's 600 cycles
  task test_mesh_random();
    longint snapshot[TB_DEVS][TB_DEVS];
    bring_up(8, 600);
    pairs_delivered(snapshot);
    backpressure(700, 5, 3);
    for (int d = 0; d < TB_DEVS; d++) begin
      traffic(d, scaled(500), 1, 1);
      ing[d].cfg.unmapped_permille = 10;
    end
    wait_drivers_idle();
    drain();
    check_pairs_moved(snapshot, "under random traffic");
    end_of_test();
  endtask

  // One link of the group fails with cells on the wire and comes back. The
  // other three carry the traffic meanwhile, and the returned link carries
  // data again.
  task test_mesh_link_fail();
    longint snapshot[TB_DEVS][TB_DEVS];
    longint lost_before;
    longint cells_before;
    int l;
    faults = 1;
    bring_up(6, 600);

    // A flow status ON lost with the link is repaired only by the walker,
    // which takes 1,024 steps of STATUS_INTERVAL. A step of 16 cycles lets
    // the drain outlast one round.
    for (int d = 0; d < TB_DEVS; d++) reg_write(d, R_STATUS_INTERVAL, 16);
    backpressure(900, 2, 0);
    for (int d = 0; d < TB_DEVS; d++) begin
      traffic(d, -1, 1, 1);
      ing[d].cfg.len_mode = LEN_RANGE;
      ing[d].cfg.len_min = 64;
      ing[d].cfg.len_max = 3000;
      ing[d].cfg.gap_permille = 0;
    end
    wait_cycles(4000 + rng.range(0, 1000));

    l = rng.range(0, TB_LINKS - 1);
    lost_before = mesh().cells_in_flight_lost;
    fe.fail_link(rng.range(0, TB_DEVS - 1), l, rng.range(1000, 3000));
    for (int d = 0; d < TB_DEVS; d++) link_bounced[d][l] = 1;
    wait_cycles(2);
    if (mesh().cells_in_flight_lost == lost_before)
      tb_log::error($sformatf("link %0d failed with no cell on the wire", l));
    pairs_delivered(snapshot);
    wait_cycles(3000);
    check_pairs_moved(snapshot, $sformatf("while link %0d was down", l));

    while (!fe.up[0][l]) wait_cycles(16);
    cells_before = mesh().cells_out[0][l] + mesh().cells_out[1][l];
    pairs_delivered(snapshot);
    wait_cycles(4000);
    if (mesh().cells_out[0][l] + mesh().cells_out[1][l] == cells_before)
      tb_log::error($sformatf("link %0d carried no cell in 4,000 cycles after it came back", l));
    check_pairs_moved(snapshot, $sformatf("after link %0d came back", l));
    for (int d = 0; d < TB_DEVS; d++) ing[d].cfg.remaining = 0;
    wait_drivers_idle();
    sweep();
    drain(18000);
    end_of_test();
    check_protocol_errors();
  endtask

  // A core reset of one device under traffic both ways. The device
  // resynchronizes through Sync and every pair carries traffic again.
  task test_mesh_reset_one();
    longint snapshot[TB_DEVS][TB_DEVS];
    int data;
    int r;
    bring_up(8, 300);
    backpressure(800, 3, 2);
    for (int d = 0; d < TB_DEVS; d++) traffic(d, -1, 1, 1);
    wait_cycles(5000 + rng.range(0, 2000));

    r = rng.range(0, TB_DEVS - 1);
    @(negedge ctl.clk);
    ctl.rst_n[r] = 0;
    ing[r].cfg.enabled = 0;
    reg_read(r, R_ID, data, 1);
    wait_cycles(rng.range(4, 40));
    @(negedge ctl.clk);
    ctl.rst_n[r] = 1;
    first_access_after_core_reset(r);
    read_reset_figures(r);
    configure_device(r);
    wait_synced();
    pairs_delivered(snapshot);
    traffic(r, -1, 1, 1);
    wait_cycles(8000);
    check_pairs_moved(snapshot, "after the core reset");
    for (int d = 0; d < TB_DEVS; d++) ing[d].cfg.remaining = 0;
    wait_drivers_idle();
    drain();
    end_of_test();
    check_protocol_errors();
  endtask
endclass
