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
      "reach_shared_link": test_reach_shared_link();
      "reach_stall_link":  test_reach_stall_link();
      "reach_plane_drop":  test_reach_plane_drop();
      "reach_retry_cost":  test_reach_retry_cost();
      "reach_block_all":   test_reach_block_all();
      "reach_remap":       test_reach_remap();
      "reach_block_later": test_reach_block_later();
      "reach_served_block": test_reach_served_block();
      "reach_slow_drain":  test_reach_slow_drain();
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

  // ---------------------------------------------------------------------------
  // Devices that share their links
  // ---------------------------------------------------------------------------

  // Paced traffic from device 1 to several devices at once, each with its
  // own packet length, number of ports and rate in Gb/s. One turn holds
  // whole packets of every device in proportion to its rate, interleaved,
  // and walks each device's ports in order. Each device's rate after the
  // rounding to whole packets is returned in offered.
  function void offer_split(int targets[$], int lens[$], int nports[$], real rates[$], int classes,
                            output real offered[$]);
    int counts[$];
    int sent[$];
    int dests[$];
    int sizes[$];
    real unit;
    real total_bytes;
    real total;

    // Packets per port and turn, one for the device that needs the fewest
    unit = 0.0;
    foreach (targets[k]) begin
      real per_port;
      per_port = rates[k] / real'(lens[k] + LINE_OVERHEAD) / real'(nports[k]);
      if (unit == 0.0 || per_port < unit) unit = per_port;
    end
    foreach (targets[k]) begin
      int n;
      n = int'(rates[k] / real'(lens[k] + LINE_OVERHEAD) / real'(nports[k]) / unit);
      counts.push_back(nports[k] * (n < 1 ? 1 : n));
      sent.push_back(0);
    end

    // Each slot goes to the device furthest behind its share of the turn
    forever begin
      int pick;
      real behind;
      pick = -1;
      behind = 2.0;
      foreach (targets[k]) begin
        real done;
        if (sent[k] == counts[k]) continue;
        done = real'(sent[k]) / real'(counts[k]);
        if (done < behind) begin
          behind = done;
          pick = k;
        end
      end
      if (pick < 0) break;
      dests.push_back(sysport(targets[pick], ports[sent[pick] % nports[pick]]));
      sizes.push_back(lens[pick]);
      sent[pick]++;
    end

    // The pace keeps the rates' sum, split by the bytes of the turn
    total = 0.0;
    total_bytes = 0.0;
    foreach (targets[k]) begin
      total += rates[k];
      total_bytes += real'(counts[k] * (lens[k] + LINE_OVERHEAD));
    end
    paced(0, 0, dests, 0, lens[0]);
    ing[0].cfg.pace_num = int'(5.0 * total);
    ing[0].cfg.tc_max = classes - 1;
    ing[0].cfg.len_mode = LEN_CYCLE;
    ing[0].cfg.len_cycle = sizes;
    ing[0].cfg.len_next = 0;
    offered.delete();
    foreach (targets[k]) begin
      offered.push_back(real'(ing[0].cfg.pace_num) / 5.0 * real'(counts[k] * (lens[k] + LINE_OVERHEAD)) / total_bytes);
      tb_log::info($sformatf("offer to device %0d: %0d packets of %0d bytes a turn over %0d ports, %0.3f Gb/s",
                             dev_id[targets[k]], counts[k], lens[k], nports[k], offered[k]));
    end
  endfunction

  // Split of a capacity when its destination ports are served in turn: a
  // port that asks for less than an equal part gets what it asks, and the
  // others split the rest equally. Demands and capacity share one unit.
  function void port_shares(real demand[$], int nports[$], real capacity, output real shares[$]);
    real left;
    int ports_left;
    bit done[$];
    shares.delete();
    left = capacity;
    ports_left = 0;
    foreach (demand[k]) begin
      shares.push_back(0.0);
      done.push_back(0);
      ports_left += nports[k];
    end

    // Smallest demand per port first
    forever begin
      int pick;
      pick = -1;
      foreach (demand[k])
        if (!done[k] && (pick < 0 || demand[k] / real'(nports[k]) < demand[pick] / real'(nports[pick]))) pick = k;
      if (pick < 0) break;
      if (demand[pick] / real'(nports[pick]) <= left / real'(ports_left)) shares[pick] = demand[pick];
      else shares[pick] = left * real'(nports[pick]) / real'(ports_left);
      left -= shares[pick];
      ports_left -= nports[pick];
      done[pick] = 1;
    end
  endfunction

  // The fabric elements announce devices 2 and 3 on one link only
  // (+reach_link, random by default). Device 1 offers each of them a share
  // (+share, percent) of what that link carries for its packets, with the
  // lengths +len2 and +len3 over +ports2 and +ports3 ports, in classes 0 and 1
  // at random. After +settle cycles each device's rate from device 1 is
  // measured at its egress over the same +window cycles, from the bytes of the
  // packets that end inside the window, as a part of what the link carries for
  // its packets. Both devices are timed from the window's start to its end
  // rather than between their own packet ends, because the link serves them in
  // runs of bursts. An interval of device 3 that ended inside a run of device
  // 2 would raise device 3's rate and with it device 2's part, which is the
  // rest of what both got. Each window edge splits a packet of either device,
  // so the window is made long enough for one 1,520-byte line packet (7,296 /
  // W Gb/s over W cycles) to be a fifth of the 3 % tolerance on device 2's
  // part of about 15.3 Gb/s, which needs W of at least 79,500 cycles. The
  // scheduler serves the destination ports in turn, so the two rates together
  // are split as port_shares gives, and each device must receive 97 % of its
  // part. A port that asks for less than an equal part gets it only once its
  // VOQ holds enough for a full turn, so the settle time covers that backlog
  // building up. The parts are in bytes, which turns give only while the
  // bursts match: a burst may overrun its balance by one packet, so with +len2
  // and +len3 apart the longer packets take more than their part. Both
  // together must get 80 % of the link and no more than it carries, and each
  // device must receive packets in every +slice cycles of the window.
  // Admission may refuse packets, and every packet it takes must arrive. With
  // +reach_link=-1 both devices are announced on every link and must receive
  // 97 % of their offers.
  task test_reach_shared_link();
    int targets[$];
    int lens[$];
    int nports[$];
    real asked[$];
    real offers[$];
    real demands[$];
    real shares[$];
    int share;
    int classes;
    int span;
    int settle;
    int slice;
    int reach_link;
    int links;
    int refused[2];
    int starved;
    int starved_dev;
    longint starved_at;
    rate_tally_t from[2];
    rate_tally_t last[2];
    real rates[2];
    real fractions[2];
    real carry[2];
    real capacity;
    real wanted;
    real used;
    longint opened;
    longint closed;

    lens = '{arg_int("len2", 1500), arg_int("len3", 1500)};
    nports = '{arg_int("ports2", 1), arg_int("ports3", 4)};
    share = arg_int("share", 60);
    classes = arg_int("classes", 2);
    span = arg_int("window", 80000);
    settle = arg_int("settle", 40000);
    slice = arg_int("slice", 5000);
    skew = arg_int("skew", 64);
    reach_link = arg_int("reach_link", rng.range(0, TB_LINKS - 1));
    links = reach_link >= 0 ? 1 : TB_LINKS;
    if (reach_link >= 0)
      for (int l = 0; l < TB_LINKS; l++) begin
        fe.hidden[1][l] = l != reach_link;
        fe.hidden[2][l] = l != reach_link;
      end
    perf_bring_up(4);
    for (int d = 0; d < TB_DEVS; d++) share_egress_buffer(d, ports.size());
    targets = '{1, 2};
    foreach (targets[k]) begin
      carry[k] = link_carry(lens[k]);
      asked.push_back(carry[k] * real'(share) / 100.0);
    end
    tb_log::info($sformatf("devices 2 and 3 announced on %s, one link carries %0.3f and %0.3f Gb/s of their packets",
                           reach_link >= 0 ? $sformatf("link %0d only", reach_link) : "every link", carry[0],
                           carry[1]));

    // Both devices loaded from the start
    offer_split(targets, lens, nports, asked, classes, offers);
    wait_cycles(settle);
    refusals(0, refused[0]);
    foreach (targets[k]) begin
      from[k] = pair_tally(0, targets[k]);
      last[k] = from[k];
    end
    opened = cycle;

    // Window in slices, none of which may pass a device by
    starved = 0;
    starved_dev = -1;
    starved_at = 0;
    for (int s = 0; s < span / slice; s++) begin
      wait_cycles(slice);
      foreach (targets[k]) begin
        rate_tally_t now_tally;
        now_tally = pair_tally(0, targets[k]);
        if (now_tally.packets == last[k].packets) begin
          starved++;
          if (starved_dev < 0) begin
            starved_dev = targets[k];
            starved_at = cycle;
          end
        end
        last[k] = now_tally;
      end
    end
    closed = cycle;
    refusals(0, refused[1]);

    // Parts of one link: a saturated link is split as the scheduler serves
    // the ports, otherwise every device must get its offer
    capacity = 100.0 * real'(links);
    wanted = 0.0;
    used = 0.0;
    foreach (targets[k]) begin
      rates[k] = gbps(last[k].bytes - from[k].bytes, last[k].packets - from[k].packets, closed - opened);
      fractions[k] = rates[k] * 100.0 / carry[k];
      demands.push_back(offers[k] * 100.0 / carry[k]);
      wanted += demands[k];
      used += fractions[k];
    end
    port_shares(demands, nports, wanted > capacity ? used : wanted, shares);
    foreach (targets[k])
      tb_log::info($sformatf("RATE shared link 1->%0d: %0.3f Gb/s of %0.3f offered, %0.2f %% of one link for %0d-byte packets (%0.3f Gb/s), its part %0.2f %%, %0d packets over %0d ports",
                             dev_id[targets[k]], rates[k], offers[k], fractions[k], lens[k], carry[k], shares[k],
                             last[k].packets - from[k].packets, nports[k]));
    tb_log::info($sformatf("device 1 refused %0d packets at admission in the window from cycle %0d to %0d",
                           refused[1] - refused[0], opened, closed));

    foreach (targets[k])
      if (fractions[k] < 0.97 * shares[k])
        miss($sformatf("device %0d received %0.3f Gb/s from device 1, %0.2f %% of one link against its part of %0.2f %% of the %0.2f %% that devices 2 and 3 got together over %s",
                       dev_id[targets[k]], rates[k], fractions[k], shares[k], used,
                       reach_link >= 0 ? $sformatf("link %0d", reach_link) : "every link"));
    if (wanted > capacity && used < 0.8 * capacity)
      miss($sformatf("devices 2 and 3 received %0.3f and %0.3f Gb/s from device 1 over link %0d, together %0.2f %% of what it carries",
                     rates[0], rates[1], reach_link, used));
    if (used > 1.01 * capacity)
      miss($sformatf("devices 2 and 3 received %0.3f and %0.3f Gb/s, more than their links carry (%0.2f %% of one link)",
                     rates[0], rates[1], used));
    if (starved != 0)
      miss($sformatf("device %0d received nothing from device 1 in the %0d-cycle slice ending at cycle %0d (%0d such slices of both devices), device 2 %0.3f and device 3 %0.3f Gb/s over the window",
                     dev_id[starved_dev], slice, starved_at, starved, rates[0], rates[1]));

    stop_traffic();
    drain();
    end_of_test();
    tb_log::info($sformatf("packets from device 1 not delivered: %0d to device 2 and %0d to device 3",
                           sb.missed_pair[0][1], sb.missed_pair[0][2]));
    check_protocol_errors();
    finish_misses();
  endtask

  // Device 3 is announced on every link and device 2 on two (+reach_link and
  // +other_link, random by default). Device 1 sends paced +len-byte packets in
  // classes 0 and 1 at +rate Gb/s to four ports of device 3 and at +rate2 Gb/s
  // to four ports of device 2. After +settle cycles a window of +window cycles
  // measures both rates. The fabric element of the first of device 2's links
  // then frees no data buffer of any device for +stall cycles, so device 1
  // runs out of data credit on that link, and a second window measures from
  // +open cycles into the stall to its end. Device 3's rate must stay within
  // 1 % of the window before, and every packet to device 3 must arrive. Device
  // 2 must receive 97 % of its offer in the second window over its other link,
  // and every packet that device 1 accepts toward it from +lead cycles into
  // the stall on must arrive. Cells to device 2 given to the stalled link
  // before then may be dropped by the loss timeout, and the end checks count
  // each packet to device 2 as delivered or dropped. With +no_stall the link
  // is never held and the same windows are measured.
  //
  // Both windows are timed between packet ends, each known to one packet. One
  // 1,520-byte line packet over W cycles is 7,296 / W Gb/s, and for it to be
  // at most a quarter of the 3 % tolerance on device 2's 20 Gb/s, W must be at
  // least 48,640 cycles. The second window opens once the 16 data credits of
  // the stalled link have run out and a loss timeout, tick and fabric skew
  // (1,200, 200 and 600 cycles) have passed since the last cell to device 2 on
  // it. A window opened earlier starts at device 2's last packet end ahead of
  // the held cells, so the packets lost there count against its rate.
  task test_reach_stall_link();
    int rate;
    int rate2;
    int len;
    int classes;
    int span;
    int settle;
    int stall;
    int lead;
    int open_at;
    int stall_link;
    int other_link;
    bit no_stall;
    int targets[$];
    int lens[$];
    int nports[$];
    real asked[$];
    real offers[$];
    int refused[3];
    longint held[2];
    rate_tally_t from[2];
    real base_rate[2];
    real stall_rate[2];
    real change;
    longint losses;
    longint missed_late;
    string second;

    rate = arg_int("rate", 100);
    rate2 = arg_int("rate2", 20);
    len = arg_int("len", 1500);
    classes = arg_int("classes", 2);
    span = arg_int("window", 50000);
    settle = arg_int("settle", 6000);
    lead = arg_int("lead", 2000);
    open_at = arg_int("open", 4000);
    stall = arg_int("stall", open_at + span);
    skew = arg_int("skew", 64);
    no_stall = $test$plusargs("no_stall");
    second = no_stall ? "in the second window, no stall of" : "while no data credit came back on";
    stall_link = arg_int("reach_link", rng.range(0, TB_LINKS - 1));
    other_link = arg_int("other_link", (stall_link + rng.range(1, TB_LINKS - 1)) % TB_LINKS);
    for (int l = 0; l < TB_LINKS; l++) fe.hidden[1][l] = l != stall_link && l != other_link;

    // The cells held on the stalled link reach the fabric after the stall,
    // and its stream checkers take them in order there
    if (!no_stall) begin
      fe.stream_gap_wait = stall + 10000;
      faults = 1;
    end
    perf_bring_up(4);
    for (int d = 0; d < TB_DEVS; d++) share_egress_buffer(d, ports.size());
    tb_log::info($sformatf("device 2 announced on links %0d and %0d, device 3 on all %0d, link %0d %s",
                           other_link, stall_link, TB_LINKS, stall_link,
                           no_stall ? "never stalls" : $sformatf("stalls for %0d cycles", stall)));

    targets = '{1, 2};
    lens = '{len, len};
    nports = '{4, 4};
    asked = '{real'(rate2), real'(rate)};
    offer_split(targets, lens, nports, asked, classes, offers);
    sb.strict_tally = 1;
    sb.strict_from[0][2] = cycle;
    wait_cycles(settle);

    // Before
    refusals(0, refused[0]);
    foreach (targets[k]) from[k] = pair_tally(0, targets[k]);
    watch_start(0, span);
    wait_cycles(span);
    foreach (targets[k]) base_rate[k] = tally_rate(from[k], pair_tally(0, targets[k]));
    held[0] = watch_longest;
    refusals(0, refused[1]);

    // During: no data buffer freed on the stalled plane
    if (!no_stall) for (int d = 0; d < TB_DEVS; d++) fe.free_hold_until[d][stall_link] = cycle + longint'(stall);
    wait_cycles(lead);
    sb.strict_from[0][1] = cycle;
    wait_cycles(open_at - lead);
    foreach (targets[k]) from[k] = pair_tally(0, targets[k]);
    watch_start(0, stall - open_at);
    wait_cycles(stall - open_at);
    foreach (targets[k]) stall_rate[k] = tally_rate(from[k], pair_tally(0, targets[k]));
    held[1] = watch_longest;
    refusals(0, refused[2]);
    watch_dev = -1;
    sb.strict_from[0][1] = 64'h7FFF_FFFF_FFFF_FFFF;
    sb.strict_from[0][2] = 64'h7FFF_FFFF_FFFF_FFFF;

    change = base_rate[1] > 0.0 ? (stall_rate[1] - base_rate[1]) * 100.0 / base_rate[1] : -100.0;
    tb_log::info($sformatf("RATE stall 1->3 before: %0.3f Gb/s, %s link %0d: %0.3f Gb/s (%0.2f %%)",
                           base_rate[1], second, stall_link, stall_rate[1], change));
    tb_log::info($sformatf("RATE stall 1->2 before: %0.3f Gb/s, %s link %0d: %0.3f Gb/s over link %0d, %0.3f offered",
                           base_rate[0], second, stall_link, stall_rate[0], other_link, offers[0]));
    tb_log::info($sformatf("device 1 refused %0d and %0d packets at admission and held a beat for up to %0d and %0d cycles in the two windows",
                           refused[1] - refused[0], refused[2] - refused[1], held[0], held[1]));

    if (change >= real'(RATE_TOLERANCE) / 10.0 || change <= -real'(RATE_TOLERANCE) / 10.0)
      miss($sformatf("device 3 received %0.3f Gb/s from device 1 %s link %0d against %0.3f Gb/s before (%0.2f %%), device 2 %0.3f Gb/s during and %0.3f before",
                     stall_rate[1], second, stall_link, base_rate[1], change, stall_rate[0], base_rate[0]));
    if (base_rate[1] < offers[1] * 0.97 || base_rate[0] < offers[0] * 0.97)
      miss($sformatf("before the stall device 3 received %0.3f of %0.3f Gb/s and device 2 %0.3f of %0.3f, so the build does not carry the load",
                     base_rate[1], offers[1], base_rate[0], offers[0]));

    stop_traffic();
    drain();

    // The held cells are lost like cells lost on the way, so their charge
    // is retired by probes and settles before the counters are compared
    if (!no_stall) wait_cycles(TB_SETTLE_BOUND);
    end_of_test();
    losses = loss_drops(1);
    missed_late = sb.strict_missed - sb.missed_pair[0][2];
    tb_log::info($sformatf("device 2 counted %0d packets to the loss timeout and %0d cells out of window, device 3 %0d and %0d; packets from device 1 not delivered: %0d to device 2 (%0d accepted from %0d cycles into the stall on) and %0d to device 3",
                           losses, cnt(1, C_REO_DROP_WINDOW), loss_drops(2), cnt(2, C_REO_DROP_WINDOW),
                           sb.missed_pair[0][1], missed_late, lead, sb.missed_pair[0][2]));
    if (missed_late != 0)
      miss($sformatf("of the packets that device 1 accepted toward device 2 from %0d cycles into the stall of link %0d on, %0d were not delivered, although link %0d had data credit (device 2 counted %0d packets to the loss timeout)",
                     lead, stall_link, missed_late, other_link, losses));
    if (stall_rate[0] < offers[0] * 0.97)
      miss($sformatf("device 2 received %0.3f Gb/s from device 1 over link %0d %s link %0d, %0.3f offered, device 3 %0.3f Gb/s during and %0.3f before",
                     stall_rate[0], other_link, second, stall_link, offers[0], stall_rate[1], base_rate[1]));
    if (sb.missed_pair[0][2] != 0)
      miss($sformatf("%0d packets from device 1 to device 3 were not delivered", sb.missed_pair[0][2]));
    check_protocol_errors();
    finish_misses();
  endtask

  // ---------------------------------------------------------------------------
  // Turns over several devices
  // ---------------------------------------------------------------------------

  // Slots of one turn for groups of the given sizes, each slot to the group
  // furthest behind its own size
  function void mix_order(int counts[$], output int order[$]);
    int sent[$];
    order.delete();
    foreach (counts[k]) sent.push_back(0);
    forever begin
      int pick;
      real behind;
      pick = -1;
      behind = 2.0;
      foreach (counts[k]) begin
        real done;
        if (sent[k] == counts[k]) continue;
        done = real'(sent[k]) / real'(counts[k]);
        if (done < behind) begin
          behind = done;
          pick = k;
        end
      end
      if (pick < 0) break;
      order.push_back(pick);
      sent[pick]++;
    end
  endfunction

  // Paced traffic from device 1 over the VOQs of device 3 and device 2,
  // len-byte packets to device 3 at rate Gb/s and len2-byte ones to device 2
  // at about rate2, one pass over device 2's VOQs per so many over device
  // 3's. The offer to device 2 after the rounding to whole passes is
  // returned, and so is the spread that a window edge gives device 3's
  // packet count.
  // Device 3's VOQs over +classes classes and device 2's over +classes2, on
  // the same ports
  function void beside_lists(int classes, int classes2, ref int y_dests[$], ref int y_classes[$],
                             ref int x_dests[$], ref int x_classes[$]);
    for (int tc = 0; tc < classes; tc++)
      foreach (ports[i]) begin
        y_dests.push_back(sysport(2, ports[i]));
        y_classes.push_back(tc);
      end
    for (int tc = 0; tc < classes2; tc++)
      foreach (ports[i]) begin
        x_dests.push_back(sysport(1, ports[i]));
        x_classes.push_back(tc);
      end
  endfunction

  // Device 3 alone: paced traffic, a settle, then one window
  task window_alone(int rate, int len, int settle, int span, int y_dests[$], int y_classes[$],
                    output int refused_before, output int refused_after, output real y_rate,
                    output longint offered, output longint stall);
    rate_tally_t y_from;

    paced(0, rate, y_dests, 0, len);
    ing[0].cfg.dest_tc = y_classes;
    sb.strict_tally = 1;
    sb.strict_from[0][2] = cycle;
    wait_cycles(settle);
    refusals(0, refused_before);
    y_from = pair_tally(0, 2);
    offered = sb.pair_packets[0][2];
    watch_start(0, span);
    wait_cycles(span);
    y_rate = tally_rate(y_from, pair_tally(0, 2));
    offered = sb.pair_packets[0][2] - offered;
    stall = watch_longest;
    refusals(0, refused_after);
  endtask

  // Both devices loaded: a settle, then one window
  task window_beside(int settle, int span, output int refused_after, output real y_rate, output real x_rate,
                     output longint offered, output longint stall);
    rate_tally_t y_from;
    rate_tally_t x_from;

    wait_cycles(settle);
    y_from = pair_tally(0, 2);
    x_from = pair_tally(0, 1);
    offered = sb.pair_packets[0][2];
    watch_start(0, span);
    wait_cycles(span);
    y_rate = tally_rate(y_from, pair_tally(0, 2));
    x_rate = tally_rate(x_from, pair_tally(0, 1));
    offered = sb.pair_packets[0][2] - offered;
    stall = watch_longest;
    refusals(0, refused_after);
    watch_dev = -1;
  endtask

  // Window of 400 packets to device 3 at least, so that one packet moves its
  // rate by a quarter of the tolerance at most
  function int beside_span(int span, int len, int rate);
    int least;
    least = int'($ceil(4000.0 / real'(RATE_TOLERANCE) * real'(len + LINE_OVERHEAD) * 4.8 / real'(rate)));
    return span < least ? least : span;
  endfunction

  // Device 3's rate beside the blocked destinations must stay within the
  // tolerance of its rate alone, at the same offer and with no refused beat.
  // The phrase where names the blocked destinations in the rate miss, and
  // beside in the logs and the offer miss.
  task check_beside(string label, string beside, string where, int rate, int len, int span, real y_rate[2],
                    real x_rate, real x_offer, longint offered[2], longint stall[2], int refused[3], int spread);
    real change;

    change = y_rate[0] > 0.0 ? (y_rate[1] - y_rate[0]) * 100.0 / y_rate[0] : -100.0;
    tb_log::info($sformatf("RATE %s 1->3 alone: %0.3f Gb/s, %0d packets offered in %0d cycles, longest ingress refusal %0d cycles",
                           label, y_rate[0], offered[0], span, stall[0]));
    tb_log::info($sformatf("RATE %s 1->3 %s: %0.3f Gb/s (%0.2f %%), %0d packets offered, longest ingress refusal %0d cycles",
                           label, beside, y_rate[1], change, offered[1], stall[1]));
    tb_log::info($sformatf("RATE %s 1->2: %0.3f Gb/s of %0.3f offered", label, x_rate, x_offer));
    tb_log::info($sformatf("device 1 refused %0d packets at admission in the window alone and %0d from then to the end of the second window",
                           refused[1] - refused[0], refused[2] - refused[1]));

    if (y_rate[0] < real'(rate) * 0.97)
      miss($sformatf("device 3 received %0.3f Gb/s alone of the %0d offered, so the build does not carry the load",
                     y_rate[0], rate));
    if (change >= real'(RATE_TOLERANCE) / 10.0 || change <= -real'(RATE_TOLERANCE) / 10.0)
      miss($sformatf("device 3 received %0.3f Gb/s of %0d-byte packets from device 1 %s against %0.3f Gb/s alone (%0.2f %%), device 1 refused %0d packets at admission",
                     y_rate[1], len, where, y_rate[0], change, refused[2] - refused[1]));
    if (stall[0] != 0 || stall[1] != 0)
      miss($sformatf("device 1's ingress refused beats for up to %0d and %0d cycles in the two windows, so the offered load was not constant",
                     stall[0], stall[1]));
    if (offered[1] < offered[0] - spread || offered[1] > offered[0] + spread)
      miss($sformatf("device 3 was offered %0d packets alone and %0d %s, %0d apart at most",
                     offered[0], offered[1], beside, spread));
  endtask

  function void offer_beside(int y_dests[$], int y_classes[$], int x_dests[$], int x_classes[$], int len, int len2,
                             int rate, int rate2, output real x_offer, output int spread);
    int repeats;
    int counts[$];
    int order[$];
    int sent[2];
    int dests[$];
    int dest_classes[$];
    int lens[$];
    longint y_bytes;
    longint x_bytes;
    longint pace_num;
    longint pace_den;
    longint common;

    y_bytes = longint'(y_dests.size()) * longint'(len + LINE_OVERHEAD);
    x_bytes = longint'(x_dests.size()) * longint'(len2 + LINE_OVERHEAD);
    repeats = int'(real'(x_bytes) * real'(rate) / (real'(rate2) * real'(y_bytes)));
    if (repeats < 1) repeats = 1;
    x_offer = real'(rate) * real'(x_bytes) / (real'(repeats) * real'(y_bytes));
    counts.push_back(repeats * y_dests.size());
    counts.push_back(x_dests.size());
    mix_order(counts, order);

    // A window edge can fall on either side of a packet to device 2, which
    // moves the count of device 3 by the packets that its bytes stand for
    spread = 1 + (len2 + len + 2 * LINE_OVERHEAD - 1) / (len + LINE_OVERHEAD);
    sent = '{0, 0};
    foreach (order[i]) begin
      if (order[i] == 0) begin
        dests.push_back(y_dests[sent[0] % y_dests.size()]);
        dest_classes.push_back(y_classes[sent[0] % y_dests.size()]);
        lens.push_back(len);
      end else begin
        dests.push_back(x_dests[sent[1]]);
        dest_classes.push_back(x_classes[sent[1]]);
        lens.push_back(len2);
      end
      sent[order[i]]++;
    end

    // The pace keeps device 3's bytes at its rate alone exactly
    pace_num = 5 * longint'(rate) * (longint'(repeats) * y_bytes + x_bytes);
    pace_den = longint'(PACE_DEN) * longint'(repeats) * y_bytes;
    common = gcd(pace_num, pace_den);
    pace_num /= common;
    pace_den /= common;
    if (pace_num > 64'h7FFF_FFFF || pace_den > 64'h7FFF_FFFF)
      tb_log::error($sformatf("pace %0d / %0d does not fit the driver", pace_num, pace_den));
    paced(0, 0, dests, 0, len);
    ing[0].cfg.dest_tc = dest_classes;
    ing[0].cfg.len_mode = LEN_CYCLE;
    ing[0].cfg.len_cycle = lens;
    ing[0].cfg.len_next = 0;
    ing[0].cfg.pace_num = int'(pace_num);
    ing[0].cfg.pace_den = int'(pace_den);
  endfunction

  // ---------------------------------------------------------------------------
  // Device that one plane leaves out
  // ---------------------------------------------------------------------------

  // The fabric element of one link (+drop_link, random by default) leaves
  // device 2 out of its announcements and routes, so device 2 is reached
  // over the other three links and device 3 over all four. Device 1 sends
  // paced +len-byte packets in classes 0 and 1 at random to four ports of
  // device 3 at +rate Gb/s, and once a window has measured that rate alone,
  // also +rate2 Gb/s to four ports of device 2 in the same turn. The offer
  // to device 2 must need more than one link and fit in the links that
  // reach it, and both offers together must fit in the links they share.
  // In the second window device 3's rate must stay within 1 % of its rate
  // alone and device 2 must receive its offer within 3 %. Device 1's
  // ingress must take every beat, device 3 must be offered the same packet
  // count within one in both windows, and every packet to devices 2 and 3
  // must arrive. With +both the element leaves device 3 out as well. With
  // +drop_at the element stops announcing device 2 that many cycles after
  // device 2's load starts, and the packets to device 2 must arrive from
  // +lead cycles after the change on, while earlier ones may be counted as
  // lost. With +drop_link=-1 every link reaches both devices.
  //
  // Both windows are timed between packet ends to device 3, so a rate is off
  // by the change in device 3's packets in flight between the two ends, over
  // the packets in the window. That change is a packet or two, and a few
  // dozen cycles of traffic for short packets. Each window therefore holds
  // 500 of device 3's packets, (len + 20) * 4.8 / rate cycles apart, so that
  // one packet is a fifth of the 1 % tolerance, and lasts at least 40,000
  // cycles.
  task test_reach_plane_drop();
    int rate;
    int rate2;
    int len;
    int classes;
    int span;
    int settle;
    int drop_link;
    int drop_at;
    int lead;
    bit both;
    int links;
    int shared;
    int x_ports[$];
    int y_ports[$];
    int counts[$];
    int order[$];
    int sent[2];
    int dests[$];
    int refused[3];
    longint offered[2];
    longint stall[2];
    longint step;
    rate_tally_t y_from;
    rate_tally_t x_from;
    real y_rate[2];
    real x_rate;
    real carry;
    real change;
    real spacing;
    string route;

    rate = arg_int("rate", 100);
    rate2 = arg_int("rate2", 60);
    len = arg_int("len", 1500);
    classes = arg_int("classes", 2);
    spacing = real'(len + LINE_OVERHEAD) * 4.8 / real'(rate);
    span = int'(5000.0 * spacing / real'(RATE_TOLERANCE));
    if (span < 40000) span = 40000;
    span = arg_int("window", span);
    settle = arg_int("settle", 6000);
    drop_at = arg_int("drop_at", -1);
    lead = arg_int("lead", 2000);
    skew = arg_int("skew", 64);
    both = $test$plusargs("both");
    drop_link = arg_int("drop_link", rng.range(0, TB_LINKS - 1));
    if (drop_link >= 0) begin
      if (drop_at < 0) fe.hidden[1][drop_link] = 1;
      if (both) fe.hidden[2][drop_link] = 1;
    end

    // Cells toward device 2 on their way at the change may be lost, and the
    // end checks then count them as drops
    if (drop_link >= 0 && drop_at >= 0) faults = 1;
    links = drop_link >= 0 ? TB_LINKS - 1 : TB_LINKS;
    shared = both ? links : TB_LINKS;
    route = drop_link >= 0 ? $sformatf("the %0d links other than link %0d", links, drop_link) : "every link";
    carry = link_carry(len);
    if (real'(rate2) <= carry || real'(rate2) >= real'(links) * carry ||
        real'(rate + rate2) >= real'(shared) * carry)
      tb_log::error($sformatf("offers of %0d and %0d Gb/s do not fit the test: one link carries %0.3f Gb/s of %0d-byte packets, device 2 has %0d links and the two devices share %0d",
                              rate2, rate, carry, len, links, shared));
    perf_bring_up(4);
    for (int d = 0; d < TB_DEVS; d++) share_egress_buffer(d, ports.size());
    ports_of(1, x_ports);
    ports_of(2, y_ports);
    tb_log::info($sformatf("device 2 reached over %s%s, device 3 over %s, one link carries %0.3f Gb/s of %0d-byte packets",
                           route, drop_at >= 0 ? $sformatf(" from %0d cycles into its load", drop_at) : "",
                           both ? route : "every link", carry, len));

    // Device 3 alone
    paced(0, rate, y_ports, 0, len);
    ing[0].cfg.tc_max = classes - 1;
    sb.strict_tally = 1;
    sb.strict_from[0][2] = cycle;
    if (drop_at < 0) sb.strict_from[0][1] = cycle;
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

    // Device 2 loaded beside it, both over their ports in turn
    counts.push_back(x_ports.size() * rate2 / int'(gcd(rate, rate2)));
    counts.push_back(y_ports.size() * rate / int'(gcd(rate, rate2)));
    mix_order(counts, order);
    sent = '{0, 0};
    foreach (order[i]) begin
      if (order[i] == 0) dests.push_back(x_ports[sent[0] % x_ports.size()]);
      else dests.push_back(y_ports[sent[1] % y_ports.size()]);
      sent[order[i]]++;
    end
    paced(0, rate + rate2, dests, 0, len);
    ing[0].cfg.tc_max = classes - 1;

    // Plane change under load
    step = 0;
    if (drop_link >= 0 && drop_at >= 0) begin
      wait_cycles(drop_at);
      fe.hidden[1][drop_link] = 1;
      wait_cycles(lead);
      sb.strict_from[0][1] = cycle;
      step = longint'(lead);
    end
    if (longint'(settle) > step) wait_cycles(settle - int'(step));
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

    change = y_rate[0] > 0.0 ? (y_rate[1] - y_rate[0]) * 100.0 / y_rate[0] : -100.0;
    tb_log::info($sformatf("RATE plane drop 1->3 alone: %0.3f Gb/s, %0d packets offered in %0d cycles, longest ingress refusal %0d cycles",
                           y_rate[0], offered[0], span, stall[0]));
    tb_log::info($sformatf("RATE plane drop 1->3 with device 2 loaded: %0.3f Gb/s (%0.2f %%), %0d packets offered, longest ingress refusal %0d cycles",
                           y_rate[1], change, offered[1], stall[1]));
    tb_log::info($sformatf("RATE plane drop 1->2: %0.3f Gb/s of %0d offered (%0.2f %%) over %s, which carry %0.3f",
                           x_rate, rate2, (x_rate - real'(rate2)) * 100.0 / real'(rate2), route,
                           real'(links) * carry));
    tb_log::info($sformatf("device 1 refused %0d packets at admission in the window alone and %0d from then to the end of the second window",
                           refused[1] - refused[0], refused[2] - refused[1]));

    if (y_rate[0] < real'(rate) * 0.97)
      miss($sformatf("device 3 received %0.3f Gb/s alone of the %0d offered, so the build does not carry the load",
                     y_rate[0], rate));
    if (x_rate < 0.97 * real'(rate2) || x_rate > 1.03 * real'(rate2))
      miss($sformatf("device 2 received %0.3f Gb/s from device 1 of the %0d offered over %s, which carry %0.3f, device 3 %0.3f Gb/s against %0.3f alone",
                     x_rate, rate2, route, real'(links) * carry, y_rate[1], y_rate[0]));
    if (change >= real'(RATE_TOLERANCE) / 10.0 || change <= -real'(RATE_TOLERANCE) / 10.0)
      miss($sformatf("device 3 received %0.3f Gb/s from device 1 beside device 2 against %0.3f Gb/s alone (%0.2f %%), device 2 %0.3f Gb/s of %0d over %s",
                     y_rate[1], y_rate[0], change, x_rate, rate2, route));
    if (stall[0] != 0 || stall[1] != 0)
      miss($sformatf("device 1's ingress refused beats for up to %0d and %0d cycles in the two windows, so the offered load was not constant",
                     stall[0], stall[1]));
    if (offered[1] < offered[0] - 1 || offered[1] > offered[0] + 1)
      miss($sformatf("device 3 was offered %0d packets alone and %0d with device 2 loaded", offered[0], offered[1]));

    sb.strict_from[0][1] = 64'h7FFF_FFFF_FFFF_FFFF;
    sb.strict_from[0][2] = 64'h7FFF_FFFF_FFFF_FFFF;
    stop_traffic();
    drain();

    // Cells discarded at the change leave a charge that probes and settles
    // retire, so the counters are compared once that has happened
    if (faults) wait_cycles(TB_SETTLE_BOUND);
    end_of_test();
    tb_log::info($sformatf("packets from device 1 not delivered: %0d to device 2 and %0d to device 3, %0d that had to arrive; device 2 counted %0d packets to the loss timeout, device 1 %0d parkings and %0d group discards",
                           sb.missed_pair[0][1], sb.missed_pair[0][2], sb.strict_missed, loss_drops(1),
                           cnt(0, C_SCHED_PARKED), cnt(0, C_FTX_NO_ROUTE)));
    if (sb.strict_missed != 0)
      miss($sformatf("%0d packets from device 1 that had to arrive were not delivered (%0d to device 2, %0d to device 3)",
                     sb.strict_missed, sb.missed_pair[0][1], sb.missed_pair[0][2]));
    check_protocol_errors();
    finish_misses();
  endtask

  // ---------------------------------------------------------------------------
  // Refused bursts beside short ones
  // ---------------------------------------------------------------------------

  // The fabric elements announce device 2 on one link only (+reach_link,
  // random by default) and device 3 on every link. Device 1 sends paced
  // +len-byte packets (64 by default) at +rate Gb/s to +classes classes of
  // +ports ports of device 3 in turn, so a VOQ holds only a few packets
  // when its credit comes. Once a window has measured that rate alone, the
  // same turn also carries +len2-byte packets at about +rate2 Gb/s to
  // +classes2 classes of the same ports of device 2, far more than its link
  // carries. Device 3's rate from device 1, measured at its egress between
  // packet ends after +settle cycles, must stay within 1 % of its rate
  // alone, the window alone must carry 97 % of the offer, device 1's ingress
  // must take every beat in both windows, and device 3's packet counts in
  // the two windows may differ by one plus the packets that one packet to
  // device 2 stands for in the pace. Device 2 must receive 97 % of its
  // offer where its links carry it, else 45 to 101 % of what they carry.
  // Every packet to device 3 must arrive. With +reach_link=-1 device 2 is
  // announced on every link.
  task test_reach_retry_cost();
    int rate;
    int rate2;
    int len;
    int len2;
    int nports;
    int classes;
    int classes2;
    int span;
    int settle;
    int reach_link;
    int links;
    int spread;
    int y_dests[$];
    int y_classes[$];
    int x_dests[$];
    int x_classes[$];
    int refused[3];
    longint offered[2];
    longint stall[2];
    real y_rate[2];
    real x_rate;
    real x_offer;
    real carry;
    real change;
    string route;

    rate = arg_int("rate", 100);
    rate2 = arg_int("rate2", 100);
    len = arg_int("len", 64);
    len2 = arg_int("len2", 1500);
    nports = arg_int("ports", 16);
    classes = arg_int("classes", 2);
    classes2 = arg_int("classes2", 8);
    span = arg_int("window", 40000);
    settle = arg_int("settle", 40000);
    skew = arg_int("skew", 64);
    reach_link = arg_int("reach_link", rng.range(0, TB_LINKS - 1));
    if (reach_link >= 0) for (int l = 0; l < TB_LINKS; l++) fe.hidden[1][l] = l != reach_link;
    links = reach_link >= 0 ? 1 : TB_LINKS;
    route = reach_link >= 0 ? $sformatf("link %0d only", reach_link) : "every link";
    perf_bring_up(nports);

    // A quarter of the egress buffer per port, as with four ports. An equal
    // share of sixteen is below what one credit charges, which stops a port.
    for (int d = 0; d < TB_DEVS; d++) share_egress_buffer(d, 4);
    beside_lists(classes, classes2, y_dests, y_classes, x_dests, x_classes);

    // Device 3 alone
    window_alone(rate, len, settle, span, y_dests, y_classes, refused[0], refused[1], y_rate[0], offered[0],
                 stall[0]);

    offer_beside(y_dests, y_classes, x_dests, x_classes, len, len2, rate, rate2, x_offer, spread);
    carry = link_carry(len2);
    tb_log::info($sformatf("device 2 announced on %s, device 3 on all %0d links; %0d-byte packets to %0d VOQs of device 3 at %0d Gb/s and %0d-byte ones to %0d VOQs of device 2 at %0.3f Gb/s, of which its links carry %0.3f",
                           route, TB_LINKS, len, y_dests.size(), rate, len2, x_dests.size(), x_offer,
                           real'(links) * carry));

    // Device 2 loaded beside it
    window_beside(settle, span, refused[2], y_rate[1], x_rate, offered[1], stall[1]);

    change = y_rate[0] > 0.0 ? (y_rate[1] - y_rate[0]) * 100.0 / y_rate[0] : -100.0;
    tb_log::info($sformatf("RATE retry cost 1->3 alone: %0.3f Gb/s, %0d packets offered in %0d cycles, longest ingress refusal %0d cycles",
                           y_rate[0], offered[0], span, stall[0]));
    tb_log::info($sformatf("RATE retry cost 1->3 with device 2 loaded: %0.3f Gb/s (%0.2f %%), %0d packets offered, longest ingress refusal %0d cycles",
                           y_rate[1], change, offered[1], stall[1]));
    tb_log::info($sformatf("RATE retry cost 1->2: %0.3f Gb/s of %0.3f offered over %s, which carries %0.3f", x_rate,
                           x_offer, route, real'(links) * carry));
    tb_log::info($sformatf("device 1 refused %0d packets at admission in the window alone and %0d from then to the end of the second window",
                           refused[1] - refused[0], refused[2] - refused[1]));

    if (y_rate[0] < real'(rate) * 0.97)
      miss($sformatf("device 3 received %0.3f Gb/s alone of the %0d offered, so the build does not carry the load",
                     y_rate[0], rate));
    if (change >= real'(RATE_TOLERANCE) / 10.0 || change <= -real'(RATE_TOLERANCE) / 10.0)
      miss($sformatf("device 3 received %0.3f Gb/s of %0d-byte packets from device 1 with device 2 overloaded against %0.3f Gb/s alone (%0.2f %%), device 2 %0.3f Gb/s over %s",
                     y_rate[1], len, y_rate[0], change, x_rate, route));
    if (stall[0] != 0 || stall[1] != 0)
      miss($sformatf("device 1's ingress refused beats for up to %0d and %0d cycles in the two windows, so the offered load was not constant",
                     stall[0], stall[1]));
    if (offered[1] < offered[0] - spread || offered[1] > offered[0] + spread)
      miss($sformatf("device 3 was offered %0d packets alone and %0d with device 2 loaded, %0d apart at most",
                     offered[0], offered[1], spread));
    if (x_offer < real'(links) * carry && x_rate < 0.97 * x_offer)
      miss($sformatf("device 2 received %0.3f Gb/s over %s of the %0.3f offered", x_rate, route, x_offer));
    if (x_offer >= real'(links) * carry && (x_rate < 0.45 * real'(links) * carry || x_rate > 1.01 * real'(links) * carry))
      miss($sformatf("device 2 received %0.3f Gb/s over %s, which carries %0.3f", x_rate, route,
                     real'(links) * carry));

    sb.strict_from[0][2] = 64'h7FFF_FFFF_FFFF_FFFF;
    stop_traffic();
    drain();
    end_of_test();
    tb_log::info($sformatf("packets from device 1 not delivered: %0d to device 2 and %0d to device 3; device 2 counted %0d packets to the loss timeout, device 1 %0d bursts and %0d parkings",
                           sb.missed_pair[0][1], sb.missed_pair[0][2], loss_drops(1), cnt(0, C_SCHED_BURST),
                           cnt(0, C_SCHED_PARKED)));
    if (sb.strict_missed != 0)
      miss($sformatf("%0d packets from device 1 to device 3 were not delivered", sb.strict_missed));
    check_protocol_errors();
    finish_misses();
  endtask

  // ---------------------------------------------------------------------------
  // Whole device blocked at its egress
  // ---------------------------------------------------------------------------

  // Every link announces both devices. Device 1 sends paced +len-byte
  // packets at +rate Gb/s to +classes classes of +ports ports of device 3,
  // and once a window has measured that rate alone, the same turn also
  // carries +len2-byte packets at about +rate2 Gb/s to +classes2 classes of
  // the same ports of device 2, every one of which is held in xoff at its
  // egress from then to the end. Device 3's rate from device 1, measured at
  // its egress between packet ends after +settle cycles, must stay within
  // 1 % of its rate alone, the window alone must carry 97 % of the offer,
  // device 1's ingress must take every beat in both windows, and device 3's
  // packet counts in the two windows may differ as in reach_retry_cost.
  // Every packet to device 3 must arrive. The xoff is lifted at the end, and
  // every packet to device 2 that does not arrive then must be one that
  // device 1 counted as refused.
  //
  // With +block_first, device 2's ports go into xoff after the window alone
  // and device 1 sends only device 2's packets at +rate2 Gb/s for +fill
  // cycles, which must end in refusals, before the turn of both starts. With
  // +block_own, device 1's own ports are held in xoff as well and device 2's
  // share of the turn is split over both devices. The window is stretched
  // where needed to hold 400 packets to device 3, a quarter of the
  // tolerance each.
  task test_reach_block_all();
    int rate;
    int rate2;
    int len;
    int len2;
    int nports;
    int classes;
    int classes2;
    int span;
    int settle;
    int spread;
    int y_dests[$];
    int y_classes[$];
    int x_dests[$];
    int x_classes[$];
    int refused[3];
    longint offered[2];
    longint stall[2];
    real y_rate[2];
    real x_rate;
    real x_offer;
    bit first;
    bit own;
    int fill;
    int free_pages[2];
    int refused_fill[2];
    string held_text;

    rate = arg_int("rate", 100);
    rate2 = arg_int("rate2", 100);
    len = arg_int("len", 64);
    len2 = arg_int("len2", 1500);
    first = $test$plusargs("block_first");
    own = $test$plusargs("block_own");
    fill = arg_int("fill", 40000);
    nports = arg_int("ports", 16);
    classes = arg_int("classes", 2);
    classes2 = arg_int("classes2", 8);
    span = arg_int("window", 40000);
    settle = arg_int("settle", 40000);
    skew = arg_int("skew", 64);
    perf_bring_up(nports);

    // A quarter of the egress buffer per port, as in reach_retry_cost
    for (int d = 0; d < TB_DEVS; d++) share_egress_buffer(d, 4);
    beside_lists(classes, classes2, y_dests, y_classes, x_dests, x_classes);
    if (own)
      for (int tc = 0; tc < classes2; tc++)
        foreach (ports[i]) begin
          x_dests.push_back(sysport(0, ports[i]));
          x_classes.push_back(tc);
        end
    held_text = own ? "every port of devices 1 and 2 in xoff" : "every port of device 2 in xoff";
    if (first) held_text = {held_text, " from before device 3's load"};

    span = beside_span(span, len, rate);

    // Device 3 alone
    window_alone(rate, len, settle, span, y_dests, y_classes, refused[0], refused[1], y_rate[0], offered[0],
                 stall[0]);

    // Blocked destinations
    foreach (ports[i]) begin
      egr[1].hold_xoff(ports[i], 1 << 30, cycle);
      if (own) egr[0].hold_xoff(ports[i], 1 << 30, cycle);
    end

    // Blocked destinations alone
    if (first) begin
      reg_read(0, R_FREE_PAGES, free_pages[0]);
      refusals(0, refused_fill[0]);
      paced(0, rate2, x_dests, 0, len2);
      ing[0].cfg.dest_tc = x_classes;
      wait_cycles(fill);
      reg_read(0, R_FREE_PAGES, free_pages[1]);
      refusals(0, refused_fill[1]);
      tb_log::info($sformatf("%0d-byte packets at %0d Gb/s to %0d VOQs with %s for %0d cycles: device 1 FREE_PAGES %0d before and %0d after, %0d packets refused at admission",
                             len2, rate2, x_dests.size(), held_text, fill, free_pages[0], free_pages[1],
                             refused_fill[1] - refused_fill[0]));
      if (refused_fill[1] == refused_fill[0])
        miss($sformatf("device 1 refused no packet in %0d cycles of load to blocked destinations, so they did not take the pool",
                       fill));
    end

    // Device 3 beside them
    offer_beside(y_dests, y_classes, x_dests, x_classes, len, len2, rate, rate2, x_offer, spread);
    tb_log::info($sformatf("%s; %0d-byte packets to %0d VOQs of device 3 at %0d Gb/s and %0d-byte ones to %0d blocked VOQs at %0.3f Gb/s; window %0d cycles",
                           held_text, len, y_dests.size(), rate, len2, x_dests.size(), x_offer, span));
    window_beside(settle, span, refused[2], y_rate[1], x_rate, offered[1], stall[1]);

    check_beside("block all", "with device 2 blocked", {"with ", held_text}, rate, len, span, y_rate, x_rate,
                 x_offer, offered, stall, refused, spread);

    end_refused();
  endtask

  // Traffic stops and every hold is lifted. No drop cause other than
  // admission is open to these tests, so every packet that did not arrive
  // must be one of device 1's refusals. The phrase beside names device 2's
  // state in the miss of device 3's packets.
  task end_refused(string beside = "with device 2 blocked");
    longint blocked;
    longint refused_end;

    sb.strict_from[0][2] = 64'h7FFF_FFFF_FFFF_FFFF;
    stop_traffic();
    drain();
    end_of_test();

    blocked = sb.missed_pair[0][0] + sb.missed_pair[0][1] + sb.missed_pair[0][2];
    refused_end = cnt(0, C_ING_DROP_ADMISSION) + cnt(0, C_ING_DROP_NO_DESC);
    tb_log::info($sformatf("packets from device 1 not delivered: %0d to device 1, %0d to device 2 and %0d to device 3; device 1 refused %0d at admission and %0d for descriptors",
                           sb.missed_pair[0][0], sb.missed_pair[0][1], sb.missed_pair[0][2],
                           cnt(0, C_ING_DROP_ADMISSION), cnt(0, C_ING_DROP_NO_DESC)));
    if (blocked != refused_end)
      miss($sformatf("%0d packets from device 1 were not delivered (%0d to device 2) against %0d refused at its ingress",
                     blocked, sb.missed_pair[0][1], refused_end));
    if (sb.strict_missed != 0)
      miss($sformatf("%0d packets from device 1 to device 3 were not delivered %s", sb.strict_missed, beside));
    check_protocol_errors();
    finish_misses();
  endtask

  // ---------------------------------------------------------------------------
  // VOQ port moved to another device under traffic
  // ---------------------------------------------------------------------------

  localparam int VS_BACKLOG_BYTES   = 0;
  localparam int VS_BACKLOG_PACKETS = 1;
  localparam int VS_OWED            = 6;
  localparam int VS_COUNT           = 7;
  localparam int VS_COUNT_UNKNOWN   = 29;   // bit of the backlog word

  // Backlog of the VOQs of one VOQ port
  task port_backlog(int d, int voq_port, output longint packets, output longint bytes);
    packets = 0;
    bytes = 0;
    for (int tc = 0; tc < 8; tc++) begin
      longint value;
      voq_state(d, (voq_port << 3) | tc, VS_BACKLOG_PACKETS, value);
      packets += value & 'hFFFF;
      voq_state(d, (voq_port << 3) | tc, VS_BACKLOG_BYTES, value);
      bytes += value;
    end
  endtask

  // Polls until every VOQ of the VOQ port is empty, with no positive balance
  // and no owed return bytes, or until the limit
  task wait_port_idle(int d, int voq_port, int limit, output bit idle, output longint balance);
    longint deadline;
    deadline = cycle + longint'(limit);
    forever begin
      idle = 1;
      balance = 0;
      for (int tc = 0; tc < 8; tc++) begin
        longint backlog;
        longint raw;
        longint owed;
        voq_state(d, (voq_port << 3) | tc, VS_BACKLOG_PACKETS, backlog);
        voq_state(d, (voq_port << 3) | tc, VS_BALANCE, raw);
        voq_state(d, (voq_port << 3) | tc, VS_OWED, owed);
        balance += signed_balance(raw);
        if ((backlog & 'hFFFF) != 0 || signed_balance(raw) > 0 || owed != 0) idle = 0;
      end
      if (idle || cycle >= deadline) return;
      wait_cycles(500);
    end
  endtask

  // VOQ_ATTR write, repeated every 200 cycles while it completes with
  // pslverr, up to the bound
  task attr_write(int d, int voq_port, int data, int bound, output int refused, output bit kept);
    longint deadline;
    deadline = cycle + longint'(bound);
    refused = 0;
    kept = 0;
    reg_write(d, R_TBL_ADDR, (TBL_VOQ_ATTR << 16) | voq_port);
    reg_write(d, R_TBL_WDATA, data);
    forever begin
      int rdata;
      bit err;
      bit completed;
      apb[d].access(1, R_TBL_CMD, 2, 'hF, rdata, err, completed);
      if (!completed) return;
      if (!err) begin
        pkm_dpi_apb_write(d, R_TBL_CMD, 2, 'hF);
        kept = 1;
        return;
      end
      pkm_dpi_table_refused(d);
      refused++;
      if (cycle >= deadline) return;
      wait_cycles(200);
    end
  endtask

  // Packets of device 1's VOQ port still on the books when its entry
  // changes may leave for the old destination or the new one, so each is
  // expected on both, at most once in all
  function void expect_either(int voq_port, int dst, int port, ref int uids[$]);
    int keys[$];
    exp_pkt copies[$];
    foreach (sb.flows[key]) keys.push_back(key);
    foreach (keys[k]) begin
      exp_pkt flow[$];
      flow = sb.flows[keys[k]];
      foreach (flow[i]) begin
        exp_pkt p;
        exp_pkt c;
        p = flow[i];
        if (p.src != 0 || (p.voq >> 3) != voq_port || p.alt != 0) continue;
        c = new();
        c.uid = p.uid;
        c.len = p.len;
        c.hash = p.hash;
        c.src = p.src;
        c.dst = dst;
        c.src_sysport = p.src_sysport;
        c.dst_id = dev_id[dst];
        c.port = port;
        c.tc = p.tc;
        c.voq = p.voq;
        c.cost = p.cost;
        c.cycle = p.cycle;
        c.on_wire = 0;
        c.exposed = 0;
        c.exposed_dst = 0;
        c.must = 0;
        c.mc = 0;
        c.alt = 2;
        p.alt = 1;
        p.must = 0;
        copies.push_back(c);
        sb.alt_count[p.uid][0] = 1;
        sb.alt_count[p.uid][1] = 1;
        sb.alt_got[p.uid][0] = 0;
        sb.alt_got[p.uid][1] = 0;
        sb.mc_src[p.uid] = p.src;
        uids.push_back(p.uid);
      end
    end
    foreach (copies[i]) begin
      exp_pkt flow[$];
      int key;
      key = scoreboard::flow_key(copies[i].src_sysport, copies[i].dst_id, copies[i].port, copies[i].tc);
      if (sb.flows.exists(key)) flow = sb.flows[key];
      flow.push_back(copies[i]);
      sb.flows[key] = flow;
    end
  endfunction

  // Credit counts of the eight VOQs of one VOQ port
  task port_counts(int d, int voq_port, output int counts[8]);
    for (int tc = 0; tc < 8; tc++) begin
      longint value;
      voq_state(d, (voq_port << 3) | tc, VS_COUNT, value);
      counts[tc] = int'(value);
    end
  endtask

  // Every credit count of a VOQ port unknown, as a VOQ_ATTR write leaves it
  task check_counts_unknown(int voq_port);
    for (int tc = 0; tc < 8; tc++) begin
      longint flags;
      longint count;
      voq_state(0, (voq_port << 3) | tc, VS_BACKLOG_PACKETS, flags);
      voq_state(0, (voq_port << 3) | tc, VS_COUNT, count);
      if (!flags[VS_COUNT_UNKNOWN] || count != 0)
        tb_log::error($sformatf("VOQ %0d reads count %0d with the unknown bit %0d right after the VOQ_ATTR write of its VOQ port, where the count must be unknown and read zero",
                                (voq_port << 3) | tc, count, flags[VS_COUNT_UNKNOWN]));
    end
  endtask

  // Credit counts of a VOQ port once every credit message has arrived. A
  // class that carried traffic must know its count, and a known count must
  // be the last that the destination sent to the pair.
  task check_counts_known(int voq_port, int dst, int port, bit [7:0] used);
    for (int tc = 0; tc < 8; tc++) begin
      longint flags;
      longint count;
      int key;
      int sent;
      voq_state(0, (voq_port << 3) | tc, VS_BACKLOG_PACKETS, flags);
      voq_state(0, (voq_port << 3) | tc, VS_COUNT, count);
      key = (dst << 12) | (port << 3) | tc;
      sent = fe.sent_count.exists(key) ? fe.sent_count[key] : -1;
      if (flags[VS_COUNT_UNKNOWN] ? (used[tc] || count != 0) : count != longint'(sent))
        miss($sformatf("VOQ %0d reads count %0d with the unknown bit %0d at the end, and device %0d last sent count %0d to port %0d class %0d",
                       (voq_port << 3) | tc, count, flags[VS_COUNT_UNKNOWN], dst + 1, sent, port, tc));
    end
  endtask

  // One move of a VOQ port of device 1 by the procedure of the interface
  // specification, section 7.1, with the old port held in xoff until the
  // flush. With held the entry is written at once instead, and the xoff is
  // lifted after the first attempt. Without map_new the new pair gets no
  // MAP entry, as for an unused VOQ port.
  task remap_move(int voq_port, int from_dev, int from_port, int to_dev, int to_port, bit map_new, bit held,
                  int bound, ref int either[$]);
    int attempts;
    int retries;
    int counts[8];
    bit kept;
    bit idle;
    longint balance;

    port_counts(0, voq_port, counts);
    idle = 1;
    balance = 0;
    if (!held) begin
      for (int tc = 0; tc < 8; tc++) reg_write(0, R_FLUSH, (voq_port << 3) | tc);
      egr[from_dev].release_xoff();
      wait_port_idle(0, voq_port, 20000, idle, balance);
      if (!idle)
        miss($sformatf("VOQ port %0d was not empty, without positive balance and owed bytes, within 20,000 cycles of its flush",
                       voq_port));
      attr_write(0, voq_port, (to_port << 8) | dev_id[to_dev], bound, attempts, kept);
    end else begin
      attr_write(0, voq_port, (to_port << 8) | dev_id[to_dev], 0, attempts, kept);
      egr[from_dev].release_xoff();
      retries = 0;
      if (!kept) attr_write(0, voq_port, (to_port << 8) | dev_id[to_dev], bound, retries, kept);
      attempts += retries;
    end
    if (!kept)
      tb_log::error($sformatf("VOQ_ATTR of VOQ port %0d still refused after %0d cycles", voq_port, bound));

    // A VOQ port that still holds packets asks the new pair for credit at
    // once, so its MAP entry is not held back for the count check
    if (kept && !held) check_counts_unknown(voq_port);

    if (held) expect_either(voq_port, to_dev, to_port, either);
    if (map_new) tbl_write(0, TBL_MAP, sysport(to_dev, to_port), 'h8000 | voq_port);
    tbl_write(0, TBL_MAP, sysport(from_dev, from_port), 0);
    voq_port_of[0].delete(sysport(from_dev, from_port));
    if (map_new) voq_port_of[0][sysport(to_dev, to_port)] = voq_port;
    tb_log::info($sformatf("VOQ port %0d moved from %0d.%0d to %0d.%0d: VOQ_ATTR kept=%0d after %0d refusals, balance of its VOQs %0d bytes, counts %p before the move, %0d packets on the books",
                           voq_port, dev_id[from_dev], from_port, dev_id[to_dev], to_port, kept, attempts, balance,
                           counts, either.size()));
  endtask

  // Device 1 sends paced +len-byte packets at +rate Gb/s in classes 0 and 1
  // to the ports of devices 2 and 3 in turn. One port of device 2 is held in
  // xoff until its VOQ port v at device 1 holds +backlog packets. The
  // traffic to that port then stops, v's eight VOQs are flushed, the xoff
  // is lifted, and once VOQ_STATE shows every VOQ of v empty with no
  // positive balance and no owed bytes, v's VOQ_ATTR entry is moved to a
  // port of device 3 that no VOQ port named (retried on pslverr for up to
  // +attr_bound cycles), the mapping of that port is pointed at v and the
  // mapping of the old one is cleared. The traffic then runs to the other
  // ports of device 2, the ports of device 3 and the new port, each at the
  // same rate as before, which is +rate over the number of ports in turn.
  // In a window of +window cycles (20,000 at least) after +settle cycles,
  // devices 2 and 3 and every new pair must each receive 97 % of that
  // offer, device 1 must refuse no packet and take every beat, and every
  // packet to device 3, and to device 2 from the move on, must arrive. The
  // packets of the moved VOQ ports that did not arrive must be those that
  // BUF_PKT_FLUSHED counts, and the moved VOQ ports must hold no packet
  // once the traffic has drained. Between the VOQ_ATTR write and the MAP
  // write, VOQ_STATE must show each VOQ of the moved port with its credit
  // count unknown (word 1 bit 29) and word 7 zero. At the end each class
  // that carried traffic must know its count, and a known count must be
  // the last that the new destination sent.
  //
  // With +remap_port, v moves to a port of device 2 that no VOQ port named
  // instead.
  //
  // With +remap_reuse, a port q of device 3 is held in xoff as well, and its
  // VOQ port u, whose credit count must be above zero in classes 0 and 1,
  // is moved first by the same procedure to a port of device 3 that no VOQ
  // port names, with no MAP entry, as an unused VOQ port. SYNC_GUARD cycles
  // after that VOQ_ATTR write, v moves onto q, whose credit count at device
  // 3 is therefore not zero. Every packet to devices 2 and 3 from the moves
  // on must arrive.
  //
  // With +remap_held there is no flush, no wait and no count check before
  // the MAP write: the entry is written while v holds packets, and the
  // xoff is lifted after the first attempt.
  // The write may be refused until v is empty or kept at once. The packets
  // of v not delivered by the time it is kept may go to either device, at
  // most once each, or be counted as dropped, and the later traffic must
  // keep its rates as above.
  task test_reach_remap();
    int rate;
    int len;
    int span;
    int settle;
    int want_backlog;
    int bound;
    bit held;
    bit same_device;
    bit reuse;
    int old_port;
    int new_dev;
    int new_port;
    int vp;
    int reused_port;
    int released_vp;
    int threshold;
    int x_ports;
    int y_ports;
    int counts[8];
    int dests[$];
    int either[$];
    int flushed_vp[$];
    int moved[$];
    int moved_dev[$];
    int moved_port[$];
    int refused[2];
    int outcome[3];
    longint wait_start;
    longint backlog_packets;
    longint backlog_bytes;
    longint released_packets;
    longint flushed;
    longint missing_moved;
    longint missing_other;
    longint refused_end;
    longint stall;
    rate_tally_t x_from;
    rate_tally_t y_from;
    rate_tally_t moved_from[$];
    real x_rate;
    real y_rate;
    real share;

    rate = arg_int("rate", 160);
    len = arg_int("len", 1500);
    span = arg_int("window", 30000);
    settle = arg_int("settle", 6000);
    want_backlog = arg_int("backlog", 4);
    bound = arg_int("attr_bound", 20000);
    skew = arg_int("skew", 64);
    held = $test$plusargs("remap_held");
    same_device = $test$plusargs("remap_port");
    reuse = $test$plusargs("remap_reuse");
    if (span < 20000) tb_log::error($sformatf("a window of %0d cycles is shorter than the 20,000 the test needs", span));
    if (same_device && reuse) tb_log::error("+remap_port and +remap_reuse cannot be given together");

    // BUF_PKT_FLUSHED is checked here rather than by the end checks
    flushes = 1;
    perf_bring_up(4);
    for (int d = 0; d < TB_DEVS; d++) share_egress_buffer(d, ports.size() + 1);
    old_port = ports[rng.range(0, ports.size() - 1)];
    new_port = unused_port();
    new_dev = same_device ? 1 : 2;
    vp = voq_port_of[0][sysport(1, old_port)];
    reused_port = -1;
    released_vp = -1;
    if (reuse) begin
      reused_port = ports[rng.range(0, ports.size() - 1)];
      released_vp = voq_port_of[0][sysport(2, reused_port)];
    end
    threshold = pkm_dpi_reg(new_dev, R_PAUSE_THRESHOLD + 4 * ports[0]);
    reg_write(new_dev, R_PAUSE_THRESHOLD + 4 * new_port, threshold);
    if (reuse)
      tb_log::info($sformatf("VOQ port %0d of device 1 leaves port %0d of device 3 for port %0d, then VOQ port %0d moves from port %0d of device 2 onto port %0d of device 3",
                             released_vp, reused_port, new_port, vp, old_port, reused_port));
    else
      tb_log::info($sformatf("VOQ port %0d of device 1 moves from port %0d of device 2 to port %0d of device %0d %s", vp,
                             old_port, new_port, new_dev + 1, held ? "while it holds packets" : "after a flush"));

    // Before: every port of both devices, one packet each in turn
    foreach (ports[i]) begin
      dests.push_back(sysport(1, ports[i]));
      dests.push_back(sysport(2, ports[i]));
    end
    paced(0, rate, dests, 0, len);
    ing[0].cfg.tc_max = 1;
    sb.strict_tally = 1;
    if (!reuse) sb.strict_from[0][2] = cycle;
    wait_cycles(settle);

    // Backlog behind the held ports
    egr[1].hold_xoff(old_port, 1 << 30, cycle);
    if (reuse) egr[2].hold_xoff(reused_port, 1 << 30, cycle);
    wait_start = cycle;
    backlog_packets = 0;
    released_packets = reuse ? 0 : longint'(want_backlog);
    while ((backlog_packets < longint'(want_backlog) || released_packets < longint'(want_backlog)) &&
           cycle < wait_start + 40000) begin
      wait_cycles(500);
      port_backlog(0, vp, backlog_packets, backlog_bytes);
      if (reuse) port_backlog(0, released_vp, released_packets, backlog_bytes);
    end

    // Traffic to the held ports stops, at the same rate per port
    dests.delete();
    foreach (ports[i]) begin
      if (ports[i] != old_port) dests.push_back(sysport(1, ports[i]));
      if (ports[i] != reused_port) dests.push_back(sysport(2, ports[i]));
    end
    paced(0, 0, dests, 0, len);
    ing[0].cfg.tc_max = 1;
    ing[0].cfg.pace_num = 5 * rate * dests.size();
    ing[0].cfg.pace_den = PACE_DEN * 2 * ports.size();
    wait_cycles(300);
    port_backlog(0, vp, backlog_packets, backlog_bytes);
    tb_log::info($sformatf("v holds %0d packets (%0d bytes) %0d cycles after port %0d of device 2 went into xoff",
                           backlog_packets, backlog_bytes, cycle - wait_start, old_port));
    if (backlog_packets == 0)
      miss($sformatf("VOQ port %0d held no packet with its port in xoff for %0d cycles, so the move was not made under load",
                     vp, cycle - wait_start));
    if (reuse) begin
      port_backlog(0, released_vp, released_packets, backlog_bytes);
      port_counts(0, released_vp, counts);
      tb_log::info($sformatf("u holds %0d packets (%0d bytes) with port %0d of device 3 in xoff, counts %p",
                             released_packets, backlog_bytes, reused_port, counts));
      if (released_packets == 0)
        miss($sformatf("VOQ port %0d held no packet with its port in xoff for %0d cycles, so the move was not made under load",
                       released_vp, cycle - wait_start));
      if (counts[0] == 0 || counts[1] == 0)
        miss($sformatf("VOQ port %0d had counts %p before its move, so port %0d of device 3 had no credit history in class 0 or 1",
                       released_vp, counts, reused_port));
    end

    // The moves. A released pair is named again only SYNC_GUARD cycles after
    // the write that released it.
    if (reuse) begin
      remap_move(released_vp, 2, reused_port, 2, new_port, 0, 0, bound, either);
      flushed_vp.push_back(released_vp);
      wait_cycles(pkm_dpi_reg(0, R_SYNC_GUARD));
      remap_move(vp, 1, old_port, 2, reused_port, 1, held, bound, either);
      flushed_vp.push_back(vp);
      moved.push_back(vp);
      moved_dev.push_back(2);
      moved_port.push_back(reused_port);
    end else begin
      remap_move(vp, 1, old_port, new_dev, new_port, 1, held, bound, either);
      flushed_vp.push_back(vp);
      moved.push_back(vp);
      moved_dev.push_back(new_dev);
      moved_port.push_back(new_port);
    end

    // After: the new pair joins the turn
    sb.strict_from[0][1] = cycle;
    if (reuse) sb.strict_from[0][2] = cycle;
    dests.delete();
    foreach (ports[i]) begin
      if (ports[i] != old_port) dests.push_back(sysport(1, ports[i]));
      dests.push_back(sysport(2, ports[i]));
    end
    if (!reuse) dests.push_back(sysport(new_dev, new_port));
    x_ports = 0;
    y_ports = 0;
    foreach (dests[i])
      if ((dests[i] >> 5) == dev_id[1]) x_ports++;
      else y_ports++;
    paced(0, rate, dests, 0, len);
    ing[0].cfg.tc_max = 1;
    wait_cycles(settle);
    refusals(0, refused[0]);
    x_from = pair_tally(0, 1);
    y_from = pair_tally(0, 2);
    foreach (moved[i]) moved_from.push_back(egress_tally(moved_dev[i], moved_port[i]));
    watch_start(0, span);
    wait_cycles(span);
    x_rate = tally_rate(x_from, pair_tally(0, 1));
    y_rate = tally_rate(y_from, pair_tally(0, 2));
    stall = watch_longest;
    refusals(0, refused[1]);
    watch_dev = -1;

    share = real'(rate) / real'(dests.size());
    tb_log::info($sformatf("RATE remap 1->2: %0.3f Gb/s of %0.3f offered over %0d ports", x_rate,
                           share * real'(x_ports), x_ports));
    tb_log::info($sformatf("RATE remap 1->3: %0.3f Gb/s of %0.3f offered over %0d ports", y_rate,
                           share * real'(y_ports), y_ports));
    tb_log::info($sformatf("device 1 refused %0d packets at admission and held a beat for up to %0d cycles in the window of %0d cycles from cycle %0d",
                           refused[1] - refused[0], stall, span, cycle - span));
    if (x_rate < 0.97 * share * real'(x_ports))
      miss($sformatf("device 2 received %0.3f Gb/s from device 1 after the move of VOQ port %0d, %0.3f offered",
                     x_rate, vp, share * real'(x_ports)));
    if (y_rate < 0.97 * share * real'(y_ports))
      miss($sformatf("device 3 received %0.3f Gb/s from device 1 after the move of VOQ port %0d, %0.3f offered",
                     y_rate, vp, share * real'(y_ports)));
    foreach (moved[i]) begin
      real moved_rate;
      moved_rate = tally_rate(moved_from[i], egress_tally(moved_dev[i], moved_port[i]));
      tb_log::info($sformatf("RATE remap %0d.%0d: %0.3f Gb/s of %0.3f offered through the moved VOQ port %0d",
                             dev_id[moved_dev[i]], moved_port[i], moved_rate, share, moved[i]));
      if (moved_rate < 0.97 * share)
        miss($sformatf("port %0d of device %0d received %0.3f Gb/s through the moved VOQ port %0d, %0.3f offered",
                       moved_port[i], moved_dev[i] + 1, moved_rate, moved[i], share));
    end
    if (refused[1] != refused[0] || stall != 0)
      miss($sformatf("device 1 refused %0d packets at admission and held a beat for up to %0d cycles after the move of VOQ port %0d",
                     refused[1] - refused[0], stall, vp));

    sb.strict_from[0][1] = 64'h7FFF_FFFF_FFFF_FFFF;
    sb.strict_from[0][2] = 64'h7FFF_FFFF_FFFF_FFFF;
    stop_traffic();
    drain();

    // Nothing left queued behind a moved VOQ port, and the counts learned
    if (reuse) check_counts_known(released_vp, 2, new_port, 8'h00);
    foreach (moved[i]) check_counts_known(moved[i], moved_dev[i], moved_port[i], 8'h03);
    foreach (flushed_vp[i]) begin
      port_backlog(0, flushed_vp[i], backlog_packets, backlog_bytes);
      port_counts(0, flushed_vp[i], counts);
      tb_log::info($sformatf("VOQ port %0d at the end: %0d packets (%0d bytes) queued, counts %p", flushed_vp[i],
                             backlog_packets, backlog_bytes, counts));
      if (backlog_packets != 0)
        miss($sformatf("the moved VOQ port %0d still holds %0d packets (%0d bytes) once the traffic has drained",
                       flushed_vp[i], backlog_packets, backlog_bytes));
    end
    end_of_test();

    flushed = cnt(0, C_BUF_PKT_FLUSHED);
    refused_end = cnt(0, C_ING_DROP_ADMISSION) + cnt(0, C_ING_DROP_NO_DESC);
    missing_moved = 0;
    missing_other = 0;
    foreach (sb.missed_off_wire[0][voq]) begin
      bit of_moved;
      of_moved = 0;
      foreach (flushed_vp[i]) if ((voq >> 3) == flushed_vp[i]) of_moved = 1;
      if (of_moved) missing_moved += sb.missed_off_wire[0][voq];
      else missing_other += sb.missed_off_wire[0][voq];
    end
    outcome = '{0, 0, 0};
    foreach (either[i])
      if (sb.alt_got[either[i]][0] + sb.alt_got[either[i]][1] > 1)
        tb_log::error($sformatf("packet %0d of VOQ port %0d reached both port %0d of device 2 and port %0d of device %0d",
                                either[i], vp, old_port, new_port, new_dev + 1));
      else if (sb.alt_got[either[i]][0] != 0) outcome[0]++;
      else if (sb.alt_got[either[i]][1] != 0) outcome[1]++;
      else outcome[2]++;
    tb_log::info($sformatf("remap: BUF_PKT_FLUSHED %0d, %0d packets of the moved VOQ ports and %0d of other VOQs missing, %0d refused; of the %0d packets of v on the books at the move %0d reached the old pair, %0d the new one and %0d neither",
                           flushed, missing_moved, missing_other, refused_end, either.size(), outcome[0], outcome[1],
                           outcome[2]));
    if (!held && flushed == 0)
      miss($sformatf("the flush of VOQ port %0d holding %0d packets counted nothing", vp, backlog_packets));
    if (!held && (missing_moved < flushed || missing_moved > flushed + refused_end))
      miss($sformatf("%0d packets of the moved VOQ ports are missing, BUF_PKT_FLUSHED is %0d with %0d refused at admission",
                     missing_moved, flushed, refused_end));
    if (missing_other > refused_end)
      miss($sformatf("%0d packets of VOQs other than the moved ones are missing with %0d refused at admission",
                     missing_other, refused_end));
    if (sb.strict_missed != 0)
      miss($sformatf("%0d packets from device 1 that had to arrive were not delivered (%0d to device 2, %0d to device 3)",
                     sb.strict_missed, sb.missed_pair[0][1], sb.missed_pair[0][2]));
    check_protocol_errors();
    finish_misses();
  endtask

  // ---------------------------------------------------------------------------
  // Blocked destinations that fill the buffer before a later one
  // ---------------------------------------------------------------------------

  localparam int LATER_GROUP     = 40;   // first multicast group
  localparam int LATER_MEMBERS   = 4;    // ports of device 2 per group
  localparam int LATER_MC_DESCS  = 256;

  // Load to the blocked destinations alone for a while, which must end in
  // refusals
  task fill_blocked(int dests[$], int dest_classes[$], int rate2, int len2, int fill, int groups[$],
                    int mc_permille, string held_text);
    int free_pages[2];
    int refused[2];
    reg_read(0, R_FREE_PAGES, free_pages[0]);
    refusals(0, refused[0]);
    paced(0, rate2, dests, 0, len2);
    ing[0].cfg.dest_tc = dest_classes;
    // Multicast packets take a random class, unicast ones their VOQ's
    ing[0].cfg.mc_groups = groups;
    ing[0].cfg.mc_permille = groups.size() != 0 ? mc_permille : 0;
    ing[0].cfg.tc_max = 7;
    wait_cycles(fill);
    reg_read(0, R_FREE_PAGES, free_pages[1]);
    refusals(0, refused[1]);
    ing[0].cfg.mc_groups.delete();
    ing[0].cfg.mc_permille = 0;
    tb_log::info($sformatf("%0d-byte packets at %0d Gb/s to %0d VOQs for %0d cycles with %s: device 1 FREE_PAGES %0d before and %0d after, %0d packets refused at admission",
                           len2, rate2, dests.size(), fill, held_text, free_pages[0], free_pages[1],
                           refused[1] - refused[0]));
    if (refused[1] == refused[0])
      miss($sformatf("device 1 refused no packet in %0d cycles of load with %s, so the blocked destinations did not fill the buffer",
                     fill, held_text));
  endtask

  // As reach_block_all with +block_first: device 1's rate to device 3 is
  // measured alone, then +len2-byte packets go at +rate2 Gb/s to device 2,
  // whose ports are held in xoff from then to the end, for +fill cycles,
  // and then the turn of both runs. Device 3's rate must stay within 1 % of
  // its rate alone, and the other checks are those of reach_block_all. The
  // options change how the blocked destinations come to hold the buffer.
  //
  //   +stagger   device 1's own ports are held in xoff after the first fill,
  //              and a second fill of +fill cycles loads them beside device 2
  //   +open=n    n of device 2's ports stay open, so device 2 drains slowly
  //   +min=p     +reserved of device 2's VOQs (16) reserve p pages each
  //              before any load
  //   +mc=p      a fifth of the packets of each fill are multicast, in
  //              random classes, to groups of four blocked ports of device 2,
  //              with MC_PAGE_LIMIT p pages per class
  //   +served=c  device 2 is first loaded for c cycles with its ports open
  //              and its egress ready in +served_ready permille of cycles
  //              (50), so it drains slowly while it fills the buffer, and
  //              only then are its ports held in xoff
  //   +flush     after the fills the eight VOQs of one blocked port of
  //              device 2 are flushed, and the load runs +fill cycles more
  //
  // Multicast packets that admission refused miss at every member, so with
  // +mc only the end checks account for the packets that did not arrive.
  task test_reach_block_later();
    int rate;
    int rate2;
    int len;
    int len2;
    int nports;
    int classes;
    int classes2;
    int span;
    int settle;
    int spread;
    int fill;
    int open;
    int min_pages;
    int reserved;
    int mc_pages;
    int served;
    int served_ready;
    bit stagger;
    bit flush;
    int flush_port;
    int y_dests[$];
    int y_classes[$];
    int x_dests[$];
    int x_classes[$];
    int blocked_ports[$];
    int groups[$];
    int refused[3];
    longint offered[2];
    longint stall[2];
    longint blocked;
    longint refused_end;
    real y_rate[2];
    real x_rate;
    real x_offer;
    string held_text;

    rate = arg_int("rate", 100);
    rate2 = arg_int("rate2", 100);
    len = arg_int("len", 64);
    len2 = arg_int("len2", 1500);
    fill = arg_int("fill", 40000);
    nports = arg_int("ports", 16);
    classes = arg_int("classes", 2);
    classes2 = arg_int("classes2", 8);
    span = arg_int("window", 40000);
    settle = arg_int("settle", 40000);
    open = arg_int("open", 0);
    min_pages = arg_int("min", 0);
    reserved = arg_int("reserved", 16);
    mc_pages = arg_int("mc", 0);
    served = arg_int("served", 0);
    served_ready = arg_int("served_ready", 50);
    stagger = $test$plusargs("stagger");
    flush = $test$plusargs("flush");
    skew = arg_int("skew", 64);
    flushes = flush;
    perf_bring_up(nports);

    for (int d = 0; d < TB_DEVS; d++) share_egress_buffer(d, 4);
    beside_lists(classes, classes2, y_dests, y_classes, x_dests, x_classes);
    for (int i = open; i < ports.size(); i++) blocked_ports.push_back(ports[i]);
    held_text = open != 0 ? $sformatf("%0d of the %0d ports of device 2 in xoff", blocked_ports.size(), ports.size())
                          : "every port of device 2 in xoff";

    // Reserved minimums
    if (min_pages != 0) begin
      for (int i = 0; i < reserved && i < x_dests.size(); i++)
        voq_min_write(0, (voq_port_of[0][x_dests[i]] << 3) | x_classes[i], min_pages, 0, 1);
      held_text = {held_text, $sformatf(" and %0d pages reserved on %0d of its VOQs", min_pages, reserved)};
    end

    // Multicast groups on the blocked ports
    if (mc_pages != 0) begin
      mc_limits(0, mc_pages, LATER_MC_DESCS);
      for (int first = 0; first < blocked_ports.size(); first += LATER_MEMBERS) begin
        int chosen[$];
        int members[$];
        int entry;
        for (int i = first; i < first + LATER_MEMBERS && i < blocked_ports.size(); i++)
          chosen.push_back(blocked_ports[i]);
        member_ports(0, 1, chosen, members);
        mc_group(0, LATER_GROUP + groups.size(), members, entry);
        groups.push_back(LATER_GROUP + groups.size());
      end
      held_text = {held_text, $sformatf(" and multicast to them with MC_PAGE_LIMIT %0d", mc_pages)};
    end

    span = beside_span(span, len, rate);

    // Device 3 alone
    window_alone(rate, len, settle, span, y_dests, y_classes, refused[0], refused[1], y_rate[0], offered[0],
                 stall[0]);

    // Device 2 served slowly
    if (served != 0) begin
      egr[1].cfg.ready_permille = served_ready;
      fill_blocked(x_dests, x_classes, rate2, len2, served, groups, 200,
                   $sformatf("the egress of device 2 ready in %0d permille of cycles", served_ready));
      egr[1].cfg.ready_permille = 1000;
      held_text = {held_text, $sformatf(" after it drained slowly for %0d cycles", served)};
    end

    // Blocked destinations alone
    foreach (blocked_ports[i]) egr[1].hold_xoff(blocked_ports[i], 1 << 30, cycle);
    fill_blocked(x_dests, x_classes, rate2, len2, fill, groups, 200, held_text);
    if (stagger) begin
      foreach (ports[i]) egr[0].hold_xoff(ports[i], 1 << 30, cycle);
      for (int tc = 0; tc < classes2; tc++)
        foreach (ports[i]) begin
          x_dests.push_back(sysport(0, ports[i]));
          x_classes.push_back(tc);
        end
      held_text = {held_text, ", then every port of device 1 in xoff"};
      fill_blocked(x_dests, x_classes, rate2, len2, fill, groups, 200, held_text);
    end

    // One blocked port flushed, and the load goes on
    if (flush) begin
      int voq_port;
      flush_port = blocked_ports[rng.range(0, blocked_ports.size() - 1)];
      voq_port = voq_port_of[0][sysport(1, flush_port)];
      for (int tc = 0; tc < 8; tc++) reg_write(0, R_FLUSH, (voq_port << 3) | tc);
      held_text = {held_text, $sformatf(", with port %0d of device 2 flushed", flush_port)};
      fill_blocked(x_dests, x_classes, rate2, len2, fill, groups, 200, held_text);
    end

    // Device 3 beside them
    offer_beside(y_dests, y_classes, x_dests, x_classes, len, len2, rate, rate2, x_offer, spread);
    tb_log::info($sformatf("%s; %0d-byte packets to %0d VOQs of device 3 at %0d Gb/s and %0d-byte ones to %0d VOQs at %0.3f Gb/s; window %0d cycles",
                           held_text, len, y_dests.size(), rate, len2, x_dests.size(), x_offer, span));
    window_beside(settle, span, refused[2], y_rate[1], x_rate, offered[1], stall[1]);

    check_beside("block later", "beside the blocked destinations",
                 $sformatf("beside blocked destinations that filled the buffer first (%s),", held_text), rate, len,
                 span, y_rate, x_rate, x_offer, offered, stall, refused, spread);

    sb.strict_from[0][2] = 64'h7FFF_FFFF_FFFF_FFFF;
    stop_traffic();
    drain();
    end_of_test();

    // Without multicast, admission and the flush are the only drop causes
    // open to this test
    blocked = sb.missed_pair[0][0] + sb.missed_pair[0][1] + sb.missed_pair[0][2];
    refused_end = cnt(0, C_ING_DROP_ADMISSION) + cnt(0, C_ING_DROP_NO_DESC) + cnt(0, C_BUF_PKT_FLUSHED);
    tb_log::info($sformatf("packets from device 1 not delivered: %0d to device 1, %0d to device 2 and %0d to device 3; device 1 refused %0d at admission and %0d for descriptors, and flushed %0d",
                           sb.missed_pair[0][0], sb.missed_pair[0][1], sb.missed_pair[0][2],
                           cnt(0, C_ING_DROP_ADMISSION), cnt(0, C_ING_DROP_NO_DESC), cnt(0, C_BUF_PKT_FLUSHED)));
    if (flush && cnt(0, C_BUF_PKT_FLUSHED) == 0)
      miss($sformatf("the flush of port %0d of device 2 discarded no packet", flush_port));
    if (groups.size() == 0 && blocked != refused_end)
      miss($sformatf("%0d packets from device 1 were not delivered (%0d to device 2) against %0d refused at its ingress or flushed",
                     blocked, sb.missed_pair[0][1], refused_end));
    if (sb.strict_missed != 0)
      miss($sformatf("%0d packets from device 1 to device 3 were not delivered with device 2 blocked", sb.strict_missed));
    check_protocol_errors();
    finish_misses();
  endtask

  // ---------------------------------------------------------------------------
  // Destination served, then blocked
  // ---------------------------------------------------------------------------

  // Device 1's rate to device 3 is measured alone. Device 1 then sends
  // +len2-byte packets at +rate2 Gb/s to +classes2 classes of every port of
  // device 2, which drains, for +serve cycles, so that device 2 is the only
  // busy destination and more than its links carry. Every port of device 2
  // then goes into xoff to the end, the load goes on for +fill cycles, and
  // the turn of both starts. Device 3's rate must stay within 1 % of its
  // rate alone, and the other checks are those of reach_block_all. Device 2
  // must be served some of its load before the block.
  //
  // With +block_own, device 1's own ports take the same load through the
  // loopback beside device 2's, are served and blocked with them, and take
  // half of the blocked destinations' share of the turn. With
  // +serve_ready=p the egress of the served destinations is ready in p
  // permille of cycles while they are served. +alpha sets the admission
  // exponents (share_egress_buffer).
  task test_reach_served_block();
    int rate;
    int rate2;
    int len;
    int len2;
    int nports;
    int classes;
    int classes2;
    int span;
    int settle;
    int spread;
    int serve;
    int fill;
    int y_dests[$];
    int y_classes[$];
    int x_dests[$];
    int x_classes[$];
    int refused[3];
    int free_pages[3];
    int refused_phase[3];
    longint offered[2];
    longint stall[2];
    real y_rate[2];
    real x_rate;
    real x_offer;
    rate_tally_t x_from;
    real x_served;
    rate_tally_t own_from;
    real own_served;
    bit own;
    int serve_ready;
    string held_text;

    rate = arg_int("rate", 100);
    rate2 = arg_int("rate2", 400);
    len = arg_int("len", 64);
    len2 = arg_int("len2", 1500);
    serve = arg_int("serve", 20000);
    fill = arg_int("fill", 10000);
    nports = arg_int("ports", 16);
    classes = arg_int("classes", 2);
    classes2 = arg_int("classes2", 8);
    span = arg_int("window", 40000);
    settle = arg_int("settle", 40000);
    own = $test$plusargs("block_own");
    serve_ready = arg_int("serve_ready", 1000);
    skew = arg_int("skew", 64);
    perf_bring_up(nports);

    for (int d = 0; d < TB_DEVS; d++) share_egress_buffer(d, 4);
    beside_lists(classes, classes2, y_dests, y_classes, x_dests, x_classes);
    if (own)
      for (int tc = 0; tc < classes2; tc++)
        foreach (ports[i]) begin
          x_dests.push_back(sysport(0, ports[i]));
          x_classes.push_back(tc);
        end
    held_text = own ? "every port of devices 1 and 2 in xoff after they were served"
                    : "every port of device 2 in xoff after it was served";

    span = beside_span(span, len, rate);

    // Device 3 alone
    window_alone(rate, len, settle, span, y_dests, y_classes, refused[0], refused[1], y_rate[0], offered[0],
                 stall[0]);

    // Device 2 served and overloaded
    reg_read(0, R_FREE_PAGES, free_pages[0]);
    refusals(0, refused_phase[0]);
    x_from = pair_tally(0, 1);
    own_from = pair_tally(0, 0);
    egr[1].cfg.ready_permille = serve_ready;
    if (own) egr[0].cfg.ready_permille = serve_ready;
    paced(0, rate2, x_dests, 0, len2);
    ing[0].cfg.dest_tc = x_classes;
    wait_cycles(serve);
    x_served = tally_rate(x_from, pair_tally(0, 1));
    own_served = tally_rate(own_from, pair_tally(0, 0));
    egr[0].cfg.ready_permille = 1000;
    egr[1].cfg.ready_permille = 1000;
    reg_read(0, R_FREE_PAGES, free_pages[1]);
    refusals(0, refused_phase[1]);

    // Device 2 blocked, load goes on
    foreach (ports[i]) begin
      egr[1].hold_xoff(ports[i], 1 << 30, cycle);
      if (own) egr[0].hold_xoff(ports[i], 1 << 30, cycle);
    end
    wait_cycles(fill);
    reg_read(0, R_FREE_PAGES, free_pages[2]);
    refusals(0, refused_phase[2]);
    tb_log::info($sformatf("SERVED %0d-byte packets at %0d Gb/s to %0d VOQs: device 2 served %0.3f Gb/s in %0d cycles, FREE_PAGES %0d before, %0d after serving, %0d after %0d cycles blocked; refused %0d serving and %0d blocked",
                           len2, rate2, x_dests.size(), x_served, serve, free_pages[0], free_pages[1], free_pages[2],
                           fill, refused_phase[1] - refused_phase[0], refused_phase[2] - refused_phase[1]));
    if (own) tb_log::info($sformatf("SERVED device 1's own ports: %0.3f Gb/s", own_served));
    if (x_served == 0.0)
      miss("device 2 was served nothing before its block, so it did not drain");
    if (own && own_served == 0.0)
      miss("device 1's own ports were served nothing before their block, so they did not drain");

    // Device 3 beside it
    offer_beside(y_dests, y_classes, x_dests, x_classes, len, len2, rate, rate2, x_offer, spread);
    tb_log::info($sformatf("%s; %0d-byte packets to %0d VOQs of device 3 at %0d Gb/s and %0d-byte ones to %0d VOQs at %0.3f Gb/s; window %0d cycles",
                           held_text, len, y_dests.size(), rate, len2, x_dests.size(), x_offer, span));
    window_beside(settle, span, refused[2], y_rate[1], x_rate, offered[1], stall[1]);
    reg_read(0, R_FREE_PAGES, free_pages[0]);
    tb_log::info($sformatf("device 1 FREE_PAGES %0d at the end of the window", free_pages[0]));

    check_beside("served block", "with device 2 blocked", {"with ", held_text}, rate, len, span, y_rate, x_rate,
                 x_offer, offered, stall, refused, spread);

    end_refused();
  endtask

  // ---------------------------------------------------------------------------
  // Destination that drains slowly
  // ---------------------------------------------------------------------------

  // Device 1's rate to device 3 is measured alone. Device 1 then sends
  // +len2-byte packets at +rate2 Gb/s to +classes2 classes of every port of
  // device 2 for +fill cycles, and the turn of both follows. From the start
  // of that load to the end of the window, every port of device 2 but the
  // first +open is held in xoff with a pause threshold of zero, and its
  // egress is ready in +ready permille of cycles. Device 2 must be served
  // some of its load in the fill but less than half of it, so it releases
  // fewer pages than half of what it is offered. Device 3's rate must stay
  // within 1 % of its rate alone, and the other checks are those of
  // reach_block_all.
  task test_reach_slow_drain();
    int rate;
    int rate2;
    int len;
    int len2;
    int nports;
    int classes;
    int classes2;
    int span;
    int settle;
    int spread;
    int fill;
    int open;
    int ready;
    int threshold;
    int y_dests[$];
    int y_classes[$];
    int x_dests[$];
    int x_classes[$];
    int no_groups[$];
    int free_end;
    int refused[3];
    longint offered[2];
    longint stall[2];
    real y_rate[2];
    real x_rate;
    real x_offer;
    rate_tally_t x_from;
    real x_served;
    string held_text;

    rate = arg_int("rate", 100);
    rate2 = arg_int("rate2", 100);
    len = arg_int("len", 64);
    len2 = arg_int("len2", 1500);
    fill = arg_int("fill", 80000);
    nports = arg_int("ports", 16);
    classes = arg_int("classes", 2);
    classes2 = arg_int("classes2", 8);
    span = arg_int("window", 40000);
    settle = arg_int("settle", 40000);
    open = arg_int("open", nports);
    ready = arg_int("ready", 55);
    skew = arg_int("skew", 64);
    perf_bring_up(nports);

    for (int d = 0; d < TB_DEVS; d++) share_egress_buffer(d, 4);
    beside_lists(classes, classes2, y_dests, y_classes, x_dests, x_classes);
    if (open > ports.size()) open = ports.size();
    held_text = open < ports.size()
                ? $sformatf("device 2 with %0d of its %0d ports in xoff and its egress ready in %0d permille of cycles",
                            ports.size() - open, ports.size(), ready)
                : $sformatf("device 2 with its egress ready in %0d permille of cycles", ready);

    span = beside_span(span, len, rate);

    // Device 3 alone
    window_alone(rate, len, settle, span, y_dests, y_classes, refused[0], refused[1], y_rate[0], offered[0],
                 stall[0]);

    // Device 2 served slowly, alone. The held ports also get a pause
    // threshold of zero, so that they take no credit and leave the egress
    // buffer to the open ones.
    reg_read(1, R_PAUSE_THRESHOLD + 4 * ports[0], threshold);
    for (int i = open; i < ports.size(); i++) begin
      egr[1].hold_xoff(ports[i], 1 << 30, cycle);
      reg_write(1, R_PAUSE_THRESHOLD + 4 * ports[i], 0);
    end
    egr[1].cfg.ready_permille = ready;
    x_from = pair_tally(0, 1);
    fill_blocked(x_dests, x_classes, rate2, len2, fill, no_groups, 0, held_text);
    x_served = tally_rate(x_from, pair_tally(0, 1));
    tb_log::info($sformatf("SLOW device 2 served %0.3f Gb/s of %0d offered in %0d cycles", x_served, rate2, fill));
    if (x_served == 0.0 || x_served >= real'(rate2) / 2.0)
      miss($sformatf("device 2 was served %0.3f Gb/s of the %0d offered, so it did not release some but fewer than half of its pages",
                     x_served, rate2));

    // Device 3 beside it
    offer_beside(y_dests, y_classes, x_dests, x_classes, len, len2, rate, rate2, x_offer, spread);
    tb_log::info($sformatf("%s; %0d-byte packets to %0d VOQs of device 3 at %0d Gb/s and %0d-byte ones to %0d VOQs at %0.3f Gb/s; window %0d cycles",
                           held_text, len, y_dests.size(), rate, len2, x_dests.size(), x_offer, span));
    window_beside(settle, span, refused[2], y_rate[1], x_rate, offered[1], stall[1]);
    reg_read(0, R_FREE_PAGES, free_end);
    tb_log::info($sformatf("device 1 FREE_PAGES %0d at the end of the window", free_end));

    check_beside("slow drain", "beside device 2", {"beside ", held_text}, rate, len, span, y_rate, x_rate, x_offer,
                 offered, stall, refused, spread);

    for (int i = open; i < ports.size(); i++) reg_write(1, R_PAUSE_THRESHOLD + 4 * ports[i], threshold);
    end_refused({"beside ", held_text});
  endtask

endclass
