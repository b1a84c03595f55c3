// =============================================================================
// tb_tests_reboot.svh : peer reboot and multicast group switch tests
// =============================================================================

class tb_reboot extends tb_credit;
  localparam int R_STATUS_INTERVAL    = 'h0018;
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

  function new(virtual tb_ctl_if #(.DEVS(TB_DEVS)) ctl_if, virtual tb_apb_if apb0, virtual tb_apb_if apb1);
    super.new(ctl_if, apb0, apb1);
    for (int d = 0; d < TB_DEVS; d++) own_traffic[d] = 1;
  endfunction

  virtual task run_feature(string name, output bit found);
    found = 1;
    case (name)
      "peer_reboot_clear": test_peer_reboot_clear();
      "peer_reboot_walk":  test_peer_reboot_walk();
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
  task watch_syncs();
    int sessions_seen;
    sessions_seen = fe.sessions[0][1];
    while (sync_watch) begin
      @(posedge ctl.clk);
      if (fe.sessions[0][1] != sessions_seen) begin
        sessions_seen = fe.sessions[0][1];
        session_at.push_back(cycle);
      end
      for (int d = 0; d < TB_DEVS; d++)
        for (int l = 0; l < TB_LINKS; l++)
          foreach (fe.ep[d][l].ctrl_passed[i])
            if (carries(fe.ep[d][l].ctrl_passed[i], MSG_SYNC_REQ, dev_id[1 - d])) request_at[d].push_back(cycle);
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
    foreach (request_at[d][i]) if (request_at[d][i] > after) return request_at[d][i];
    return -1;
  endfunction

  function string from_clear(longint at, longint clear_end);
    return at < clear_end ? $sformatf("%0d cycles before the clear ends", clear_end - at)
                          : $sformatf("%0d cycles after the clear ends", at - clear_end);
  endfunction

  function void reboot_traffic(int d);
    traffic(d, -1, own_traffic[d], 1);
    ing[d].cfg.len_mode = LEN_RANGE;
    ing[d].cfg.len_min = 64;
    ing[d].cfg.len_max = 1500;
    ing[d].cfg.gap_permille = 1000;
    ing[d].cfg.gap_max = 60;
  endfunction

  // Core reset of one device, its configuration and its traffic
  task reboot(int d, int cycles);
    @(negedge ctl.clk);
    ctl.rst_n[d] = 0;
    ing[d].cfg.enabled = 0;
    wait_cycles(cycles);
    @(negedge ctl.clk);
    ctl.rst_n[d] = 1;
    first_access_after_core_reset(d);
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

  // Traffic stops, the system drains, and every check runs
  task finish_reboot();
    sync_watch = 0;
    for (int d = 0; d < TB_DEVS; d++) ing[d].cfg.remaining = 0;
    wait_drivers_idle();
    strict_stop = cycle;
    drain();
    check_strict();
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
    @(negedge ctl.clk);
    ctl.rst_n[dev] = 1;
    reset_end = cycle;
    clear_end = reset_end + longint'(clear);
    fork
      begin
        first_access_after_core_reset(dev);
        read_reset_figures(dev);
        configure_device(dev);
        walker_interval(dev);
        reboot_traffic(dev);
      end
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

  // The peer takes a core reset, and second_after cycles after its Sync
  // request reaches the device, which answers with a full sync, a second
  // one that keeps its links down past the device's loss time. With a short
  // PEER_LOSS_TICK the device declares the peer lost, a second peer-reset
  // pulse, while its walk of the first pulse still runs. The device is not
  // reset itself.
  task test_peer_reboot_walk();
    int dev;
    int peer;
    int second_after;
    int tick;
    int lost;
    longint first_at;
    longint configured_at;
    longint request;
    longint second_at;
    longint resync_at;
    dev = $test$plusargs("swap") ? 0 : 1;
    peer = 1 - dev;
    sync_guard = REBOOT_GUARD_WALK;
    void'($value$plusargs("guard=%d", sync_guard));
    if (!$value$plusargs("second_after=%d", second_after)) second_after = rng.range(0, 120);
    tick = REBOOT_LOSS_TICK;
    void'($value$plusargs("loss_tick=%d", tick));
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
    while (first_request(dev, first_at) < 0 && cycle < first_at + 4 * sync_guard) wait_cycles(1);
    request = first_request(dev, first_at);
    excuse_unsynced(dev, peer, request);
    if (request < configured_at)
      tb_log::error($sformatf("the request of device %0d reached device %0d at cycle %0d, before its configuration ended at cycle %0d",
                              dev_id[peer], dev_id[dev], request, configured_at));

    // Second reset
    wait_cycles(int'(request + longint'(second_after) - cycle));
    second_at = cycle;
    reboot(peer, REBOOT_LOSS_HOLD);
    reg_read(dev, C_CTL_PEER_LOST, lost);
    tb_log::info($sformatf("the request of device %0d reached device %0d at cycle %0d, its second reset started at cycle %0d; PEER_LOSS_TICK %0d, %0d declarations",
                           dev_id[peer], dev_id[dev], request, second_at, tick, lost));
    if (lost != 1)
      tb_log::error($sformatf("device %0d declared device %0d lost %0d times while it was in reset for %0d cycles, expected once",
                              dev_id[dev], dev_id[peer], lost, REBOOT_LOSS_HOLD));
    wait_session(second_at + REBOOT_LOSS_HOLD, 8 * sync_guard + 4000, "after the peer's second reset", resync_at);
    tb_log::info($sformatf("the pair synchronized again at cycle %0d", resync_at));
    strict_start();

    wait_cycles(2000);
    wait_synced();
    check_flowing("after the peer's second reset");
    finish_reboot();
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
