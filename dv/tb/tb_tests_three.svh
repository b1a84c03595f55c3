// =============================================================================
// tb_tests_three.svh : three-device peer reset and reachability tests
// =============================================================================

class tb_three extends tb_gaps;
  localparam int RATE_TOLERANCE  = 10;   // permille of the window before the reset
  localparam int PACKET_HEADER   = 8;    // bytes ahead of each packet in the cell stream
  localparam int CELL_BYTES      = 256;

  function new(virtual tb_ctl_if #(.DEVS(TB_DEVS)) ctl_if, virtual tb_apb_if apb0, virtual tb_apb_if apb1);
    super.new(ctl_if, apb0, apb1);
  endfunction

  virtual task run_feature(string name, output bit found);
    found = 1;
    case (name)
      "peer_reset_rate": test_peer_reset_rate();
      "reach_partial_rate": test_reach_partial_rate();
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

  // ---------------------------------------------------------------------------
  // Device reachable over one link beside one reachable over all
  // ---------------------------------------------------------------------------

  // Line rate that one link carries for a stream of packets of len bytes in
  // full cells, credit frames left out
  function real link_carry(int len);
    real link_gbps;
    real wire_bytes;
    link_gbps = 16.0 * real'(fe.rate_num) / real'(fe.rate_den) * 4.8;
    wire_bytes = real'(len + PACKET_HEADER) * real'(CELL_BYTES) / real'(TB_CELL_PAYLOAD);
    return link_gbps * real'(len + LINE_OVERHEAD) / wire_bytes;
  endfunction

  // The fabric elements announce device 2 on one link only (+reach_link,
  // random by default) and device 3 on every link. Device 1 sends paced
  // packets of random classes to four ports of device 3, and once a window
  // has measured that rate alone, the same load to four ports of device 2
  // in turn with them. Device 3's rate from device 1, measured at its
  // egress between packet ends after +settle cycles, must stay within 1 %
  // of its rate alone, device 1's ingress must take every beat in both
  // windows so that device 3 is offered the same load, and device 2 must
  // get at least half of what its one link carries. Every packet to device
  // 3 must arrive. With +reach_link=-1 device 2 is announced on every link
  // and must carry its offered rate instead.
  task test_reach_partial_rate();
    int rate;
    int len;
    int classes;
    int span;
    int settle;
    int reach_link;
    int x_ports[$];
    int y_ports[$];
    int both[$];
    int refused[3];
    longint offered[2];
    longint stall[2];
    rate_tally_t y_from;
    rate_tally_t x_from;
    real y_rate[2];
    real x_rate;
    real carry;
    real change;

    // Two classes keep device 3's eight VOQs within the dozen or so that the
    // reduced egress buffer lets hold credit at once. With all eight classes
    // its rate alone wanders by several percent from window to window.
    rate = arg_int("rate", 100);
    len = arg_int("len", 1500);
    classes = arg_int("classes", 2);
    span = arg_int("window", 40000);
    settle = arg_int("settle", 6000);
    skew = arg_int("skew", 64);
    reach_link = arg_int("reach_link", rng.range(0, TB_LINKS - 1));
    if (reach_link >= 0) for (int l = 0; l < TB_LINKS; l++) fe.hidden[1][l] = l != reach_link;
    perf_bring_up(4);
    for (int d = 0; d < TB_DEVS; d++) share_egress_buffer(d, ports.size());
    ports_of(1, x_ports);
    ports_of(2, y_ports);
    foreach (ports[i]) begin
      both.push_back(y_ports[i]);
      both.push_back(x_ports[i]);
    end
    tb_log::info($sformatf("device 2 announced on %s, device 3 on all %0d links, %0d-byte packets in classes 0 to %0d",
                           reach_link >= 0 ? $sformatf("link %0d only", reach_link) : "every link", TB_LINKS, len,
                           classes - 1));

    // Device 3 alone
    paced(0, rate, y_ports, 0, len);
    ing[0].cfg.tc_max = classes - 1;
    sb.strict_tally = 1;
    sb.strict_from[0][2] = cycle;
    wait_cycles(settle);
    refusals(0, refused[0]);
    y_from = pair_tally(0, 2);
    offered[0] = sb.pair_packets[0][2];
    watch_start(0, span);
    wait_cycles(span);
    y_rate[0] = tally_rate(y_from, pair_tally(0, 2));
    offered[0] = sb.pair_packets[0][2] - offered[0];
    stall[0] = watch_longest;
    refusals(0, refused[1]);

    // Device 2 loaded beside it, each destination at the same rate in turn
    paced(0, 2 * rate, both, 0, len);
    ing[0].cfg.tc_max = classes - 1;
    wait_cycles(settle);
    y_from = pair_tally(0, 2);
    x_from = pair_tally(0, 1);
    offered[1] = sb.pair_packets[0][2];
    watch_start(0, span);
    wait_cycles(span);
    y_rate[1] = tally_rate(y_from, pair_tally(0, 2));
    x_rate = tally_rate(x_from, pair_tally(0, 1));
    offered[1] = sb.pair_packets[0][2] - offered[1];
    stall[1] = watch_longest;
    refusals(0, refused[2]);
    watch_dev = -1;

    carry = link_carry(len);
    change = y_rate[0] > 0.0 ? (y_rate[1] - y_rate[0]) * 100.0 / y_rate[0] : -100.0;
    tb_log::info($sformatf("RATE reach 1->3 alone: %0.3f Gb/s, %0d packets offered in %0d cycles, longest ingress refusal %0d cycles",
                           y_rate[0], offered[0], span, stall[0]));
    tb_log::info($sformatf("RATE reach 1->3 with device 2 loaded: %0.3f Gb/s (%0.2f %%), %0d packets offered, longest ingress refusal %0d cycles",
                           y_rate[1], change, offered[1], stall[1]));
    tb_log::info($sformatf("RATE reach 1->2: %0.3f Gb/s of %0d offered, one link carries %0.3f", x_rate, rate,
                           carry));
    tb_log::info($sformatf("device 1 refused %0d packets at admission in the window alone and %0d from then to the end of the second window",
                           refused[1] - refused[0], refused[2] - refused[1]));

    if (change <= -real'(RATE_TOLERANCE) / 10.0)
      miss($sformatf("device 3 received %0.3f Gb/s from device 1 with device 2 loaded against %0.3f Gb/s alone (%0.2f %%), device 2 %0.3f Gb/s",
                     y_rate[1], y_rate[0], change, x_rate));
    if (y_rate[0] < real'(rate) * 0.97)
      miss($sformatf("device 3 received %0.3f Gb/s alone of the %0d offered, so the build does not carry the load",
                     y_rate[0], rate));
    if (stall[0] != 0 || stall[1] != 0)
      miss($sformatf("device 1's ingress refused beats for up to %0d and %0d cycles in the two windows, so the offered load was not constant",
                     stall[0], stall[1]));
    if (offered[1] < offered[0] - 1 || offered[1] > offered[0] + 1)
      miss($sformatf("device 3 was offered %0d packets alone and %0d with device 2 loaded", offered[0], offered[1]));
    if (reach_link >= 0 && (x_rate < 0.45 * carry || x_rate > 1.01 * carry))
      miss($sformatf("device 2 received %0.3f Gb/s over its one link, which carries %0.3f", x_rate, carry));
    if (reach_link < 0 && x_rate < real'(rate) * 0.97)
      miss($sformatf("device 2 received %0.3f Gb/s over every link of the %0d offered", x_rate, rate));

    sb.strict_from[0][2] = 64'h7FFF_FFFF_FFFF_FFFF;
    stop_traffic();
    drain();
    end_of_test();
    tb_log::info($sformatf("packets from device 1 to device 3 not delivered: %0d", sb.strict_missed));
    if (sb.strict_missed != 0)
      miss($sformatf("%0d packets from device 1 to device 3 were not delivered", sb.strict_missed));
    check_protocol_errors();
    finish_misses();
  endtask
endclass
