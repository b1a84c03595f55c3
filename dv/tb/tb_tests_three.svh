// =============================================================================
// tb_tests_three.svh : three-device peer reset tests
// =============================================================================

class tb_three extends tb_gaps;
  localparam int RATE_TOLERANCE  = 10;   // permille of the window before the reset

  function new(virtual tb_ctl_if #(.DEVS(TB_DEVS)) ctl_if, virtual tb_apb_if apb0, virtual tb_apb_if apb1);
    super.new(ctl_if, apb0, apb1);
  endfunction

  virtual task run_feature(string name, output bit found);
    found = 1;
    case (name)
      "peer_reset_rate": test_peer_reset_rate();
      default:           super.run_feature(name, found);
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Rates between two devices
  // ---------------------------------------------------------------------------

  // Egress figures at device dst of the packets from device src, up to the
  // end of the last of them
  function rate_tally_t pair_tally(int src, int dst);
    rate_tally_t t;
    host_monitor m;
    m = egr[dst];
    t.bytes = 0;
    t.packets = 0;
    t.last = 0;
    foreach (m.st_flow_bytes[key]) begin
      if ((key >> 8) != dev_id[src]) continue;
      t.bytes += m.st_flow_bytes[key];
      t.packets += m.st_flow_packets[key];
      if (m.st_flow_last[key] > t.last) t.last = m.st_flow_last[key];
    end
    return t;
  endfunction

  // Paced traffic from device d, one turn of destinations per weight
  function void paced_mix(int d, int rate_gbps, int dests[$], int tc);
    paced(d, rate_gbps, dests, tc, 0);
    ing[d].cfg.len_mode = LEN_CYCLE;
    ing[d].cfg.len_cycle = '{64, 1500, 300, 700, 129};
    ing[d].cfg.len_next = 0;
  endfunction

  function void start_third(int tc, int rate_gbps);
    int dests[$];
    dests.delete();
    foreach (ports[i]) begin
      dests.push_back(sysport(0, ports[i]));
      dests.push_back(sysport(1, ports[i]));
    end
    paced_mix(2, 2 * rate_gbps, dests, tc);
  endfunction

  // ---------------------------------------------------------------------------
  // Peer reset under steady traffic
  // ---------------------------------------------------------------------------

  // Devices 1 and 2 exchange paced traffic, and device 3 sends to both and
  // receives from both. Device 3 then takes a core reset and comes back
  // through Sync. The rates from 1 to 2 and from 2 to 1, measured at the
  // egress between packet ends, must stay within 1 % of the window before
  // the reset in a window that covers the reset, the Sync and the peer-reset
  // pass, and in a window after it. Every packet between 1 and 2 accepted
  // from the window before the reset on must arrive. Device 3 exchanges half
  // the peers' rate (+peer_rate, Gb/s) with each of them.
  task test_peer_reset_rate();
    int tc;
    int peer_rate;
    int third_rate;
    int span;
    int during_tail;
    longint reset_at;
    longint sync_at;
    rate_tally_t from[2];
    rate_tally_t to[2];
    real rates[3][2];
    string names[3];
    bit fast;
    int excused;

    span = arg_int("window", 40000);
    during_tail = arg_int("tail", 20000);
    skew = arg_int("skew", 64);
    peer_rate = arg_int("peer_rate", 40);
    third_rate = peer_rate / 2;
    perf_bring_up(2);
    for (int d = 0; d < TB_DEVS; d++) share_egress_buffer(d, ports.size());
    tc = 2;

    // Two turns to the peer for each turn to device 3
    for (int d = 0; d < 2; d++) begin
      int dests[$];
      foreach (ports[i]) dests.push_back(sysport(1 - d, ports[i]));
      foreach (ports[i]) dests.push_back(sysport(1 - d, ports[i]));
      foreach (ports[i]) dests.push_back(sysport(2, ports[i]));
      paced_mix(d, peer_rate + third_rate, dests, tc);
    end
    start_third(tc, third_rate);
    wait_cycles(warmup);
    sb.strict_tally = 1;
    sb.strict_from[0][1] = cycle;
    sb.strict_from[1][0] = cycle;

    // Before
    for (int d = 0; d < 2; d++) from[d] = pair_tally(d, 1 - d);
    wait_cycles(span);
    for (int d = 0; d < 2; d++) begin
      to[d] = pair_tally(d, 1 - d);
      rates[0][d] = tally_rate(from[d], to[d]);
      from[d] = to[d];
    end

    // During: the reset, the Sync and the pass over the VOQs toward device 3
    reset_at = cycle;
    core_reset_pulse(2);
    first_access_after_core_reset(2);
    read_reset_figures(2);
    configure_device(2);
    share_egress_buffer(2, ports.size());
    wait_synced();

    // Packets that devices 1 and 2 accepted toward device 3 before the Sync
    // may go out on the old session's credit and die at the unsynchronized
    // receiver, which counts cells only, so they join the reset allowance
    excused = 0;
    foreach (sb.flows[key])
      foreach (sb.flows[key][i])
        if (sb.flows[key][i].dst == 2 && !sb.flows[key][i].exposed_dst) begin
          sb.flows[key][i].exposed_dst = 1;
          excused++;
        end
    sync_at = fe.session_start[0][2] > fe.session_start[1][2] ? fe.session_start[0][2] : fe.session_start[1][2];
    if (sync_at < reset_at) begin
      tb_log::error($sformatf("no new session of device 3 with both others was seen after its reset at cycle %0d",
                              reset_at));
      return;
    end
    start_third(tc, third_rate);
    wait_cycles(int'(sync_at + longint'(during_tail) - cycle));
    for (int d = 0; d < 2; d++) begin
      to[d] = pair_tally(d, 1 - d);
      rates[1][d] = tally_rate(from[d], to[d]);
    end
    tb_log::info($sformatf("device 3 reset at cycle %0d, synchronized with both others by cycle %0d, window ends at %0d, %0d packets toward it accepted before the Sync joined the reset allowance",
                           reset_at, sync_at, cycle, excused));

    // After
    wait_cycles(2000);
    for (int d = 0; d < 2; d++) from[d] = pair_tally(d, 1 - d);
    wait_cycles(span);
    for (int d = 0; d < 2; d++) rates[2][d] = tally_rate(from[d], pair_tally(d, 1 - d));

    names = '{"before", "during", "after"};
    for (int w = 0; w < 3; w++)
      for (int d = 0; d < 2; d++) begin
        real change;
        change = rates[0][d] > 0.0 ? (rates[w][d] - rates[0][d]) * 100.0 / rates[0][d] : 100.0;
        tb_log::info($sformatf("RATE peer reset %0d->%0d %s: %0.3f Gb/s, change %0.3f %%", dev_id[d], dev_id[1 - d],
                               names[w], rates[w][d], change));
        if (w != 0 && (change >= real'(RATE_TOLERANCE) / 10.0 || change <= -real'(RATE_TOLERANCE) / 10.0))
          miss($sformatf("%0d->%0d carried %0.3f Gb/s %s the reset of device 3 against %0.3f Gb/s before it (%0.3f %%)",
                         dev_id[d], dev_id[1 - d], rates[w][d], names[w], rates[0][d], change));
      end

    // The offered rate must have been carried before the reset, or the
    // windows compare a congested system
    fast = 1;
    for (int d = 0; d < 2; d++)
      if (rates[0][d] < real'(peer_rate) * 0.97) fast = 0;
    if (!fast)
      miss($sformatf("before the reset 1->2 carried %0.3f and 2->1 %0.3f Gb/s of the %0d offered", rates[0][0],
                     rates[0][1], peer_rate));

    sb.strict_from[0][1] = 64'h7FFF_FFFF_FFFF_FFFF;
    sb.strict_from[1][0] = 64'h7FFF_FFFF_FFFF_FFFF;
    stop_traffic();
    drain();
    end_of_test();
    tb_log::info($sformatf("packets between devices 1 and 2 not delivered: %0d from 1, %0d from 2",
                           sb.strict_missed_from[0], sb.strict_missed_from[1]));
    if (sb.strict_missed != 0)
      miss($sformatf("%0d packets between devices 1 and 2, accepted from the window before the reset on, were not delivered",
                     sb.strict_missed));
    check_protocol_errors();
    finish_misses();
  endtask
endclass
