// =============================================================================
// tb_tests_loss.svh : peer-loss declaration tests
// =============================================================================

class tb_loss extends tb_gaps;
  localparam int C_CTL_PEER_LOST = 'h10CC;
  localparam int LOSS_OUTAGE     = 8000;    // well past the loss time of 1,024 cycles
  localparam int LOSS_ROUNDS     = 2;
  localparam int R_LOSS_TIMEOUT  = 'h002C;
  localparam int R_LOSS_TICK     = 'h0030;
  localparam int R_RTT_INTERVAL  = 'h003C;
  localparam int LOSS_SKEW       = 600;     // largest fabric skew of these tests
  localparam int CELL_DELAY      = 1000;    // control cell through the fabric, skew and queues
  localparam int TAIL_CLASS      = 7;

  // Epochs seen on data cells, per sending device and session
  bit     epoch_seen[TB_DEVS][LOSS_ROUNDS+1][4];
  longint stream_cells[int];
  int     session_index;
  bit     epoch_watch;

  // Failures found before the end checks, reported after them
  string  late_errors[$];

  function new(virtual tb_ctl_if #(.DEVS(TB_DEVS)) ctl_if, virtual tb_apb_if apb0, virtual tb_apb_if apb1);
    super.new(ctl_if, apb0, apb1);
  endfunction

  virtual task run_feature(string name, output bit found);
    found = 1;
    case (name)
      "peer_loss_twice":     test_peer_loss_twice();
      "peer_loss_oneway":    test_peer_loss_oneway();
      "peer_loss_tail":      test_peer_loss_tail();
      "reset_in_outage":     test_reset_in_outage();
      default:               super.run_feature(name, found);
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

  // ---------------------------------------------------------------------------
  // Outage helpers
  // ---------------------------------------------------------------------------

  // An isolation miss is reported after the end checks, so that any other
  // failure of the run names it
  function void late_error(string msg);
    tb_log::info({"reported after the end checks: ", msg});
    late_errors.push_back(msg);
  endfunction

  function void report_late_errors();
    foreach (late_errors[i]) tb_log::error(late_errors[i]);
  endfunction

  // Lengths and destinations in turn with a fixed gap, so the stimulus
  // repeats with the period of stimulus_period()
  function void periodic_traffic(int d);
    traffic(d, -1, 1, 1);
    ing[d].cfg.dest_in_turn = 1;
    ing[d].cfg.dest_next = 0;
    ing[d].cfg.len_mode = LEN_CYCLE;
    ing[d].cfg.len_cycle = '{64, 300, 1500, 129, 700};
    ing[d].cfg.len_next = 0;
    ing[d].cfg.gap_fixed = 30;
    ing[d].cfg.bubble_permille = 0;
    ing[d].cfg.unmapped_permille = 0;
  endfunction

  function int common_period();
    int period;
    period = stimulus_period(0);
    for (int d = 1; d < TB_DEVS; d++)
      if (stimulus_period(d) != period)
        tb_log::error($sformatf("device %0d stimulus period %0d differs from device %0d's %0d", dev_id[d],
                                stimulus_period(d), dev_id[0], period));
    return period;
  endfunction

  // Write-off of one lost peer after its last link went down (control
  // protocol, section 3.5)
  task write_off_bound(output int bound);
    int data;
    bound = 0;
    for (int d = 0; d < TB_DEVS; d++) begin
      reg_read(d, R_PEER_LOSS_TICK, data);
      if (8 * data + int'(TB_BUILD.devices) + 264 > bound) bound = 8 * data + int'(TB_BUILD.devices) + 264;
    end
  endtask

  // Guard ticks of pk_ctl: the hold-off is 9 ticks and a request retry 2,
  // each ending at most one tick late. A due request leaves within twice
  // the device count, and it and its ack then cross the fabric.
  function int guard_tick();
    return sync_guard / 4 + 1;
  endfunction

  function int holdoff_max();
    return 10 * guard_tick();
  endfunction

  function int sync_bound();
    return 3 * guard_tick() + 2 * int'(TB_BUILD.devices) + 2 * CELL_DELAY;
  endfunction

  // From the Sync to the first packet of the new session at each end: the
  // peer-reset pass over the VOQs, two flow-status resend intervals and a
  // credit round trip
  task resume_bound(output int bound);
    int rtt;
    int resend;
    reg_read(0, R_RTT_INTERVAL, rtt);
    resend = rtt > sync_guard / 2 ? rtt : sync_guard / 2;
    bound = PEER_PASS_CYCLES + 2 * resend + 2 * CELL_DELAY;
  endtask

  task own_window(int window, output longint bytes[TB_DEVS]);
    longint mark[TB_DEVS];
    for (int d = 0; d < TB_DEVS; d++) mark[d] = sb.own_bytes[d];
    wait_cycles(window);
    for (int d = 0; d < TB_DEVS; d++) bytes[d] = sb.own_bytes[d] - mark[d];
  endtask

  function void check_isolation(int d, longint base, longint during, int window, string what);
    longint change;
    change = during - base;
    if (change < 0) change = -change;
    tb_log::info($sformatf("device %0d own ports: %0d bytes in %0d cycles before the outage, %0d while %s", dev_id[d],
                           base, window, during, what));
    if (base == 0 || change * 100 >= base)
      late_error($sformatf("device %0d own ports carried %0d bytes in %0d cycles while %s, against %0d before, a change of 1 %% or more",
                           dev_id[d], during, window, what, base));
  endfunction

  function bit links_up(int d);
    for (int l = 0; l < TB_LINKS; l++) if (!fe.up[d][l]) return 0;
    return 1;
  endfunction

  function bit links_down(int d);
    for (int l = 0; l < TB_LINKS; l++) if (fe.up[d][l]) return 0;
    return 1;
  endfunction

  // A new session of devices 1 and 2 within the bound after ready, then a
  // packet accepted after its Sync delivered each way within the resume
  // bound. The links came back at restored.
  task check_resume(int sessions_before, longint restored, longint ready, int resume, string after);
    longint deadline;
    longint sync_at;
    int uid_at_sync;
    deadline = ready + longint'(sync_bound());
    while (fe.sessions[0][1] == sessions_before && cycle < deadline) wait_cycles(8);
    if (fe.sessions[0][1] == sessions_before) begin
      tb_log::error($sformatf("devices %0d and %0d did not synchronize within %0d cycles of %s", dev_id[0], dev_id[1],
                              sync_bound(), after));
      return;
    end
    sync_at = fe.session_start[0][1];
    uid_at_sync = sb.next_uid;
    tb_log::info($sformatf("session of devices %0d and %0d restarted at cycle %0d, %0d cycles after the way back and %0d before the bound",
                           dev_id[0], dev_id[1], sync_at, sync_at - restored, deadline - sync_at));
    for (int s = 0; s < TB_DEVS; s++) begin
      int d;
      d = 1 - s;
      deadline = sync_at + longint'(resume);
      while (sb.last_uid[s][d] <= uid_at_sync && cycle < deadline) wait_cycles(8);
      if (sb.last_uid[s][d] <= uid_at_sync)
        tb_log::error($sformatf("no packet accepted after the Sync went from device %0d to device %0d within %0d cycles of it",
                                dev_id[s], dev_id[d], resume));
      else
        tb_log::info($sformatf("device %0d delivered to device %0d again %0d cycles after the Sync", dev_id[s],
                               dev_id[d], cycle - sync_at));
    end
  endtask

  task stop_and_sweep();
    for (int d = 0; d < TB_DEVS; d++) ing[d].cfg.remaining = 0;
    wait_drivers_idle();
    sweep();
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // One-way loss
  // ---------------------------------------------------------------------------

  // Device 2 can no longer reach device 1 while device 1 still reaches
  // device 2, for longer than the loss time and the hold-off. Device 2
  // alone declares device 1 lost, and device 1 keeps its session and sends
  // into it, so device 2 drops those cells as unsynchronized and counts
  // their packets at the first header of the next session. Once device 2
  // reaches device 1 again its request gets a full sync, and traffic
  // resumes both ways. The own-port traffic of each device must stay within
  // 1 % over whole stimulus periods once device 2's write-off is done.
  task test_peer_loss_oneway();
    longint base_bytes[TB_DEVS];
    longint cut_bytes[TB_DEVS];
    int lost_before[TB_DEVS];
    int period;
    int window;
    int write_off;
    int second_at;
    int outage;
    int resume;
    int data;
    int sessions_before;
    longint cut_start;
    longint restored;
    longint ready;
    faults = 1;
    fe.allow_unroutable = 1;
    stale_cells = 1;
    bring_up(6, LOSS_SKEW);
    backpressure(900, 0, 0);
    for (int d = 0; d < TB_DEVS; d++) periodic_traffic(d);
    period = common_period();
    window = 3 * period;
    write_off_bound(write_off);
    second_at = (write_off + period - 1) / period * period;
    outage = second_at + window + 1500;
    if (outage < write_off + holdoff_max() + 2 * sync_bound()) outage = write_off + holdoff_max() + 2 * sync_bound();
    void'($value$plusargs("outage=%d", outage));
    resume_bound(resume);
    tb_log::info($sformatf("stimulus period %0d cycles, windows of %0d cycles, the second %0d cycles into the cut (write-off bound %0d), cut of %0d cycles, sync bound %0d, resume bound %0d",
                           period, window, second_at, write_off, outage, sync_bound(), resume));

    wait_cycles(4000);
    own_window(window, base_bytes);
    for (int d = 0; d < TB_DEVS; d++) reg_read(d, C_CTL_PEER_LOST, lost_before[d]);
    sessions_before = fe.sessions[0][1];

    fe.set_cut(1, 0, 1);
    cut_start = cycle;
    watch_start(0, PROGRESS_STEP);
    wait_cycles(second_at);
    own_window(window, cut_bytes);
    for (int d = 0; d < TB_DEVS; d++)
      check_isolation(d, base_bytes[d], cut_bytes[d], window,
                      $sformatf("device %0d could not reach device %0d", dev_id[1], dev_id[0]));

    // Only the device that cannot reach the other declares it lost
    reg_read(1, C_CTL_PEER_LOST, data);
    if (data != lost_before[1] + 1)
      tb_log::error($sformatf("device %0d declared device %0d lost %0d times within %0d cycles of losing its way to it, expected once",
                              dev_id[1], dev_id[0], data - lost_before[1], cycle - cut_start));
    reg_read(0, C_CTL_PEER_LOST, data);
    if (data != lost_before[0])
      tb_log::error($sformatf("device %0d declared device %0d lost, which it still reached", dev_id[0], dev_id[1]));
    reg_read(0, R_PEER_SYNCED + 4 * (dev_id[1] / 32), data);
    if (((data >> (dev_id[1] % 32)) & 1) == 0)
      tb_log::error($sformatf("device %0d left its session with device %0d, which it still reached", dev_id[0],
                              dev_id[1]));

    if (cycle < cut_start + outage) wait_cycles(int'(cut_start + outage - cycle));
    fe.set_cut(1, 0, 0);
    restored = cycle;
    tb_log::info($sformatf("device %0d own ports received nothing in %0d of %0d windows of %0d cycles while device %0d could not reach it",
                           dev_id[0], watch_empty, watch_windows, PROGRESS_STEP, dev_id[1]));
    watch_dev = -1;
    ready = restored;
    if (ready < cut_start + write_off + holdoff_max()) ready = cut_start + write_off + holdoff_max();
    check_resume(sessions_before, restored, ready, resume, "device 2 reached device 1 again after its hold-off");
    wait_cycles(3000);

    stop_and_sweep();
    end_of_test();
    check_eq($sformatf("device %0d CTL_PEER_LOST", dev_id[0]), cnt(0, C_CTL_PEER_LOST), lost_before[0]);
    tb_log::info($sformatf("device %0d: %0d cells dropped as unsynchronized, %0d as stale; %0d cells cut in the fabric",
                           dev_id[1], cnt(1, C_REO_DROP_UNSYNCED), cnt(1, C_REO_DROP_EPOCH), fe.cut_dropped));
    report_late_errors();
  endtask

  // ---------------------------------------------------------------------------
  // Lost tail on an idle context
  // ---------------------------------------------------------------------------

  // One packet alone on a context that carries nothing else, class 7 from
  // device 1 to device 2, loses every cell after its first +keep_cells=N
  // (1 by default) on the way. With 1,500 bytes, one kept cell ends inside a
  // beat and six end on a beat boundary. The context carries no later
  // packet, so no gap ever shows. Without +outage, device 2 must count the
  // packet by the loss timeout, within twice the timeout and tick after the
  // last cell left (pk_reo document, section 5). With +outage, every link of
  // device 2 then fails for longer than the loss time, and the packet must be
  // counted by the flush of device 2's declaration at the latest (interface
  // specification, section 7.1). Either way it is counted exactly once by
  // the end, while the other contexts are swept.
  task test_peer_loss_tail();
    int keep;
    int tail_len;
    bit outage_on;
    int cells;
    int kept_bytes;
    int loss_timeout;
    int loss_tick;
    int write_off;
    int data;
    int sessions_before;
    longint sent_at;
    longint down_at;
    longint deadline;
    longint counted_at;
    string cause;
    keep = 1;
    tail_len = 1500;
    void'($value$plusargs("keep_cells=%d", keep));
    void'($value$plusargs("tail_len=%d", tail_len));
    outage_on = $test$plusargs("outage");
    faults = 1;
    fe.allow_unroutable = 1;
    bring_up(6, LOSS_SKEW);
    backpressure(900, 0, 0);
    // About 60 Gb/s from each device, so that admission takes every packet
    for (int d = 0; d < TB_DEVS; d++) begin
      traffic(d, -1, 1, 1);
      ing[d].cfg.tc_max = TAIL_CLASS - 2;
      ing[d].cfg.pace_num = 12;
      ing[d].cfg.pace_den = 1;
    end
    reg_read(1, R_LOSS_TIMEOUT, loss_timeout);
    reg_read(1, R_LOSS_TICK, loss_tick);
    if (loss_tick < loss_timeout / 8 + 1) loss_tick = loss_timeout / 8 + 1;
    write_off_bound(write_off);
    cells = (tail_len + 8 + TB_CELL_PAYLOAD - 1) / TB_CELL_PAYLOAD;
    if (keep >= cells)
      tb_log::error($sformatf("+keep_cells=%0d keeps every cell of a %0d-byte packet", keep, tail_len));
    wait_cycles(3000 + rng.range(0, 1000));
    reg_read(1, C_REO_LOSS_DROP + 4 * TAIL_CLASS, data);
    if (data != 0)
      tb_log::error($sformatf("device %0d counted %0d lost packets in class %0d before the tail packet", dev_id[1], data,
                              TAIL_CLASS));

    // The tail packet
    fe.watch_tail(dev_id[0], dev_id[1], TAIL_CLASS, keep);
    ing[0].push(sysport(1, ports[0]), TAIL_CLASS, 3, tail_len);
    deadline = cycle + 20000;
    while (fe.tail_seen < cells && cycle < deadline) wait_cycles(4);
    if (fe.tail_seen < cells) begin
      reg_read(0, C_ING_DROP_ADMISSION, data);
      tb_log::error($sformatf("%0d of %0d cells of the tail packet reached the fabric within 20,000 cycles (%0d packets refused at admission)",
                              fe.tail_seen, cells, data));
      return;
    end
    sent_at = cycle;
    if (fe.tail_first_offset != 0)
      tb_log::error($sformatf("the first cell of the idle context has first offset %0d, expected 0",
                              fe.tail_first_offset));
    kept_bytes = keep == 0 ? 0 : TB_CELL_PAYLOAD - fe.tail_first_offset - 8 + (keep - 1) * TB_CELL_PAYLOAD;
    tb_log::info($sformatf("tail packet of %0d bytes in %0d cells from offset %0d: %0d cells and %0d packet bytes kept (%0d beats and %0d bytes), %0d cells lost",
                           tail_len, cells, fe.tail_first_offset, keep, kept_bytes, kept_bytes / TB_BEAT_BYTES,
                           kept_bytes % TB_BEAT_BYTES, fe.tail_cut));

    // Deadline of the count
    if (outage_on) begin
      wait_cycles(LOSS_SKEW + 200);
      sessions_before = fe.sessions[0][1];
      for (int l = 0; l < TB_LINKS; l++) begin
        fe.fail_link(1, l, LOSS_OUTAGE);
        link_bounced[1][l] = 1;
      end
      while (!links_down(1)) wait_cycles(1);
      down_at = cycle;
      deadline = down_at + longint'(write_off) + 500;
      cause = "device 2 losing every link";
    end else begin
      deadline = sent_at + longint'(2 * (loss_timeout + loss_tick) + LOSS_SKEW + 200);
      cause = "its last cell leaving device 1";
    end
    counted_at = -1;
    while (cycle < deadline) begin
      reg_read(1, C_REO_LOSS_DROP + 4 * TAIL_CLASS, data);
      if (data != 0) begin
        counted_at = cycle;
        break;
      end
      wait_cycles(50);
    end
    if (counted_at < 0)
      tb_log::error($sformatf("device %0d counted no loss of the tail packet in REO_LOSS_DROP%0d within %0d cycles of %s",
                              dev_id[1], TAIL_CLASS, deadline - (outage_on ? down_at : sent_at), cause));
    else
      tb_log::info($sformatf("device %0d counted the tail packet %0d cycles after %s", dev_id[1],
                             counted_at - (outage_on ? down_at : sent_at), cause));

    if (outage_on) begin
      if (cycle < down_at + LOSS_OUTAGE) wait_cycles(int'(down_at + LOSS_OUTAGE - cycle));
      wait_synced(40000);
      if (fe.sessions[0][1] == sessions_before)
        tb_log::error($sformatf("no new session of devices %0d and %0d after the outage", dev_id[0], dev_id[1]));
    end
    wait_cycles(6000);

    // Every context but the tail one carries one more packet
    for (int d = 0; d < TB_DEVS; d++) ing[d].cfg.remaining = 0;
    wait_drivers_idle();
    for (int s = 0; s < TB_DEVS; s++)
      for (int e = 0; e < TB_DEVS; e++)
        for (int tc = 0; tc < 8; tc++)
          if (!(s == 0 && e == 1 && tc == TAIL_CLASS)) ing[s].push(sysport(e, ports[0]), tc, 0, 64);
    wait_drivers_idle();
    drain();
    end_of_test();
    check_eq($sformatf("device %0d REO_LOSS_DROP%0d at the end", dev_id[1], TAIL_CLASS),
             cnt(1, C_REO_LOSS_DROP + 4 * TAIL_CLASS), 1);
    report_late_errors();
  endtask

  // ---------------------------------------------------------------------------
  // Core reset during an outage
  // ---------------------------------------------------------------------------

  // Every link of device 2 fails, and +reset_at=N cycles later (1,500 by
  // default, after the loss time) device +reset_dev=D (2 by default, the
  // isolated one) takes a core reset and is configured again. The device
  // that stayed up declares its peer lost exactly once. When the links
  // return and both hold-offs have passed, the pair synchronizes with the
  // clean flag of the reset device, traffic resumes both ways, and the reset
  // device counts no lost packet. The own-port traffic of the device that
  // was not reset must stay within 1 % over whole stimulus periods once its
  // write-off is done.
  task test_reset_in_outage();
    longint base_bytes[TB_DEVS];
    longint outage_bytes[TB_DEVS];
    int reset_id;
    int r;
    int k;
    int reset_at;
    int period;
    int window;
    int write_off;
    int second_at;
    int outage;
    int resume;
    int data;
    int lost_before;
    int sessions_before;
    longint fail_at;
    longint enabled_at;
    longint restored;
    longint ready;
    reset_id = dev_id[1];
    reset_at = 1500;
    void'($value$plusargs("reset_dev=%d", reset_id));
    void'($value$plusargs("reset_at=%d", reset_at));
    r = device_index(reset_id);
    if (r < 0) begin
      tb_log::error($sformatf("+reset_dev=%0d names no device", reset_id));
      return;
    end
    k = 1 - r;
    faults = 1;
    fe.allow_unroutable = 1;
    bring_up(6, LOSS_SKEW);
    backpressure(900, 0, 0);
    for (int d = 0; d < TB_DEVS; d++) periodic_traffic(d);
    period = common_period();
    window = 3 * period;
    write_off_bound(write_off);
    second_at = (write_off + period - 1) / period * period;
    outage = second_at + window + 1500;
    if (outage < reset_at + 2000) outage = reset_at + 2000;
    resume_bound(resume);
    tb_log::info($sformatf("stimulus period %0d cycles, windows of %0d cycles, the second %0d cycles into the outage (write-off bound %0d), outage %0d, reset of device %0d at %0d, sync bound %0d, resume bound %0d",
                           period, window, second_at, write_off, outage, reset_id, reset_at, sync_bound(), resume));

    wait_cycles(4000);
    own_window(window, base_bytes);
    reg_read(k, C_CTL_PEER_LOST, lost_before);
    sessions_before = fe.sessions[0][1];

    for (int l = 0; l < TB_LINKS; l++) begin
      fe.fail_link(1, l, outage);
      link_bounced[1][l] = 1;
    end
    fail_at = cycle;
    enabled_at = 0;
    fork
      begin
        wait_cycles(second_at);
        own_window(window, outage_bytes);
      end
      begin
        wait_cycles(reset_at);
        @(negedge ctl.clk);
        ctl.rst_n[r] = 0;
        ing[r].cfg.enabled = 0;
        wait_cycles(rng.range(4, 40));
        // The isolated device's links stay down for the rest of the outage
        if (r == 1)
          for (int l = 0; l < TB_LINKS; l++) fe.fail_link(1, l, int'(fail_at + outage - cycle));
        @(negedge ctl.clk);
        ctl.rst_n[r] = 1;
        read_reset_figures(r);
        configure_device(r);
        enabled_at = cycle;
        periodic_traffic(r);
      end
    join
    check_isolation(k, base_bytes[k], outage_bytes[k], window,
                    $sformatf("device %0d had no link and device %0d was reset", dev_id[1], reset_id));
    reg_read(k, C_CTL_PEER_LOST, data);
    if (data != lost_before + 1)
      tb_log::error($sformatf("device %0d declared device %0d lost %0d times in the outage, expected once", dev_id[k],
                              dev_id[r], data - lost_before));
    reg_read(r, C_CTL_PEER_LOST, data);
    if (data != 0)
      tb_log::error($sformatf("device %0d declared its peer lost %0d times after its own reset, with no session to lose",
                              reset_id, data));

    if (cycle < fail_at + outage) wait_cycles(int'(fail_at + outage - cycle));
    while (!links_up(1)) wait_cycles(1);
    restored = cycle;
    ready = restored;
    if (ready < enabled_at + holdoff_max()) ready = enabled_at + holdoff_max();
    if (ready < fail_at + write_off + holdoff_max()) ready = fail_at + write_off + holdoff_max();
    check_resume(sessions_before, restored, ready, resume, "the links' return and the end of both hold-offs");
    wait_cycles(3000);

    stop_and_sweep();
    end_of_test();
    check_eq($sformatf("device %0d, reset in the outage, REO_LOSS_DROP total", reset_id), loss_drops(r), 0);
    report_late_errors();
  endtask
endclass
