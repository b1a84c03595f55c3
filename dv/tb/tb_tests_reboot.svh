// =============================================================================
// tb_tests_reboot.svh : peer reboot and multicast group switch tests
// =============================================================================

class tb_reboot extends tb_credit;
  localparam int REBOOT_GUARD_REDUCED = 800;    // two hold-offs and a sync fit in the 4,096-cycle clear
  localparam int REBOOT_GUARD_FULL    = 2500;
  localparam int REBOOT_GUARD_WALK    = 2400;   // hold-off longer than the peer's configuration and clear
  localparam int REBOOT_PULSE         = 8;      // cycles of the peer's core reset
  localparam int REBOOT_PORTS         = 2;      // few table writes, so the peer queues traffic before its Sync
  localparam int WALK_WAIT            = 8;
  localparam int WALK_STEPS           = 256;
  localparam int REBOOT_WINDOW        = 6000;   // delivery window after the event
  localparam int REBOOT_LOSS_TICK     = 16;     // peer-loss tick for a declaration within one walk
  localparam int REBOOT_LOSS_HOLD     = 600;    // second reset, well past 8 loss ticks
  localparam int REBOOT_LINK_MARGIN   = 400;    // links up and peer reachable after a reset ends
  localparam int REBOOT_FLUSHES       = 8;      // FLUSH writes that meet the full sync
  localparam int REBOOT_FLOW_CLASS    = 6;
  localparam int REBOOT_SYNC_MARGIN   = 100;    // from an ack in the fabric to both devices in session
  localparam int REBOOT_LINK_HOLD     = 100000; // mesh links down after a core reset, until DEV_ID
  localparam int SWITCH_GROUP         = 77;
  localparam int SWITCH_CLASS         = 5;
  localparam int SWITCH_COUNT         = 12;     // group entry writes, half each way
  localparam int SWITCH_LEAD          = 1000;   // window opened before the write
  localparam int SWITCH_TAIL          = 100;    // window kept open after the write

  // Sync exchanges of the pair as the fabric sees them: acks that start a
  // session, and requests as they start toward each device
  longint session_at[$];
  longint request_at[TB_DEVS][$];
  bit     sync_watch;

  // Packets accepted from here on must arrive, less the refusals and
  // flushes counted since
  longint strict_at;
  int     refused_at_strict[TB_DEVS];
  int     flushed_at_strict[TB_DEVS];
  longint strict_stop;

  // STATUS_INTERVAL written after each configuration, when not negative
  int     status_interval = -1;

  // Traffic of each device to its own ports
  bit     own_traffic[TB_DEVS];

  // Flushes and setups of the walk test still running beside it
  int     side_tasks;
  longint setup_sent_at;
  int     setup_port;
  bit     second_started;
  bit     setup_checking;

  function new(virtual tb_ctl_if #(.DEVS(TB_DEVS)) ctl_if, virtual tb_apb_if apb0, virtual tb_apb_if apb1);
    super.new(ctl_if, apb0, apb1);
    for (int d = 0; d < TB_DEVS; d++) own_traffic[d] = 1;
  endfunction

  virtual task run_feature(string name, output bit found);
    found = 1;
    case (name)
      "peer_reboot_clear": test_peer_reboot_clear();
      "peer_reboot_walk":  test_peer_reboot_walk();
      "peer_reboot_both":  test_peer_reboot_both();
      "mc_switch":         test_mc_switch();
      default:             super.run_feature(name, found);
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function bit carries(frame_t f, int kind, int src_id);
    if (hdr_src(f.data) != src_id) return 0;
    for (int i = 0; i < hdr_payload(f.data) && i < 5; i++)
      if (int'(f.data[8*(16+8*i) +: 8]) == kind) return 1;
    return 0;
  endfunction

  // A control cell shows in ctrl_passed for one cycle once the fabric starts
  // it toward the device
  virtual function void note_requests();
    for (int d = 0; d < TB_DEVS; d++)
      for (int l = 0; l < TB_LINKS; l++)
        foreach (fe.ep[d][l].ctrl_passed[i])
          if (carries(fe.ep[d][l].ctrl_passed[i], MSG_SYNC_REQ, dev_id[1 - d])) request_at[d].push_back(cycle);
  endfunction

  task watch_syncs();
    int sessions_seen;
    sessions_seen = fe.sessions[0][1];
    while (sync_watch) begin
      @(posedge ctl.clk);
      if (fe.sessions[0][1] != sessions_seen) begin
        sessions_seen = fe.sessions[0][1];
        session_at.push_back(cycle);
      end
      note_requests();
    end
  endtask

  task start_watch();
    session_at.delete();
    for (int d = 0; d < TB_DEVS; d++) request_at[d].delete();
    sync_watch = 1;
    fork
      watch_syncs();
    join_none
  endtask

  // First session of the pair that starts after a cycle
  task wait_session(longint after, int limit, string what, output longint at);
    longint deadline;
    deadline = cycle + longint'(limit);
    at = -1;
    while (at < 0) begin
      foreach (session_at[i]) if (at < 0 && session_at[i] > after) at = session_at[i];
      if (at >= 0) break;
      if (cycle >= deadline) begin
        tb_log::error($sformatf("no new session of the pair within %0d cycles %s", limit, what));
        return;
      end
      wait_cycles(1);
    end
  endtask

  function longint first_request(int d, longint after);
    longint at;
    at = -1;
    foreach (request_at[d][i])
      if (request_at[d][i] > after && (at < 0 || request_at[d][i] < at)) at = request_at[d][i];
    return at;
  endfunction

  function string from_clear(longint at, longint clear_end);
    return at < clear_end ? $sformatf("%0d cycles before the clear ends", clear_end - at)
                          : $sformatf("%0d cycles after the clear ends", at - clear_end);
  endfunction

  // Packets of up to len_max bytes (1,500 unless given)
  function void reboot_traffic(int d);
    traffic(d, -1, own_traffic[d], 1);
    ing[d].cfg.len_mode = LEN_RANGE;
    ing[d].cfg.len_min = 64;
    ing[d].cfg.len_max = arg_int("len_max", 1500);
    ing[d].cfg.gap_permille = 1000;
    ing[d].cfg.gap_max = 60;
  endfunction

  // Core reset of one device, its configuration and its traffic
  task reboot(int d, int cycles);
    @(negedge ctl.clk);
    ctl.rst_n[d] = 0;
    ing[d].cfg.enabled = 0;
    wait_cycles(cycles);
    hold_links(d);
    @(negedge ctl.clk);
    ctl.rst_n[d] = 1;
    restart(d);
  endtask

  // The mesh model checks every credit frame for the configured DEV_ID,
  // while a device sends the register's reset value until software writes
  // it. The links of a device in core reset therefore stay down until then.
  function void hold_links(int d);
`ifdef TB_MESH
    for (int l = 0; l < TB_LINKS; l++) fe.fail_link(d, l, REBOOT_LINK_HOLD);
`endif
  endfunction

  task restart(int d);
    first_access_after_core_reset(d);
`ifdef TB_MESH
    reg_write(d, R_DEV_ID, dev_id[d]);
    for (int l = 0; l < TB_LINKS; l++) fe.fail_link(d, l, rng.range(fe.up_delay_min, fe.up_delay_max));
`endif
    read_reset_figures(d);
    configure_device(d);
    walker_interval(d);
    reboot_traffic(d);
  endtask

  task walker_interval(int d);
    if (status_interval >= 0) reg_write(d, R_STATUS_INTERVAL, status_interval);
  endtask

  // Packets that one device accepted toward the other before it learnt of
  // the other's reset may go out on the old session's credit and die at the
  // unsynchronized receiver, which counts cells only. They join the reset
  // allowance.
  function void excuse_unsynced(int sender, int target, longint accepted_by);
    foreach (sb.flows[key])
      foreach (sb.flows[key][i])
        if (sb.flows[key][i].src == sender && sb.flows[key][i].dst == target && sb.flows[key][i].cycle < accepted_by)
          sb.flows[key][i].exposed_dst = 1;
  endfunction

  task strict_start();
    strict_at = cycle;
    sb.strict_tally = 1;
    for (int s = 0; s < TB_DEVS; s++) begin
      for (int d = 0; d < TB_DEVS; d++) sb.strict_from[s][d] = cycle;
      refusals(s, refused_at_strict[s]);
      reg_read(s, C_BUF_PKT_FLUSHED, flushed_at_strict[s]);
    end
  endtask

  // Packets accepted since strict_start that are still queued once the
  // system is quiet, or were passed over, against the admission refusals
  // and the flushes since. The peer-reset pass may flush a VOQ that took a
  // packet after the full sync.
  task check_strict();
    longint waiting[TB_DEVS][TB_DEVS];
    longint oldest[TB_DEVS][TB_DEVS];
    for (int s = 0; s < TB_DEVS; s++)
      for (int d = 0; d < TB_DEVS; d++) begin
        waiting[s][d] = 0;
        oldest[s][d] = -1;
      end
    foreach (sb.flows[k])
      foreach (sb.flows[k][i]) begin
        exp_pkt p;
        p = sb.flows[k][i];
        if (!p.must) continue;
        waiting[p.src][p.dst]++;
        if (oldest[p.src][p.dst] < 0 || p.cycle < oldest[p.src][p.dst]) oldest[p.src][p.dst] = p.cycle;
      end
    for (int s = 0; s < TB_DEVS; s++) begin
      int refused;
      int flushed;
      longint missing;
      refusals(s, refused);
      reg_read(s, C_BUF_PKT_FLUSHED, flushed);
      refused -= refused_at_strict[s];
      flushed -= flushed_at_strict[s];
      missing = sb.strict_missed_from[s];
      for (int d = 0; d < TB_DEVS; d++) missing += waiting[s][d];
      tb_log::info($sformatf("device %0d: %0d packets accepted since cycle %0d passed over and %0d still queued (%0d to device %0d, %0d to device %0d), %0d refused at admission and %0d flushed since",
                             dev_id[s], sb.strict_missed_from[s], strict_at, missing - sb.strict_missed_from[s],
                             waiting[s][0], dev_id[0], waiting[s][1], dev_id[1], refused, flushed));
      for (int d = 0; d < TB_DEVS; d++)
        if (waiting[s][d] > refused + flushed)
          tb_log::error($sformatf("%0d packets from device %0d to device %0d, accepted from cycle %0d on, are still undelivered %0d cycles after traffic stopped (%0d refused, %0d flushed)",
                                  waiting[s][d], dev_id[s], dev_id[d], oldest[s][d], cycle - strict_stop,
                                  refused, flushed));
      if (missing > refused + flushed)
        tb_log::error($sformatf("device %0d: %0d packets accepted from cycle %0d on were not delivered (%0d refused at admission, %0d flushed)",
                                dev_id[s], missing, strict_at, refused, flushed));
    end
  endtask

  // Credit issued at both devices and packets delivered between every pair
  // in a window
  task check_flowing(string what);
    int issued_before[TB_DEVS];
    int issued_after[TB_DEVS];
    longint pairs_before[TB_DEVS][TB_DEVS];
    for (int d = 0; d < TB_DEVS; d++) begin
      reg_read(d, C_SCHED_CREDIT_ISSUED, issued_before[d]);
      for (int e = 0; e < TB_DEVS; e++) pairs_before[d][e] = sb.delivered_pair[d][e];
    end
    wait_cycles(REBOOT_WINDOW);
    for (int d = 0; d < TB_DEVS; d++) reg_read(d, C_SCHED_CREDIT_ISSUED, issued_after[d]);
    for (int d = 0; d < TB_DEVS; d++)
      tb_log::info($sformatf("device %0d in %0d cycles %s: %0d credits issued, %0d packets delivered from device %0d and %0d from device %0d",
                             dev_id[d], REBOOT_WINDOW, what, issued_after[d] - issued_before[d],
                             sb.delivered_pair[0][d] - pairs_before[0][d], dev_id[0],
                             sb.delivered_pair[1][d] - pairs_before[1][d], dev_id[1]));
    for (int d = 0; d < TB_DEVS; d++) begin
      if (issued_after[d] == issued_before[d])
        tb_log::error($sformatf("device %0d issued no credit in %0d cycles %s", dev_id[d], REBOOT_WINDOW, what));
      for (int s = 0; s < TB_DEVS; s++)
        if ((s != d || own_traffic[s]) && sb.delivered_pair[s][d] == pairs_before[s][d])
          tb_log::error($sformatf("device %0d delivered no packet from device %0d in %0d cycles %s", dev_id[d],
                                  dev_id[s], REBOOT_WINDOW, what));
    end
  endtask

  // Traffic stops, the system drains, and every check runs. With a reason
  // given, the port of flow 0 must hold no reserved rate.
  task finish_reboot(string port_free = "");
    sync_watch = 0;
    for (int d = 0; d < TB_DEVS; d++) ing[d].cfg.remaining = 0;
    wait_drivers_idle();
    strict_stop = cycle;
    drain();
    check_strict();
    if (port_free != "") expect_port_free(1, setup_port, port_free);
    end_of_test();
    check_protocol_errors();
  endtask

  // ---------------------------------------------------------------------------
  // Peer reboot during the table clear
  // ---------------------------------------------------------------------------

  // Device dev takes a core reset under traffic. Its credit scheduler clears
  // its tables for 256 cycles per device of the build, and with the short
  // guard time it takes its first Sync ack, a peer-reset pulse for the peer,
  // before the clear ends. The peer then reboots, holds off and requests
  // Sync, which the device answers with a full sync, a second pulse for the
  // same peer. The reboot is placed so that the request reaches the device
  // second_at cycles from the end of the clear: in the clear, in the wait of
  // the walk, in the walk or at its last step. The device sends only to the
  // peer, so that its scheduler serves the peer as soon as it may, and the
  // peer has traffic queued when it takes the ack. Credits must go only to
  // the current session of the pair, and traffic must flow both ways
  // afterwards.
  task test_peer_reboot_clear();
    int dev;
    int peer;
    int clear;
    int second_at;
    longint reset_end;
    longint clear_end;
    longint lead;
    longint reboot_at;
    longint first_ack;
    longint second_request;
    longint second_ack;
    longint exposed_at_peer;
    dev = $test$plusargs("swap") ? 0 : 1;
    peer = 1 - dev;
    clear = 256 * int'(TB_BUILD.devices);
    sync_guard = TB_PROFILE == pk_pkg::PROFILE_FULL ? REBOOT_GUARD_FULL : REBOOT_GUARD_REDUCED;
    void'($value$plusargs("guard=%d", sync_guard));
    if (!$value$plusargs("second_at=%d", second_at)) second_at = rng.range(-300, WALK_WAIT + WALK_STEPS);
    void'($value$plusargs("status_interval=%d", status_interval));
    own_traffic[dev] = 0;

    // No skew, so that the request of the peer can be placed to a few cycles
    bring_up(REBOOT_PORTS, 0);
    for (int d = 0; d < TB_DEVS; d++) walker_interval(d);
    backpressure(900, 0, 0);
    for (int d = 0; d < TB_DEVS; d++) reboot_traffic(d);
    wait_cycles(3000 + rng.range(0, 1000));
    start_watch();

    // Core reset of the device
    @(negedge ctl.clk);
    ctl.rst_n[dev] = 0;
    ing[dev].cfg.enabled = 0;
    wait_cycles(rng.range(4, 40));
    hold_links(dev);
    @(negedge ctl.clk);
    ctl.rst_n[dev] = 1;
    reset_end = cycle;
    clear_end = reset_end + longint'(clear);
    fork
      restart(dev);
    join_none
    wait_session(reset_end, 4 * sync_guard + 2000, "after the device's core reset", first_ack);
    excuse_unsynced(peer, dev, first_request(peer, reset_end));

    // The peer's request follows its reset as the device's followed its own
    lead = first_request(peer, reset_end) - reset_end + longint'(REBOOT_PULSE);
    reboot_at = clear_end + longint'(second_at) - lead;
    tb_log::info($sformatf("device %0d core reset ended at cycle %0d, its request reached device %0d %0d cycles later, its first sync passed at cycle %0d (%s)",
                           dev_id[dev], reset_end, dev_id[peer], lead - REBOOT_PULSE, first_ack,
                           from_clear(first_ack, clear_end)));
    if (first_ack >= clear_end)
      tb_log::error($sformatf("the first sync of device %0d passed after its table clear, so the test misses its window",
                              dev_id[dev]));
    if (reboot_at <= first_ack) begin
      tb_log::info($sformatf("reboot moved from cycle %0d to just after the first sync", reboot_at));
      reboot_at = first_ack + 1;
    end

    // Reboot of the peer. Every packet counted so far as delivered after its
    // source's reset was delivered at the peer, whose delivery count restarts
    // with the reboot, so they leave the books with it.
    wait_cycles(int'(reboot_at - cycle));
    exposed_at_peer = sb.exposed_delivered;
    reboot(peer, REBOOT_PULSE);
    sb.exposed_delivered -= exposed_at_peer;
    tb_log::info($sformatf("device %0d configured %0d cycles after its reboot", dev_id[peer], cycle - reboot_at));
    wait_session(reboot_at, 4 * sync_guard + 2000, "after the peer's reboot", second_ack);
    second_request = first_request(dev, reboot_at);
    excuse_unsynced(dev, peer, second_request);
    tb_log::info($sformatf("device %0d rebooted at cycle %0d, aimed %0d cycles from the clear end; its request reached device %0d at cycle %0d (%s) and the ack passed at cycle %0d (%s)",
                           dev_id[peer], reboot_at, second_at, dev_id[dev], second_request,
                           from_clear(second_request, clear_end), second_ack, from_clear(second_ack, clear_end)));
    strict_start();

    // Well past every clear and walk
    wait_cycles(2000);
    if (cycle < clear_end + 2000) wait_cycles(int'(clear_end + 2000 - cycle));
    wait_synced();
    check_flowing("after the peer's reboot");
    finish_reboot();
  endtask

  // ---------------------------------------------------------------------------
  // Two peer resets within one walk
  // ---------------------------------------------------------------------------

  // Queued VOQs of the device toward the peer are flushed by register
  // flush_at cycles after the peer's request reaches the device, so that
  // the writes meet the full sync and the pass that follows it
  task flush_toward(int dev, int peer, longint at);
    int voqs[$];
    if (at > cycle) wait_cycles(int'(at - cycle));
    foreach (sb.flows[k])
      foreach (sb.flows[k][i])
        if (sb.flows[k][i].src == dev && sb.flows[k][i].dst == peer && !(sb.flows[k][i].voq inside {voqs}))
          voqs.push_back(sb.flows[k][i].voq);
    voqs.shuffle();
    foreach (voqs[i]) begin
      if (i >= REBOOT_FLUSHES) break;
      reg_write(dev, R_FLUSH, voqs[i]);
    end
    tb_log::info($sformatf("device %0d flushed %0d of its %0d queued VOQs toward device %0d from cycle %0d to %0d",
                           dev_id[dev], voqs.size() < REBOOT_FLUSHES ? voqs.size() : REBOOT_FLUSHES, voqs.size(),
                           dev_id[peer], at, cycle));
    side_tasks--;
  endtask

  // Flow 0 of device 1 toward the highest port of device 2 in use, all but
  // the command, so that the command leaves at the chosen cycle
  task setup_prepare();
    int port;
    port = ports[0];
    foreach (ports[i]) if (ports[i] > port) port = ports[i];
    setup_port = port;
    reg_write(0, R_SETUP_VOQ, voq_of(0, 1, port, REBOOT_FLOW_CLASS));
    reg_write(0, R_SETUP_PEER, (port << 8) | dev_id[1]);
    reg_write(0, R_SETUP_RATE, port_rate(1, port) / 4);
    reg_write(0, R_SETUP_MIN, 16);
  endtask

  // The Setup of flow 0, setup_at cycles after the given cycle. A command
  // written once both devices are in the first session from that cycle on,
  // and answered before any second reset of the peer, must be granted, and
  // the flow must keep its rate, so a second flow of seven eighths of the
  // port is refused. The rate is checked from check_at on, once every walk
  // of the sync has ended, and a second reset waits for the checks. A
  // command that meets the full sync is closed by it.
  task setup_toward(longint from, int setup_at, longint check_at);
    int status;
    longint deadline;
    longint synced;
    if (from + longint'(setup_at) > cycle) wait_cycles(int'(from + longint'(setup_at) - cycle));
    setup_sent_at = cycle;
    reg_write(0, R_SETUP_CMD, 0);
    deadline = cycle + 40000;
    forever begin
      reg_read(0, R_SETUP_STATUS, status);
      if (((status >> 31) & 1) != 0 && (status & 'h3F) == 0) break;
      if (cycle > deadline) begin
        tb_log::error($sformatf("device %0d: no answer to the setup of flow 0 within 40,000 cycles", dev_id[0]));
        break;
      end
      wait_cycles(16);
    end
    tb_log::info($sformatf("device %0d requested flow 0 toward port %0d of device %0d at cycle %0d: SETUP_STATUS %08h at cycle %0d%s",
                           dev_id[0], setup_port, dev_id[1], setup_sent_at, status, cycle,
                           second_started ? ", after the second reset started" : ""));

    synced = -1;
    foreach (session_at[i]) if (synced < 0 && session_at[i] >= from) synced = session_at[i];
    if (!second_started && (synced < 0 || setup_sent_at < synced + REBOOT_SYNC_MARGIN))
      tb_log::info($sformatf("flow 0 not checked: its command met the full sync of cycle %0d", synced));
    else if (!second_started) begin
      setup_checking = 1;
      if (((status >> 8) & 1) == 0)
        tb_log::error($sformatf("flow 0 of device %0d, requested in the session after the full sync, was refused (SETUP_STATUS %08h)",
                                dev_id[0], status));
      if (check_at > cycle) wait_cycles(int'(check_at - cycle));
      expect_setup(1, voq_of(0, 1, setup_port, 7), setup_port, port_rate(1, setup_port) * 7 / 8, 4, 0,
                   "flow 1 of seven eighths of the port beside flow 0");
      setup_checking = 0;
    end
    side_tasks--;
  endtask

  // The peer takes a core reset, and second_after cycles after its Sync
  // request reaches the device, which answers with a full sync, a second
  // one of second_hold cycles. At the default hold its links stay down past
  // the device's loss time, and with a short PEER_LOSS_TICK the device
  // declares the peer lost, a second peer-reset pulse, while its walk of the
  // first pulse still runs. A hold that ends, with the links back, well
  // within seven ticks gives no declaration, and the device answers the
  // peer's next request with a second full sync inside the VOQ pass of the
  // first. With setup_at, device 1 requests a reserved flow toward device 2
  // setup_at cycles after the request. Without +swap device 1 is the peer,
  // its Setup meets the walk at device 2, and the second reset waits for
  // its checks. With +swap device 2 is the peer, and the Setup follows the
  // ack of the full sync into device 2's walk of device 1 or crosses the
  // second reset. Once the pair is in session again the flow must not be
  // reported granted, and the port of device 2 must hold no reserved rate
  // at the end. The device is not reset itself.
  task test_peer_reboot_walk();
    int dev;
    int peer;
    int second_after;
    int second_hold;
    int flush_at;
    int setup_at;
    int status;
    int tick;
    int lost;
    int expect_lost;
    longint first_at;
    longint configured_at;
    longint request;
    longint second_at;
    longint walks_end;
    longint resync_from;
    longint resync_at;
    dev = $test$plusargs("swap") ? 0 : 1;
    peer = 1 - dev;
    sync_guard = REBOOT_GUARD_WALK;
    void'($value$plusargs("guard=%d", sync_guard));
    if (!$value$plusargs("second_after=%d", second_after)) second_after = rng.range(0, 120);
    tick = REBOOT_LOSS_TICK;
    void'($value$plusargs("loss_tick=%d", tick));
    second_hold = REBOOT_LOSS_HOLD;
    void'($value$plusargs("second_hold=%d", second_hold));
    if (!$value$plusargs("flush_at=%d", flush_at)) flush_at = -1;
    if (!$value$plusargs("setup_at=%d", setup_at)) setup_at = -1;
    if (setup_at >= 0 && flush_at >= 0) tb_log::error("setup_at and flush_at would share one APB port");
    expect_lost = second_hold >= 16 * tick ? 1 : second_hold + REBOOT_LINK_MARGIN <= 6 * tick ? 0 : -1;
    flushes = flush_at >= 0;
    faults = 1;
    fe.allow_unroutable = 1;

    bring_up(6, 0);
    backpressure(900, 0, 0);
    for (int d = 0; d < TB_DEVS; d++) reboot_traffic(d);
    wait_cycles(3000 + rng.range(0, 1000));
    start_watch();

    // First reset, then the short loss time once the peer's links are up
    first_at = cycle;
    reboot(peer, REBOOT_PULSE);
    configured_at = cycle;
    reg_write(dev, R_PEER_LOSS_TICK, tick);
    if (setup_at >= 0) setup_prepare();
    while (first_request(dev, first_at) < 0 && cycle < first_at + 4 * sync_guard) wait_cycles(1);
    request = first_request(dev, first_at);
    excuse_unsynced(dev, peer, request);
    if (request < configured_at)
      tb_log::error($sformatf("the request of device %0d reached device %0d at cycle %0d, before its configuration ended at cycle %0d",
                              dev_id[peer], dev_id[dev], request, configured_at));

    // Second reset, and the flushes and the setup beside it. The walks of
    // the full sync end within a table clear and a walk of ten cycles a step.
    walks_end = request + longint'(256 * TB_BUILD.devices + WALK_WAIT + 10 * WALK_STEPS);
    side_tasks = 0;
    second_started = 0;
    setup_checking = 0;
    if (flush_at >= 0) begin
      side_tasks++;
      fork
        flush_toward(dev, peer, request + longint'(flush_at));
      join_none
    end
    if (setup_at >= 0) begin
      side_tasks++;
      fork
        setup_toward(request, setup_at, walks_end);
      join_none
    end

    // A setup of the peer holds the peer's APB port until its checks end
    if (setup_at >= 0 && dev == 1) while (side_tasks != 0) wait_cycles(1);
    if (cycle < request + longint'(second_after)) wait_cycles(int'(request + longint'(second_after) - cycle));
    while (setup_checking) wait_cycles(1);
    second_at = cycle;
    second_started = 1;
    reboot(peer, second_hold);
    while (side_tasks != 0) wait_cycles(1);
    reg_read(dev, C_CTL_PEER_LOST, lost);
    tb_log::info($sformatf("the request of device %0d reached device %0d at cycle %0d, its second reset of %0d cycles started at cycle %0d; PEER_LOSS_TICK %0d, %0d declarations",
                           dev_id[peer], dev_id[dev], request, second_hold, second_at, tick, lost));

    // A hold near the 7 to 8 ticks of the loss time may or may not be
    // declared, so its count is not checked
    if (expect_lost < 0)
      tb_log::info($sformatf("declaration count not checked: a reset of %0d cycles and the link bring-up after it lie near the loss time of 8 ticks of %0d cycles",
                             second_hold, tick));
    else if (lost != expect_lost)
      tb_log::error($sformatf("device %0d declared device %0d lost %0d times while it was in reset for %0d cycles, expected %0d",
                              dev_id[dev], dev_id[peer], lost, second_hold, expect_lost));
    // Without a declaration only the peer's next request starts a session,
    // and the ack of the first request may pass after a short reset ends
    resync_from = second_at + longint'(second_hold);
    if (expect_lost == 0) begin
      while (first_request(dev, resync_from) < 0 && cycle < second_at + 4 * sync_guard + 4000) wait_cycles(1);
      if (first_request(dev, resync_from) >= 0) resync_from = first_request(dev, resync_from);
    end
    wait_session(resync_from, 8 * sync_guard + 4000, "after the peer's second reset", resync_at);
    tb_log::info($sformatf("the pair synchronized again at cycle %0d", resync_at));
    strict_start();

    wait_cycles(2000);
    wait_synced();
    check_flowing("after the peer's second reset");
    if (setup_at >= 0 && setup_sent_at < resync_at) begin
      reg_read(0, R_SETUP_STATUS, status);
      if ((status & 'h3F) == 0 && ((status >> 8) & 1) != 0)
        tb_log::error($sformatf("flow 0 still reported granted after the peer's second reset (SETUP_STATUS %08h)", status));
    end
    finish_reboot(setup_at >= 0 && setup_sent_at < resync_at ? "after the peer's second reset" : "");
  endtask

  // ---------------------------------------------------------------------------
  // Core resets of both devices, apart by less than the hold-off
  // ---------------------------------------------------------------------------

  // Both devices take a core reset under traffic both ways, the second one
  // apart cycles after the first, so that the later one is still in reset or
  // hold-off when the first requests Sync. The requests cross, the lower id
  // answers with a full sync, and both credit schedulers still clear their
  // tables when the session starts. Every packet accepted after the sync
  // must arrive, traffic must flow both ways, and the credit checks and the
  // design assertions must hold. With setup_at, device 1 requests a reserved
  // flow toward device 2 once both devices are configured, at least setup_at
  // cycles after the sync. The flow must be granted and keep its rate once
  // the walks have ended, and after its teardown the port must hold no
  // reserved rate.
  task test_peer_reboot_both();
    int first;
    int apart;
    int setup_at;
    longint first_at;
    longint second_at;
    longint synced_at;
    longint exposed_at_second;
    first = $test$plusargs("swap") ? 0 : 1;
    sync_guard = TB_PROFILE == pk_pkg::PROFILE_FULL ? REBOOT_GUARD_FULL : REBOOT_GUARD_REDUCED;
    void'($value$plusargs("guard=%d", sync_guard));
    if (!$value$plusargs("apart=%d", apart)) apart = rng.range(0, 2 * sync_guard - 200);
    void'($value$plusargs("status_interval=%d", status_interval));
    if (!$value$plusargs("setup_at=%d", setup_at)) setup_at = -1;

    bring_up(6, 0);
    for (int d = 0; d < TB_DEVS; d++) walker_interval(d);
    backpressure(900, 0, 0);
    for (int d = 0; d < TB_DEVS; d++) reboot_traffic(d);
    wait_cycles(3000 + rng.range(0, 1000));
    start_watch();

    // Packets of the first device delivered at the second after the first
    // reset leave the books with the second reset, as in peer_reboot_clear
    first_at = cycle;
    fork
      reboot(first, REBOOT_PULSE);
      begin
        wait_cycles(apart);
        second_at = cycle;
        exposed_at_second = sb.exposed_delivered;
        reboot(1 - first, REBOOT_PULSE);
        sb.exposed_delivered -= exposed_at_second;
      end
    join
    wait_session(second_at, 4 * sync_guard + 4000, "after both core resets", synced_at);
    tb_log::info($sformatf("device %0d reset at cycle %0d and device %0d %0d cycles later, the pair synchronized at cycle %0d",
                           dev_id[first], first_at, dev_id[1 - first], second_at - first_at, synced_at));
    strict_start();

    // Setup of the new session, checked once both walks have ended
    if (setup_at >= 0) begin
      setup_prepare();
      side_tasks = 1;
      second_started = 0;
      setup_checking = 0;
      setup_toward(synced_at, setup_at,
                   second_at + longint'(REBOOT_PULSE + 256 * TB_BUILD.devices + WALK_WAIT + 10 * WALK_STEPS));
    end

    wait_cycles(256 * int'(TB_BUILD.devices) + 2000);
    wait_synced();
    check_flowing("after both core resets");
    if (setup_at >= 0) teardown(0);
    finish_reboot(setup_at >= 0 ? "after the teardown of flow 0" : "");
  endtask

  // ---------------------------------------------------------------------------
  // Multicast group switched between lists of different lengths
  // ---------------------------------------------------------------------------

  // A packet to the group taken after the write may have had a replica
  // delivered
  function bit taken_and_delivered(int uid_floor);
    foreach (sb.mc_src[uid])
      if (uid > uid_floor && sb.mc_src[uid] == 0 && !sb.by_uid.exists(uid)) return 1;
    return 0;
  endfunction

  // A group of device 1 switches by single MC_GROUP writes between list A
  // (three members) and list B (four members), both written once into
  // member entries that the other does not use. Multicast packets of 44 to
  // 300 bytes in one class go to the group every few cycles, and around each
  // write a three-beat packet straddles it. Each packet must reach every
  // member of one list and nothing of the other. The entry after each list
  // holds a trap VOQ port that is in neither list, which no packet may
  // reach.
  task test_mc_switch();
    int lists[2][$];
    int traps[2];
    int entries[2];
    int bases[2];
    int pool[$];
    int peer_pool[$];
    int window_uids[SWITCH_COUNT][$];
    int written_uid[SWITCH_COUNT];
    int refused[SWITCH_COUNT];
    int next_base;
    bring_up(8, 300);
    backpressure(1000, 0, 0);
    mc_limits(0, 600, 900);
    reg_write(0, R_ALPHA, 'h2202_2222);

    // One member of each list on device 2, the rest on device 1, so the four
    // links carry one replica stream
    foreach (ports[i]) pool.push_back(voq_port_of[0][sysport(0, ports[i])]);
    foreach (ports[i]) peer_pool.push_back(voq_port_of[0][sysport(1, ports[i])]);
    pool.shuffle();
    peer_pool.shuffle();
    lists[0] = '{pool[0], pool[1], peer_pool[0]};
    lists[1] = '{pool[2], pool[3], pool[4], peer_pool[1]};
    traps[0] = pool[5];
    traps[1] = peer_pool[2];

    // List, then its trap entry
    next_base = rng.range(0, 200);
    for (int v = 0; v < 2; v++) begin
      bases[v] = next_base;
      foreach (lists[v][i]) tbl_write(0, TBL_MC_MEMBER, bases[v] + i, lists[v][i]);
      tbl_write(0, TBL_MC_MEMBER, bases[v] + lists[v].size(), traps[v]);
      entries[v] = (lists[v].size() << 16) | bases[v];
      next_base = bases[v] + lists[v].size() + 1 + rng.range(0, 50);
      tb_log::info($sformatf("list %s: entries %0d to %0d, VOQ ports%s, trap in entry %0d, VOQ port%s",
                             v == 0 ? "A" : "B", bases[v], bases[v] + lists[v].size() - 1, port_list(lists[v]),
                             bases[v] + lists[v].size(), port_list('{traps[v]})));
    end
    tbl_write(0, TBL_MC_GROUP, SWITCH_GROUP, entries[0]);

    // Multicast from device 1, unicast from device 2
    traffic(0, -1, 1, 1);
    ing[0].cfg.mc_groups = '{SWITCH_GROUP};
    ing[0].cfg.mc_permille = 1000;
    ing[0].cfg.tc_min = SWITCH_CLASS;
    ing[0].cfg.tc_max = SWITCH_CLASS;
    ing[0].cfg.len_mode = LEN_RANGE;
    ing[0].cfg.len_min = 44;
    ing[0].cfg.len_max = 300;
    ing[0].cfg.gap_permille = 1000;
    ing[0].cfg.gap_max = 20;
    traffic(1, -1, 1, 1);
    ing[1].cfg.tc_min = 0;
    ing[1].cfg.tc_max = 1;
    ing[1].cfg.len_mode = LEN_RANGE;
    ing[1].cfg.len_min = 64;
    ing[1].cfg.len_max = 600;
    ing[1].cfg.gap_permille = 1000;
    ing[1].cfg.gap_max = 60;
    wait_cycles(2000);

    for (int k = 0; k < SWITCH_COUNT; k++) begin
      int from;
      int to;
      int uid_floor;
      int refused_then;
      int refused_now;
      longint deadline;
      from = k % 2;
      to = 1 - from;

      // A packet taken before the write may be replicated after it, so the
      // window opens well before
      refusals(0, refused_then);
      sb.alt_src = 0;
      sb.alt_group = SWITCH_GROUP;
      sb.alt_entry[0] = entries[from];
      sb.alt_entry[1] = entries[to];
      sb.alt_uids.delete();
      sb.alt_window = 1;
      wait_cycles(SWITCH_LEAD);

      // Three-beat packets with idle cycles between their beats and none
      // between packets, so the write ends inside one of them
      ing[0].cfg.len_min = 257;
      ing[0].cfg.gap_permille = 0;
      ing[0].cfg.bubble_permille = 600;
      tbl_write(0, TBL_MC_GROUP, SWITCH_GROUP, entries[to]);
      written_uid[k] = sb.next_uid;
      ing[0].cfg.len_min = 44;
      ing[0].cfg.gap_permille = 1000;
      ing[0].cfg.bubble_permille = 30;
      wait_cycles(SWITCH_TAIL);
      sb.alt_window = 0;
      window_uids[k] = sb.alt_uids;
      sb.alt_uids.delete();
      uid_floor = sb.next_uid;

      // The next write waits for a packet taken after this one
      deadline = cycle + 20000;
      while (!taken_and_delivered(uid_floor) && cycle < deadline) wait_cycles(16);
      if (!taken_and_delivered(uid_floor))
        tb_log::error($sformatf("no packet to group %0d taken after switch %0d was delivered within 20,000 cycles",
                                SWITCH_GROUP, k));
      refusals(0, refused_now);
      refused[k] = refused_now - refused_then;
    end

    for (int d = 0; d < TB_DEVS; d++) ing[d].cfg.remaining = 0;
    wait_drivers_idle();
    drain();

    // Each packet of a window went whole to one list
    for (int k = 0; k < SWITCH_COUNT; k++) begin
      int old_list;
      int new_list;
      int neither;
      sb.alt_uids = window_uids[k];
      sb.check_alt(old_list, new_list, neither);
      tb_log::info($sformatf("switch %0d (%s to %s): %0d packets of the window to the old list, %0d to the new, %0d to neither, %0d refused",
                             k, k % 2 == 0 ? "A" : "B", k % 2 == 0 ? "B" : "A", old_list, new_list, neither,
                             refused[k]));
      if (neither > refused[k])
        tb_log::error($sformatf("%0d packets of switch %0d reached no member, and device 1 refused %0d at admission meanwhile",
                                neither, k, refused[k]));

      // A packet whose first beat came after the write goes to the new list
      foreach (window_uids[k][i])
        if (window_uids[k][i] > written_uid[k] && sb.alt_got[window_uids[k][i]][0] != 0)
          tb_log::error($sformatf("packet %0d to group %0d began after switch %0d had completed and reached the old list",
                                  window_uids[k][i], SWITCH_GROUP, k));
    end
    sb.alt_uids.delete();
    end_of_test();
    check_protocol_errors();
  endtask

  // VOQ ports of device 1 with the device and port each leads to
  function string port_list(int voq_ports[$]);
    string text;
    text = "";
    foreach (voq_ports[i])
      foreach (voq_port_of[0][sp])
        if (voq_port_of[0][sp] == voq_ports[i]) text = {text, $sformatf(" %0d (%0d.%0d)", voq_ports[i], sp >> 5, sp & 'h1F)};
    return text;
  endfunction
endclass
