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
      "mesh_remap":     test_mesh_remap();
      "mesh_block_share": test_mesh_block_share();
      "mesh_served_block": test_mesh_served_block();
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

  // ---------------------------------------------------------------------------
  // VOQ port moved to another port of the peer
  // ---------------------------------------------------------------------------

  localparam int VS_BACKLOG_PACKETS = 1;
  localparam int VS_OWED            = 6;
  localparam int VS_COUNT_UNKNOWN   = 1 << 29;   // in word 1
  localparam int REMAP_POLL         = 500;
  localparam int REMAP_COUNT_BOUND  = 60000;
  localparam int REMAP_QUEUE_BOUND  = 40000;
  localparam int REMAP_IDLE_BOUND   = 20000;

  // Offer of device 1: the ports of device 2 it sends to, each at the same
  // rate in Gb/s, in classes 0 to remap_classes - 1
  int remap_ports[$];
  int remap_rate;
  int remap_classes;
  int remap_len;

  // VOQ ports flushed for a move
  int remap_flushed_ports[$];

  // Cycle of the VOQ_ATTR write that stopped naming each port of device 2
  longint released_at[int];

  typedef struct {
    longint balance;
    longint credited;
    longint consumed;
    longint returned;
  } voq_totals_t;

  function void remap_offer();
    int dests[$];
    foreach (remap_ports[i]) dests.push_back(sysport(1, remap_ports[i]));
    paced(0, remap_rate * dests.size(), dests, 0, remap_len);
    ing[0].cfg.tc_max = remap_classes - 1;
  endfunction

  // Packets queued in the eight VOQs of a VOQ port
  task voq_port_backlog(int d, int voq_port, output longint packets);
    packets = 0;
    for (int tc = 0; tc < 8; tc++) begin
      longint value;
      voq_state(d, (voq_port << 3) | tc, VS_BACKLOG_PACKETS, value);
      packets += value & 'hFFFF;
    end
  endtask

  // Credit counts of a VOQ port in the classes of the offer, and the least
  task voq_port_counts(int d, int voq_port, output string text, output longint least);
    text = "";
    least = TB_COUNT_MOD;
    for (int tc = 0; tc < remap_classes; tc++) begin
      longint count;
      voq_state(d, (voq_port << 3) | tc, VS_COUNT, count);
      if (tc != 0) text = {text, " "};
      text = {text, $sformatf("%0d", count)};
      if (count < least) least = count;
    end
  endtask

  // Polls until every VOQ of the VOQ port is empty, with no positive balance
  // and no owed return bytes, or until the limit. The balance left is the
  // sum over the eight VOQs.
  task wait_voq_port_idle(int d, int voq_port, int limit, output bit idle, output longint balance);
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
      wait_cycles(REMAP_POLL);
    end
  endtask

  // Balance and totals of the eight VOQs of a VOQ port
  task read_totals(int d, int voq_port, output voq_totals_t totals[8]);
    for (int tc = 0; tc < 8; tc++) begin
      longint raw;
      voq_state(d, (voq_port << 3) | tc, VS_BALANCE, raw);
      totals[tc].balance = signed_balance(raw);
      voq_state(d, (voq_port << 3) | tc, VS_CREDITED, totals[tc].credited);
      voq_state(d, (voq_port << 3) | tc, VS_CONSUMED, totals[tc].consumed);
      voq_state(d, (voq_port << 3) | tc, VS_RETURNED, totals[tc].returned);
    end
  endtask

  // A VOQ_ATTR write moves each balance into the returned total and keeps
  // the other totals. The debt is the sum of the negative balances written
  // off, which stays outstanding at the old destination.
  function void check_written_off(int d, int voq_port, voq_totals_t held[8], voq_totals_t renewed[8],
                                  output longint debt);
    debt = 0;
    for (int tc = 0; tc < 8; tc++) begin
      longint returned;
      if (held[tc].balance < 0) debt += held[tc].balance;
      returned = (held[tc].returned + held[tc].balance) & 64'hFF_FFFF;
      tb_log::note($sformatf("VOQ %0d write-off: balance %0d to %0d, returned %0d to %0d, credited %0d to %0d, consumed %0d to %0d",
                             (voq_port << 3) | tc, held[tc].balance, renewed[tc].balance, held[tc].returned,
                             renewed[tc].returned, held[tc].credited, renewed[tc].credited, held[tc].consumed,
                             renewed[tc].consumed));
      if (renewed[tc].balance != 0 || renewed[tc].returned != returned || renewed[tc].credited != held[tc].credited ||
          renewed[tc].consumed != held[tc].consumed)
        tb_log::error($sformatf("VOQ %0d of device %0d with a balance of %0d bytes, returned total %0d, credited %0d and consumed %0d reads %0d, %0d, %0d and %0d after its VOQ_ATTR write",
                                (voq_port << 3) | tc, dev_id[d], held[tc].balance, held[tc].returned,
                                held[tc].credited, held[tc].consumed, renewed[tc].balance, renewed[tc].returned,
                                renewed[tc].credited, renewed[tc].consumed));
    end
  endfunction

  // A VOQ_ATTR write leaves every VOQ of its VOQ port empty and unmarked,
  // with its credit count unknown and read as zero until a credit of the
  // new pair is taken
  task check_renewed(int d, int voq_port);
    for (int tc = 0; tc < 8; tc++) begin
      longint state;
      longint count;
      voq_state(d, (voq_port << 3) | tc, VS_BACKLOG_PACKETS, state);
      voq_state(d, (voq_port << 3) | tc, VS_COUNT, count);
      if ((state & 'hE000_FFFF) != VS_COUNT_UNKNOWN || count != 0)
        tb_log::error($sformatf("VOQ %0d of device %0d reads word 1 %08h and credit count %0d after its VOQ_ATTR write, expected %08h and 0",
                                (voq_port << 3) | tc, dev_id[d], state, count, VS_COUNT_UNKNOWN));
    end
  endtask

  // Packets of a VOQ port still on the books may be flushed, so they need
  // not arrive
  function int excuse_voq_port(int d, int voq_port);
    int n;
    n = 0;
    foreach (sb.flows[key])
      foreach (sb.flows[key][i])
        if (sb.flows[key][i].src == d && (sb.flows[key][i].voq >> 3) == voq_port && sb.flows[key][i].must) begin
          sb.flows[key][i].must = 0;
          n++;
        end
    return n;
  endfunction

  // Moves a VOQ port of device 1 from one port of device 2 to another by
  // the procedure of the interface specification, section 7.1. The VOQ
  // port first takes credits until every class of the offer has a count of
  // at least the floor, so its counts differ from those a new pair starts
  // with. The old port is then held in xoff until the VOQ port queues the
  // given number of packets, so the flush discards some.
  task move_voq_port(int voq_port, int old_port, int new_port, int count_floor, int backlog);
    longint deadline;
    longint least;
    longint packets;
    string counts;
    bit idle;
    int kept[$];
    int excused;
    longint debt;
    longint polled;
    voq_totals_t held[8];
    voq_totals_t renewed[8];

    // Counts worth keeping
    deadline = cycle + longint'(REMAP_COUNT_BOUND);
    forever begin
      voq_port_counts(0, voq_port, counts, least);
      if (least >= count_floor || cycle >= deadline) break;
      wait_cycles(REMAP_POLL);
    end
    if (least < count_floor) begin
      tb_log::error($sformatf("VOQ port %0d reached credit counts %s, below %0d, in %0d cycles of traffic to port %0d",
                              voq_port, counts, count_floor, REMAP_COUNT_BOUND, old_port));
      return;
    end

    // Backlog behind the old port
    egr[1].hold_xoff(old_port, 1 << 30, cycle);
    deadline = cycle + longint'(REMAP_QUEUE_BOUND);
    packets = 0;
    while (packets < longint'(backlog) && cycle < deadline) begin
      wait_cycles(REMAP_POLL);
      voq_port_backlog(0, voq_port, packets);
    end
    if (packets < longint'(backlog)) begin
      tb_log::error($sformatf("VOQ port %0d queued %0d packets, not %0d, in %0d cycles with port %0d in xoff", voq_port,
                              packets, backlog, REMAP_QUEUE_BOUND, old_port));
      return;
    end

    // Traffic to the VOQ port stops
    foreach (remap_ports[i]) if (remap_ports[i] != old_port) kept.push_back(remap_ports[i]);
    remap_ports = kept;
    remap_offer();
    wait_cycles(300);
    voq_port_backlog(0, voq_port, packets);
    excused = excuse_voq_port(0, voq_port);
    remap_flushed_ports.push_back(voq_port);

    // Flush, then wait for the VOQs to empty with no credit left
    for (int tc = 0; tc < 8; tc++) reg_write(0, R_FLUSH, (voq_port << 3) | tc);
    egr[1].release_xoff();
    wait_voq_port_idle(0, voq_port, REMAP_IDLE_BOUND, idle, polled);
    if (!idle) begin
      tb_log::error($sformatf("VOQ port %0d was not empty, without positive balance and owed bytes, within %0d cycles of its flush",
                              voq_port, REMAP_IDLE_BOUND));
      return;
    end
    voq_port_counts(0, voq_port, counts, least);

    // A pair named again waits SYNC_GUARD cycles from the write that released it
    if (released_at.exists(new_port)) begin
      longint ready;
      ready = released_at[new_port] + longint'(pkm_dpi_reg(0, R_SYNC_GUARD) & 'hFFFF);
      if (cycle < ready) wait_cycles(int'(ready - cycle));
    end

    // New pair
    read_totals(0, voq_port, held);
    tbl_write(0, TBL_VOQ_ATTR, voq_port, (new_port << 8) | dev_id[1]);
    released_at[old_port] = cycle;
    read_totals(0, voq_port, renewed);
    check_written_off(0, voq_port, held, renewed, debt);
    check_renewed(0, voq_port);
    tbl_write(0, TBL_MAP, sysport(1, new_port), 'h8000 | voq_port);
    tbl_write(0, TBL_MAP, sysport(1, old_port), 0);
    voq_port_of[0].delete(sysport(1, old_port));
    voq_port_of[0][sysport(1, new_port)] = voq_port;
    tb_log::info($sformatf("VOQ port %0d moved from port %0d to port %0d of device %0d with credit counts %s, a balance of %0d bytes at the poll and %0d bytes of debt written off; %0d packets queued at the flush, %0d on the books",
                           voq_port, old_port, new_port, dev_id[1], counts, polled, debt, packets, excused));

    remap_ports.push_back(new_port);
    remap_offer();
  endtask

  // Rates after a move. Every port is offered remap_rate Gb/s, far below its
  // PORT_RATE (400 Gb/s at reset) and, summed, below what the four links
  // carry. A pause threshold of a quarter of the egress buffer covers 20
  // Gb/s over a credit round trip of up to 2,200 cycles (pk_egr_sched
  // document, section 3.2), so the moved port and device 2 as a whole must
  // each receive their offer. 3 % is allowed for where the window's ends
  // fall between packets.
  task remap_window(int moved_port, int voq_port, int settle, int span);
    rate_tally_t port_from;
    rate_tally_t all_from;
    rate_tally_t ports_from[$];
    real port_seen;
    real all_seen;
    real offer;
    int refused[2];
    wait_cycles(settle);
    refusals(0, refused[0]);
    port_from = egress_tally(1, moved_port);
    all_from = egress_tally(1, -1);
    foreach (remap_ports[i]) ports_from.push_back(egress_tally(1, remap_ports[i]));
    wait_cycles(span);
    port_seen = tally_rate(port_from, egress_tally(1, moved_port));
    all_seen = tally_rate(all_from, egress_tally(1, -1));
    refusals(0, refused[1]);
    offer = real'(remap_rate);
    foreach (remap_ports[i])
      tb_log::info($sformatf("RATE remap: port %0d of device %0d %0.3f Gb/s", remap_ports[i], dev_id[1],
                             tally_rate(ports_from[i], egress_tally(1, remap_ports[i]))));
    tb_log::info($sformatf("RATE remap: port %0d of device %0d through VOQ port %0d %0.3f Gb/s of %0.3f offered, device %0d %0.3f of %0.3f over %0d ports, %0d refused",
                           moved_port, dev_id[1], voq_port, port_seen, offer, dev_id[1], all_seen,
                           offer * real'(remap_ports.size()), remap_ports.size(), refused[1] - refused[0]));
    if (port_seen < 0.97 * offer)
      miss($sformatf("port %0d of device %0d received %0.3f Gb/s through the moved VOQ port %0d, %0.3f offered",
                     moved_port, dev_id[1], port_seen, voq_port, offer));
    if (all_seen < 0.97 * offer * real'(remap_ports.size()))
      miss($sformatf("device %0d received %0.3f Gb/s after the move of VOQ port %0d, %0.3f offered", dev_id[1],
                     all_seen, voq_port, offer * real'(remap_ports.size())));
    if (refused[1] != refused[0])
      miss($sformatf("device %0d refused %0d packets at admission after the move of VOQ port %0d", dev_id[0],
                     refused[1] - refused[0], voq_port));
  endtask

  // Device 1 sends +len-byte packets at +rate Gb/s per port, in +classes
  // classes, to four ports of device 2. VOQ port v of port a is moved to
  // port b (+new_port), which no VOQ port names, and the traffic then goes
  // to b. With +remap_again, VOQ port w of another port c then moves onto
  // port a, whose pair v served and released. Each VOQ_ATTR write must
  // write the balances of its VOQ port off into the returned totals and
  // leave its VOQs with their counts unknown. Every packet not queued in a
  // VOQ port at its flush must arrive, each moved port and device 2 must
  // receive their offer after the move, and no VOQ may hold a packet at
  // the end. At the default length a packet costs exactly one credit, so a
  // VOQ's balance is a whole number of credits and a flushed VOQ port is
  // left with none.
  task test_mesh_remap();
    int count_floor;
    int backlog;
    int settle;
    int span;
    int port_a;
    int port_b;
    int port_c;
    int voq_v;
    int voq_w;
    int others[$];
    int left;
    int left_port[int];
    string where;
    longint missing;
    longint refused;

    remap_rate = arg_int("rate", 20);
    remap_classes = arg_int("classes", 2);
    remap_len = arg_int("len", 2048 - 20);
    count_floor = arg_int("count_floor", 8);
    backlog = arg_int("backlog", 4);
    settle = arg_int("settle", 6000);
    span = arg_int("window", 60000);

    // BUF_PKT_FLUSHED is checked here rather than by the end checks
    flushes = 1;
    perf_bring_up(4);
    share_egress_buffer(1, ports.size());
    port_a = ports[rng.range(0, ports.size() - 1)];
    port_b = arg_int("new_port", unused_port());
    foreach (ports[i])
      if (ports[i] == port_b)
        tb_log::error($sformatf("port %0d of device %0d is named by a VOQ port already", port_b, dev_id[1]));
    voq_v = voq_port_of[0][sysport(1, port_a)];
    reg_write(1, R_PAUSE_THRESHOLD + 4 * port_b, pkm_dpi_reg(1, R_PAUSE_THRESHOLD + 4 * ports[0]));

    remap_ports = ports;
    remap_offer();
    sb.strict_from[0][1] = cycle;

    move_voq_port(voq_v, port_a, port_b, count_floor, backlog);
    remap_window(port_b, voq_v, settle, span);

    if ($test$plusargs("remap_again")) begin
      foreach (ports[i]) if (ports[i] != port_a) others.push_back(ports[i]);
      port_c = others[rng.range(0, others.size() - 1)];
      voq_w = voq_port_of[0][sysport(1, port_c)];
      move_voq_port(voq_w, port_c, port_a, count_floor, backlog);
      remap_window(port_a, voq_w, settle, span);
    end

    stop_traffic();
    drain();

    // Nothing queued
    foreach (voq_port_of[0][sp]) begin
      longint packets;
      voq_port_backlog(0, voq_port_of[0][sp], packets);
      if (packets != 0)
        tb_log::error($sformatf("VOQ port %0d of device %0d to port %0d of device %0d still queues %0d packets after the drain",
                                voq_port_of[0][sp], dev_id[0], sp & 'h1F, sp >> 5, packets));
    end

    // Every packet that had to arrive
    left = 0;
    foreach (sb.flows[key])
      foreach (sb.flows[key][i])
        if (sb.flows[key][i].must) begin
          left++;
          if (!left_port.exists(sb.flows[key][i].port)) left_port[sb.flows[key][i].port] = 0;
          left_port[sb.flows[key][i].port]++;
        end
    if (left != 0) begin
      where = "";
      foreach (left_port[p]) where = {where, $sformatf(" %0d on port %0d", left_port[p], p)};
      tb_log::error($sformatf("%0d packets of device %0d that had to arrive are not delivered after the drain:%s",
                              left, dev_id[0], where));
    end

    // A credit in flight to a pair when its mapping is cleared is dropped
    // at the source, and the charge it leaves is retired only by a settle
    sb.strict_from[0][1] = 64'h7FFF_FFFF_FFFF_FFFF;
    wait_cycles(TB_SETTLE_BOUND);
    end_of_test();
    check_protocol_errors();

    // The packets lost are those the flushes discarded
    missing = 0;
    foreach (sb.missed_off_wire[0][voq])
      foreach (remap_flushed_ports[i])
        if ((voq >> 3) == remap_flushed_ports[i]) missing += sb.missed_off_wire[0][voq];
    refused = cnt(0, C_ING_DROP_ADMISSION) + cnt(0, C_ING_DROP_NO_DESC);
    tb_log::info($sformatf("remap: BUF_PKT_FLUSHED %0d, %0d packets of the flushed VOQ ports missing, %0d refused",
                           cnt(0, C_BUF_PKT_FLUSHED), missing, refused));
    if (cnt(0, C_BUF_PKT_FLUSHED) == 0) miss("the flushes of the moved VOQ ports discarded no packet");
    if (missing < cnt(0, C_BUF_PKT_FLUSHED) || missing > cnt(0, C_BUF_PKT_FLUSHED) + refused)
      miss($sformatf("%0d packets of the flushed VOQ ports are missing, BUF_PKT_FLUSHED is %0d with %0d refused at admission",
                     missing, cnt(0, C_BUF_PKT_FLUSHED), refused));
    finish_misses();
  endtask

  // ---------------------------------------------------------------------------
  // Ingress buffer kept by a blocked peer
  // ---------------------------------------------------------------------------

  localparam int SHARE_SMALL_LEN  = 64;
  localparam int SHARE_LARGE_LEN  = 1500;
  localparam int SHARE_RATE       = 100;
  localparam int SHARE_LINE_RATE  = 400;
  localparam int SHARE_OWN_PORTS  = 4;
  localparam int SHARE_PEER_PORTS = 16;
  localparam int SHARE_SETTLE     = 6000;
  localparam int SHARE_WINDOW     = 20000;
  localparam int SHARE_PORT_RATE  = 'h5355;
  localparam int R_DEV_SHARE      = 'h0068;

  // Own ports of device 1 and the system ports of both loads
  int share_own_ports[$];
  int share_own_dests[$];
  int share_peer_dests[$];

  task wait_until(longint at);
    if (cycle < at) wait_cycles(int'(at - cycle));
  endtask

  function string grouped(longint n);
    if (n < 1000) return $sformatf("%0d", n);
    return $sformatf("%s,%03d", grouped(n / 1000), n % 1000);
  endfunction

  // Turn of both loads at the given rates, each spread evenly over its
  // ports, so that each port of a load takes the same share
  function void share_mix(int small_dests[$], int large_dests[$], int small_rate, int large_rate, output int dests[$],
                          output int lens[$]);
    int small_count;
    int large_count;
    int small_sent;
    int large_sent;
    int line;
    int rates;
    int turns;
    line = int'(gcd(SHARE_LARGE_LEN + LINE_OVERHEAD, SHARE_SMALL_LEN + LINE_OVERHEAD));
    rates = int'(gcd(small_rate, large_rate));
    small_count = (SHARE_LARGE_LEN + LINE_OVERHEAD) / line * (small_rate / rates);
    large_count = (SHARE_SMALL_LEN + LINE_OVERHEAD) / line * (large_rate / rates);
    turns = 1;
    while ((turns * small_count) % small_dests.size() != 0 || (turns * large_count) % large_dests.size() != 0) turns++;
    small_count *= turns;
    large_count *= turns;
    dests.delete();
    lens.delete();
    small_sent = 0;
    large_sent = 0;
    while (small_sent < small_count || large_sent < large_count) begin
      if (large_sent < large_count &&
          longint'(large_sent) * longint'(small_count) <= longint'(small_sent) * longint'(large_count)) begin
        dests.push_back(large_dests[large_sent % large_dests.size()]);
        lens.push_back(SHARE_LARGE_LEN);
        large_sent++;
      end else begin
        dests.push_back(small_dests[small_sent % small_dests.size()]);
        lens.push_back(SHARE_SMALL_LEN);
        small_sent++;
      end
    end
  endfunction

  // Device 1 maps four of its own ports and 16 ports of device 2, one VOQ
  // port each, with the given ALPHA, SYNC_GUARD 2,500 and every other
  // register at reset, DEV_SHARE set. The sequence counts from the end of
  // the Sync.
  task share_bring_up(int alpha, output longint start);
    int picks[$];
    int dev_share;

    // Sixteen ports of device 2, four of them own ports as well
    sync_guard = 2500;
    fe.set_skew(skew);
    plan_mapping(SHARE_PEER_PORTS);
    picks = ports;
    share_own_ports.delete();
    share_own_dests.delete();
    share_peer_dests.delete();
    for (int i = 0; i < SHARE_OWN_PORTS; i++) begin
      int k;
      k = rng.range(i, picks.size() - 1);
      share_own_ports.push_back(picks[k]);
      picks[k] = picks[i];
    end
    share_own_ports.sort();
    foreach (ports[i]) begin
      bit own;
      own = 0;
      foreach (share_own_ports[k]) if (share_own_ports[k] == ports[i]) own = 1;
      if (!own) voq_port_of[0].delete(sysport(0, ports[i]));
      else share_own_dests.push_back(sysport(0, ports[i]));
      share_peer_dests.push_back(sysport(1, ports[i]));
    end
    power_up();
    configure_all();
    for (int d = 0; d < TB_DEVS; d++) reg_write(d, R_ALPHA, alpha);
    wait_synced();
    backpressure(1000, 0, 0);
    reg_read(0, R_DEV_SHARE, dev_share);
    start = cycle;
    last_progress = cycle;
    tb_log::info($sformatf("device %0d: own ports %p, ports %p of device %0d, ALPHA %08h, DEV_SHARE %0d, SYNC_GUARD %0d, PORT_RATE %04h",
                           dev_id[0], share_own_ports, ports, dev_id[1], pkm_dpi_reg(0, R_ALPHA),
                           dev_share, pkm_dpi_reg(0, R_SYNC_GUARD),
                           pkm_dpi_reg(0, R_PORT_RATE + 4 * share_own_ports[0])));
  endtask

  // 64-byte packets at 100 Gb/s to the own ports in random classes up to
  // 26,000, counted at the host egress from 6,000
  task share_alone(longint start, output longint carried, output longint offered);
    rate_tally_t from;
    paced(0, SHARE_RATE, share_own_dests, 0, SHARE_SMALL_LEN);
    ing[0].cfg.tc_max = 7;
    wait_until(start + SHARE_SETTLE);
    from = egress_tally(0, -1);
    offered = ing[0].st_packets;
    wait_until(start + SHARE_SETTLE + SHARE_WINDOW);
    carried = egress_tally(0, -1).packets - from.packets;
    offered = ing[0].st_packets - offered;
  endtask

  // 1,500-byte packets to the ports of device 2 in random classes
  function void share_large(int rate);
    paced(0, rate, share_peer_dests, 0, SHARE_LARGE_LEN);
    ing[0].cfg.tc_max = 7;
  endfunction

  // Waits until the given cycle, with FREE_PAGES logged every so many
  // cycles when that is not zero
  task share_trace(string label, longint start, int every, longint stop_at);
    if (every > 0)
      for (longint at = start + ((cycle - start) / every + 1) * every; at < stop_at; at += every) begin
        int free_now;
        int admission;
        wait_until(at);
        reg_read(0, R_FREE_PAGES, free_now);
        reg_read(0, C_ING_DROP_ADMISSION, admission);
        tb_log::info($sformatf("%s: FREE_PAGES %0d at %0d, %0d packets seen on the links, ING_DROP_ADMISSION %0d",
                               label, free_now, at - start, sb.wire_matched, admission));
      end
    wait_until(stop_at);
  endtask

  // From the given cycle the own load runs again beside the large load at
  // the given rate, and the own ports' packets are counted from 6,000 to
  // 26,000 cycles later
  task share_beside(longint at, int large_rate, output int free_pages, output longint carried,
                    output int admission_rise);
    int mix_dests[$];
    int mix_lens[$];
    int admission[2];
    rate_tally_t from;
    wait_until(at);
    share_mix(share_own_dests, share_peer_dests, SHARE_RATE, large_rate, mix_dests, mix_lens);
    paced(0, SHARE_RATE + large_rate, mix_dests, 0, SHARE_SMALL_LEN);
    ing[0].cfg.tc_max = 7;
    ing[0].cfg.len_mode = LEN_CYCLE;
    ing[0].cfg.len_cycle = mix_lens;
    ing[0].cfg.len_next = 0;
    reg_read(0, R_FREE_PAGES, free_pages);
    reg_read(0, C_ING_DROP_ADMISSION, admission[0]);
    wait_until(at + SHARE_SETTLE);
    from = egress_tally(0, -1);
    wait_until(at + SHARE_SETTLE + SHARE_WINDOW);
    carried = egress_tally(0, -1).packets - from.packets;
    reg_read(0, C_ING_DROP_ADMISSION, admission[1]);
    admission_rise = admission[1] - admission[0];
  endtask

  // The own ports must carry at least 99 % as many packets beside the
  // blocked device as alone, and 97 % of their offer alone. The own load
  // restarted at the given cycle of the sequence.
  function void share_checks(string label, string blocked_text, longint restart, longint carried[2], longint offered,
                             int free_pages, int admission_rise);
    real kept;
    string window;
    kept = carried[0] > 0 ? real'(carried[1]) * 100.0 / real'(carried[0]) : 0.0;
    window = $sformatf("%s and %s", grouped(restart + SHARE_SETTLE), grouped(restart + SHARE_SETTLE + SHARE_WINDOW));
    tb_log::info($sformatf("%s: own ports carried %0d of %0d packets offered between 6,000 and 26,000 alone", label,
                           carried[0], offered));
    tb_log::info($sformatf("%s: own ports carried %0d packets between %s (%0.2f %%), ING_DROP_ADMISSION rose by %0d from %s",
                           label, carried[1], window, kept, admission_rise, grouped(restart)));
    if (real'(carried[0]) < 0.97 * real'(offered))
      miss($sformatf("the own ports of device %0d carried %0d of the %0d packets offered alone, so the build does not carry the load",
                     dev_id[0], carried[0], offered));
    if (real'(carried[1]) < 0.99 * real'(carried[0]))
      miss($sformatf("%s the own ports of device %0d carried %0d packets between cycles %s against %0d between 6,000 and 26,000 alone (%0.2f %%), FREE_PAGES %0d at %s, ING_DROP_ADMISSION up by %0d",
                     blocked_text, dev_id[0], carried[1], window, carried[0], kept, free_pages, grouped(restart),
                     admission_rise));
  endfunction

  // Admission is the only drop cause open to these tests, so every packet
  // that does not arrive must be one that device 1 refused
  task share_end();
    longint blocked;
    longint refused_end;
    stop_traffic();
    drain();
    end_of_test();
    blocked = sb.missed_pair[0][0] + sb.missed_pair[0][1];
    refused_end = cnt(0, C_ING_DROP_ADMISSION) + cnt(0, C_ING_DROP_NO_DESC);
    tb_log::info($sformatf("packets from device %0d not delivered: %0d to its own ports and %0d to device %0d; %0d refused at admission and %0d for descriptors",
                           dev_id[0], sb.missed_pair[0][0], sb.missed_pair[0][1], dev_id[1],
                           cnt(0, C_ING_DROP_ADMISSION), cnt(0, C_ING_DROP_NO_DESC)));
    if (blocked != refused_end)
      miss($sformatf("%0d packets from device %0d were not delivered against %0d refused at its ingress", blocked,
                     dev_id[0], refused_end));
    check_protocol_errors();
    finish_misses();
  endtask

  // Device 1 sends 64-byte packets at 100 Gb/s to its own ports in random
  // classes up to 26,000 (share_bring_up, ALPHA 0). Then every port of
  // device 2 is held in xoff to the end, and 1,500-byte packets at 100 Gb/s
  // go to them in random classes. Device 2 keeps its reset pause threshold,
  // so it issues credit until its egress buffer stops it. FREE_PAGES is
  // read at 66,000, and from then the 64-byte load runs again beside the
  // 1,500-byte one. Only device 2 is blocked, so the own ports must carry
  // at least 99 % as many packets between 72,000 and 92,000 as between
  // 6,000 and 26,000.
  task test_mesh_block_share();
    int free_pages;
    int admission_rise;
    int trace_every;
    longint start;
    longint offered;
    longint carried[2];

    // FREE_PAGES logged every +trace_every cycles while device 2 fills
    trace_every = arg_int("trace_every", 0);
    share_bring_up(0, start);

    // Own ports alone
    share_alone(start, carried[0], offered);

    // Device 2 blocked
    foreach (ports[i]) egr[1].hold_xoff(ports[i], 1 << 30, cycle);
    share_large(SHARE_RATE);
    share_trace("block share", start, trace_every, start + 66000);

    // Own ports beside it
    share_beside(start + 66000, SHARE_RATE, free_pages, carried[1], admission_rise);
    tb_log::info($sformatf("block share: FREE_PAGES %0d at 66,000 after 40,000 cycles of %0d-byte packets to the blocked ports of device %0d",
                           free_pages, SHARE_LARGE_LEN, dev_id[1]));
    share_checks("block share", $sformatf("with every port of device %0d blocked", dev_id[1]), 66000, carried,
                 offered, free_pages, admission_rise);
    share_end();
  endtask

  function int served_port_rate(int rate, int served);
    return int'(longint'(served) * longint'(rate) * 5 * 256 / (longint'(PACE_DEN) * SHARE_PEER_PORTS * 1000));
  endfunction

  task set_port_rates(int d, int rate);
    foreach (ports[i]) reg_write(d, R_PORT_RATE + 4 * ports[i], rate);
  endtask

  // As mesh_block_share, with +alpha (hex, 0), but device 2 is served
  // before it is blocked. From 26,000 the 1,500-byte packets go to its
  // ports at +rate2 Gb/s (100) for +serve cycles (40,000), while device 2
  // issues credit for +served permille (600) of that rate through the port
  // rates of its 16 ports, with +credit_every=n one credit every n cycles
  // over the 16 port rates, or with +ready=p at full port rate while its
  // host egress is ready in p permille of cycles. With +ready the egress
  // buffer of device 2 first takes credit at the full rate up to its pause
  // threshold, so the pool fills only with a longer +serve. FREE_PAGES is
  // logged every +trace_every cycles (4,000). Device 2 then stops
  // issuing credit to every port: its ports go into xoff and their port
  // rates to zero. The large load goes on at +rate_blocked Gb/s (+rate2) for
  // +fill cycles (4,000), and then the own load runs again beside it, the
  // large load at no more than 300 Gb/s so that the host port is offered at
  // most 400. The own ports must carry at least 99 % as many packets from
  // 6,000 to 26,000 cycles after that as they did alone.
  task test_mesh_served_block();
    int alpha;
    int rate2;
    int served;
    int credit_every;
    int rate_blocked;
    int ready;
    int serve;
    int fill;
    int trace_every;
    int port_rate;
    int beside_rate;
    int free_pages[3];
    int refused[3];
    int admission_rise;
    longint start;
    longint restart;
    longint offered;
    longint carried[2];
    real served_gbps;
    longint served_from;
    rate_tally_t from;
    string how;
    string blocked_text;

    if (!$value$plusargs("alpha=%h", alpha)) alpha = 0;
    rate2 = arg_int("rate2", SHARE_RATE);
    served = arg_int("served", 600);
    credit_every = arg_int("credit_every", 0);
    rate_blocked = arg_int("rate_blocked", rate2);
    ready = arg_int("ready", 0);
    serve = arg_int("serve", 40000);
    fill = arg_int("fill", 4000);
    trace_every = arg_int("trace_every", 4000);
    port_rate = ready != 0 ? SHARE_PORT_RATE : served_port_rate(rate2, served);
    beside_rate = rate_blocked < SHARE_LINE_RATE - SHARE_RATE ? rate_blocked : SHARE_LINE_RATE - SHARE_RATE;
    how = ready != 0 ? $sformatf("its host egress ready in %0d permille of cycles", ready)
                     : $sformatf("PORT_RATE %04h on its ports", port_rate);

    // One 2,048-byte credit every n cycles over the 16 shapers, each rate
    // rounded to the nearest step of 1/256 byte a cycle
    if (ready == 0 && credit_every > 0) begin
      port_rate = (2048 * 256 / SHARE_PEER_PORTS + credit_every / 2) / credit_every;
      how = $sformatf("PORT_RATE %04h on its ports, one credit every %0.2f cycles", port_rate,
                      2048.0 * 256.0 / real'(SHARE_PEER_PORTS * port_rate));
    end
    share_bring_up(alpha, start);

    // Own ports alone
    fork
      share_alone(start, carried[0], offered);
      set_port_rates(1, port_rate);
    join

    // Device 2 served slowly
    reg_read(0, R_FREE_PAGES, free_pages[0]);
    refusals(0, refused[0]);
    from = egress_tally(1, -1);
    served_from = cycle;
    if (ready != 0) egr[1].cfg.ready_permille = ready;
    share_large(rate2);
    share_trace("served block", start, trace_every, start + 26000 + serve);
    served_gbps = gbps(egress_tally(1, -1).bytes - from.bytes, egress_tally(1, -1).packets - from.packets,
                       cycle - served_from);
    reg_read(0, R_FREE_PAGES, free_pages[1]);
    refusals(0, refused[1]);

    // Device 2 blocked, the load goes on
    foreach (ports[i]) egr[1].hold_xoff(ports[i], 1 << 30, cycle);
    set_port_rates(1, 0);
    if (rate_blocked != rate2) share_large(rate_blocked);
    share_trace("served block", start, trace_every, start + 26000 + serve + fill);
    reg_read(0, R_FREE_PAGES, free_pages[2]);
    refusals(0, refused[2]);
    tb_log::info($sformatf("served block: %0d-byte packets at %0d Gb/s to device %0d with %s: %0.3f Gb/s served in %0d cycles, FREE_PAGES %0d before, %0d after serving, %0d after %0d cycles blocked at %0d Gb/s; refused %0d serving and %0d blocked",
                           SHARE_LARGE_LEN, rate2, dev_id[1], how, served_gbps, serve, free_pages[0], free_pages[1],
                           free_pages[2], fill, rate_blocked, refused[1] - refused[0], refused[2] - refused[1]));

    // Own ports beside it
    restart = 26000 + serve + fill;
    share_beside(start + restart, beside_rate, free_pages[2], carried[1], admission_rise);
    blocked_text = rate_blocked != rate2 ? $sformatf(" and then offered %0d Gb/s", rate_blocked) : "";
    blocked_text = $sformatf("with every port of device %0d blocked after it was served at %0.3f Gb/s of %0d%s,",
                             dev_id[1], served_gbps, rate2, blocked_text);
    share_checks("served block", blocked_text, restart, carried, offered, free_pages[2], admission_rise);
    set_port_rates(1, SHARE_PORT_RATE);
    share_end();
  endtask
endclass
