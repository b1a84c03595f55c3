// =============================================================================
// tb_tests.svh : top-level tests
// =============================================================================

class tb_test extends tb_env;
  localparam int XOFF_HOLD_THRESHOLD = 65536;   // about three credits at the reset page factor
  localparam int RETIRE_PACKETS      = 4;       // packets lost to the loss timeout on purpose
  localparam int RETIRE_LEN          = 1000;
  localparam int RETIRE_CLASS        = 6;
  localparam int PROGRESS_STEP       = 2000;    // cycles per window of the progress watch
  localparam int PROGRESS_STALL      = 200;     // ingress stall always allowed
  localparam int PEER_PASS_CYCLES    = 8192;    // peer-reset pass, reduced profile
  localparam longint APB_PERIOD      = 3000;    // ps

  int scale = 100;   // percent of the default packet counts

  function new(virtual tb_ctl_if #(.DEVS(TB_DEVS)) ctl_if, virtual tb_apb_if apb0, virtual tb_apb_if apb1);
    super.new(ctl_if, apb0, apb1);
  endfunction

  function int scaled(int n);
    int v;
    v = n * scale / 100;
    return v < 1 ? 1 : v;
  endfunction

  task run();
    string name;
    int seed;
    int errors_limit;
    if (!$value$plusargs("test=%s", name)) name = "main_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($value$plusargs("max_errors=%d", errors_limit)) tb_log::max_errors = errors_limit;
    if (!$value$plusargs("scale=%d", scale)) scale = 100;
    if ($test$plusargs("verbose")) tb_log::verbose = 1;

    tb_log::test_name = name;
    tb_log::seed = seed;
    tb_rand_seed(seed);
    pkm_dpi_init(16, int'(TB_BUILD.mesh), TB_PROFILE == pk_pkg::PROFILE_REDUCED);
    case (name)
      "regs":            test_regs();
      "main_random":     test_main_random();
      "cell_boundary":   test_cell_boundary();
      "b2b_64":          test_b2b_64();
      "jumbo":           test_jumbo();
      "xoff_hold":       test_xoff_hold();
      "oversize":        test_oversize();
      "crc_recovery":    test_crc_recovery();
      "link_loss_all":   test_link_loss_all();
      "reset_apb":       test_reset_apb();
      "reset_core_both": test_reset_core_both();
      "reset_core_one":  test_reset_core_one();
      "egress_small":    test_egress_small();
      "saturate_ctrl":   test_saturate_ctrl();
      "flush_voq":       test_flush_voq();
      "setup_port":      test_setup_port();
      "status_off_lost": test_status_off_lost();
      "reset_core_twice": test_reset_core_twice();
      default:           run_named(name);
    endcase
    tb_log::finish();
  endtask

  // Tests of derived classes: the perf tests, then the feature tests
  virtual task run_named(string name);
    bit found;
    run_feature(name, found);
    if (!found) tb_log::error($sformatf("unknown test %s", name));
  endtask

  virtual task run_feature(string name, output bit found);
    found = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------

  // Reset values, write masks, byte strobes, unlisted addresses and table
  // read-back, on one device while the other idles
  task test_regs();
    int data;
    int addrs[$];
    int unlisted[];
    plan_mapping(4);
    power_up();
    for (int a = 'h0000; a < 'h0200; a += 4) if (pkm_dpi_addr_listed(a)) addrs.push_back(a);
    addrs.push_back('h0210);
    addrs.push_back('h0214);
    addrs.push_back('h0218);
    addrs.push_back('h021C);
    addrs.push_back(R_TBL_ADDR);
    addrs.push_back(R_TBL_WDATA);
    addrs.push_back(R_IRQ_ENABLE);
    foreach (addrs[i]) reg_read(0, addrs[i], data);

    // Each register goes back to its reset value, because values such as a
    // zero keepalive or too many link credits would upset the running links
    fe.keepalive_slack = 1 << 30;
    foreach (addrs[i]) begin
      int reset_value;
      if (addrs[i] == R_ID || addrs[i] == R_BUILD || addrs[i] == R_MESH_PEER) continue;
      void'(pkm_dpi_expect_read(0, addrs[i], reset_value));

      // Link credits beyond the receive staging are not a legal setting
      if (addrs[i] == R_LINK_CREDITS) begin
        reg_write(0, addrs[i], 'h0203);
        reg_read(0, addrs[i], data);
        reg_write(0, addrs[i], 'h0401, 'b0001);
        reg_read(0, addrs[i], data);
        reg_write(0, addrs[i], reset_value);
        continue;
      end
      reg_write(0, addrs[i], 'hFFFF_FFFF);
      reg_read(0, addrs[i], data);
      reg_write(0, addrs[i], 'h5A5A_A5A5, 'b0101);
      reg_read(0, addrs[i], data);
      reg_write(0, addrs[i], 0);
      reg_read(0, addrs[i], data);
      reg_write(0, addrs[i], reset_value);
    end
    reg_write(0, R_MESH_PEER, 'h0003_0201);
    reg_read(0, R_MESH_PEER, data);

    // Unlisted addresses
    unlisted = '{'h000C, 'h0068, 'h0204, 'h0310, 'h0408, 'h0FFC, 'h1018, 'h2000, 'hFFFC};
    foreach (unlisted[i]) begin
      if (pkm_dpi_addr_listed(unlisted[i])) continue;
      reg_read(0, unlisted[i], data, 1);
      reg_write(0, unlisted[i], 'h1234_5678, 'hF, 1);
    end

    // Tables
    for (int i = 0; i < 16; i++) begin
      int entry;
      entry = rng.range(0, 4095);
      tbl_write(0, TBL_MAP, entry, int'(rng.u32()));
      tbl_read(0, TBL_MAP, entry, data);
      entry = rng.range(0, int'(TB_BUILD.voq_ports) - 1);
      tbl_write(0, TBL_VOQ_ATTR, entry, int'(rng.u32()));
      tbl_read(0, TBL_VOQ_ATTR, entry, data);
      entry = rng.range(0, int'(TB_BUILD.voqs) - 1);
      voq_min_write(0, entry, rng.range(0, 64));
      tbl_read(0, TBL_VOQ_MIN, entry, data);
      entry = rng.range(0, int'(TB_BUILD.mc_groups) - 1);
      tbl_write(0, TBL_MC_GROUP, entry, int'(rng.u32()) & 'h07FF_03FF);
      tbl_read(0, TBL_MC_GROUP, entry, data);
      entry = rng.range(0, int'(TB_BUILD.mc_members) - 1);
      tbl_write(0, TBL_MC_MEMBER, entry, int'(rng.u32()));
      tbl_read(0, TBL_MC_MEMBER, entry, data);
    end

    // A minimum beyond the whole buffer must be refused, and a smaller one
    // kept afterwards
    begin
      int entry;
      entry = rng.range(0, int'(TB_BUILD.voqs) - 1);
      voq_min_write(0, entry, 'h7FFF, 1);
      tbl_read(0, TBL_VOQ_MIN, entry, data);
      voq_min_write(0, entry, 0);
      tbl_read(0, TBL_VOQ_MIN, entry, data);
    end

    // Every reserved-flow slot in use: a minimum for a VOQ that has none is
    // refused and the entry stays zero, while a smaller one and a raise that
    // the empty buffer covers are kept. Once a slot is free the refused
    // minimum is granted. Minimums of one page use 36 pages of the shared
    // pool each, far less than the buffer.
    begin
      int entries[$];
      int slots;
      slots = int'(TB_BUILD.rsv_flows);
      for (int v = 0; v < int'(TB_BUILD.voqs); v++)
        if (pkm_dpi_table(0, TBL_VOQ_MIN, v) != 0) voq_min_write(0, v, 0);
      while (entries.size() < slots + 1) begin
        int entry;
        bit seen;
        entry = rng.range(0, int'(TB_BUILD.voqs) - 1);
        seen = 0;
        foreach (entries[i]) if (entries[i] == entry) seen = 1;
        if (!seen) entries.push_back(entry);
      end
      for (int i = 0; i < slots; i++) voq_min_write(0, entries[i], 1, 0, 1);
      voq_min_write(0, entries[slots], 1, 1);
      tbl_read(0, TBL_VOQ_MIN, entries[slots], data);
      voq_min_write(0, entries[1], 4, 0, 1);
      voq_min_write(0, entries[1], 2, 0, 1);
      voq_min_write(0, entries[0], 0, 0, 1);
      voq_min_write(0, entries[slots], 1, 0, 1);
      tbl_read(0, TBL_VOQ_MIN, entries[slots], data);
      voq_min_write(0, entries[0], 1, 1);
      foreach (entries[i]) voq_min_write(0, entries[i], 0, 0, 1);
    end

    // The other device kept its reset values
    reg_read(1, R_DEV_ID, data);
    reg_read(1, R_SCRATCH, data);
  endtask

  // ---------------------------------------------------------------------------
  // Main path
  // ---------------------------------------------------------------------------

  // Random traffic both ways and to the own ports, with random sizes and
  // gaps, egress backpressure and xoff
  // The skew and the credit holds share the specification's bound of 600
  // cycles between links
  task test_main_random();
    bring_up(8, 400);
    backpressure(700, 5, 3);
    fe.hold_permille = 1;
    fe.hold_max = 200;
    void'($value$plusargs("hold_max=%d", fe.hold_max));
    for (int d = 0; d < TB_DEVS; d++) begin
      traffic(d, scaled(600), 1, 1);
      ing[d].cfg.unmapped_permille = 10;
    end
    wait_drivers_idle();
    drain();
    end_of_test();
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------

  // Packets ending one byte past a cell boundary, exactly on it and one byte
  // short, each alone in its context, then runs where the packet header
  // straddles a boundary
  task test_cell_boundary();
    int lengths[$];
    int cells[];
    bring_up(4, 600);
    cells = '{1, 2, 3, 5, 8, 13, 21, 39};
    foreach (cells[i]) begin
      int k;
      k = cells[i];
      for (int delta = -9; delta <= -6; delta++) begin
        int len;
        len = TB_CELL_PAYLOAD * k + delta;
        if (len >= 1 && len <= TB_MAX_PKT) lengths.push_back(len);
      end
    end
    foreach (lengths[i]) begin
      for (int d = 0; d < TB_DEVS; d++) begin
        ing[d].push(sysport(1 - d, ports[0]), 3, 1, lengths[i]);
        ing[d].push(sysport(d, ports[1]), 5, 2, lengths[i]);
      end
      wait_drivers_idle();
      wait_delivered(6000);
    end
    for (int len = 218; len <= 240; len++)
      for (int d = 0; d < TB_DEVS; d++) begin
        ing[d].push(sysport(1 - d, ports[2]), 1, 3, len);
        ing[d].push(sysport(1 - d, ports[2]), 1, 3, 100);
      end
    drain();
    end_of_test();
  endtask

  // An isolated packet meets an empty buffer, so it is never refused and
  // must arrive within the limit
  task wait_delivered(int limit);
    longint deadline;
    deadline = cycle + longint'(limit);
    while (sb.outstanding() != 0 && cycle < deadline) wait_cycles(16);
    if (sb.outstanding() != 0)
      tb_log::error($sformatf("%0d isolated packets not delivered within %0d cycles", sb.outstanding(), limit));
  endtask

  // Back-to-back 64-byte packets to one VOQ, across the fabric from one
  // device and through the loopback on the other
  task test_b2b_64();
    bring_up(4, 600);
    backpressure(1000, 0, 0);
    for (int d = 0; d < TB_DEVS; d++) begin
      traffic_cfg cfg;
      cfg = ing[d].cfg;
      cfg.dests.delete();
      cfg.dests.push_back(d == 0 ? sysport(1, ports[0]) : sysport(1, ports[1]));
      cfg.tc_min = 4;
      cfg.tc_max = 4;
      cfg.src_port_min = 7;
      cfg.src_port_max = 7;
      cfg.len_mode = LEN_FIXED;
      cfg.len_fixed = 64;
      cfg.gap_permille = 0;
      cfg.bubble_permille = 0;
      cfg.remaining = scaled(2000);
      cfg.enabled = 1;
    end
    wait_drivers_idle();
    drain();
    end_of_test();
  endtask

  // One busy port of device 2 held in xoff while traffic to it and to another
  // port runs. At most the specification's count of packets already chosen
  // may start on it, the other port keeps flowing, and nothing overflows.
  task test_xoff_hold();
    longint delivered_before;
    int held;
    int loaded;
    bring_up(4, 300);
    backpressure(1000, 0, 0);
    held = ports[0];
    loaded = 0;

    // At the reset threshold and page factor a port lets one source take
    // credit at a time, so the two ports get room for a few credits each
    // and the other port's rate is not bound by its own threshold
    reg_write(1, R_PAUSE_THRESHOLD + 4 * ports[0], XOFF_HOLD_THRESHOLD);
    reg_write(1, R_PAUSE_THRESHOLD + 4 * ports[1], XOFF_HOLD_THRESHOLD);
    for (int d = 0; d < TB_DEVS; d++) begin
      traffic_cfg cfg;
      cfg = ing[d].cfg;
      cfg.dests.delete();
      cfg.dests.push_back(sysport(1, ports[0]));
      cfg.dests.push_back(sysport(1, ports[1]));
      cfg.len_mode = LEN_RANGE;
      cfg.len_min = 64;
      cfg.len_max = 600;
      cfg.gap_permille = 0;
      cfg.remaining = -1;
      cfg.enabled = 1;
    end
    wait_cycles(3000);
    egr[1].hold_xoff(held, 5000, cycle);
    wait_cycles(300);
    delivered_before = sb.delivered[1];
    wait_cycles(4000);
    if (sb.delivered[1] - delivered_before < 100)
      tb_log::error($sformatf("device 2 delivered %0d packets while port %0d was in xoff", sb.delivered[1] - delivered_before,
                              held));
    wait_cycles(1500);

    // 64-byte packets from the other device to the held port alone, queued
    // at the egress while tready is held low, put the most packet starts of
    // that port in the egress pipeline. Then xoff rises as tready returns,
    // and the monitor counts the starts from the cycle the bit is sampled
    // high.
    ing[1].cfg.enabled = 0;
    ing[0].cfg.dests.delete();
    ing[0].cfg.dests.push_back(sysport(1, held));
    ing[0].cfg.len_mode = LEN_FIXED;
    ing[0].cfg.len_fixed = 64;
    ing[0].cfg.bubble_permille = 0;
    for (int episode = 0; episode < 6; episode++) begin
      int queued;
      egr[1].cfg.ready_permille = 0;
      wait_cycles(1500);
      queued = int'(sb.port_arrived[1][held] - sb.port_delivered[1][held]);
      if (queued > loaded) loaded = queued;
      egr[1].hold_xoff(held, 600, cycle);
      egr[1].cfg.ready_permille = 1000;
      wait_cycles(1200);
    end
    ing[1].cfg.enabled = 1;
    tb_log::info($sformatf("xoff: at most %0d packets started after xoff rose (bound %0d), up to %0d packets at device 2 for the port when it rose",
                           egr[1].most_starts_in_xoff, egr[1].cfg.xoff_chosen, loaded));
    if (loaded <= egr[1].cfg.xoff_chosen)
      tb_log::error($sformatf("port %0d had at most %0d packets at device 2 when its xoff rose", held, loaded));
    tb_log::info($sformatf("xoff bound at the ports: %0d episodes, %0d packets started in them, latest on beat %0d and in cycle %0d of a tready run",
                           tb_xoff_stats::episodes, tb_xoff_stats::starts, tb_xoff_stats::last_beat,
                           tb_xoff_stats::last_cycle));
    if (tb_xoff_stats::starts == 0)
      tb_log::error("no packet started on a port in xoff, so the bound was not exercised");
    for (int d = 0; d < TB_DEVS; d++) ing[d].cfg.remaining = 0;
    wait_drivers_idle();
    drain();
    end_of_test();
  endtask

  // Maximum-size packets in every direction
  task test_jumbo();
    bring_up(8, 600);
    backpressure(800, 2, 1);
    for (int d = 0; d < TB_DEVS; d++) begin
      traffic(d, scaled(120), 1, 1);
      ing[d].cfg.len_mode = LEN_FIXED;
      ing[d].cfg.len_fixed = TB_MAX_PKT;
    end
    wait_drivers_idle();
    drain();
    end_of_test();
  endtask

  // Packets over the maximum are truncated, freed and counted, and the
  // traffic around them is untouched
  task test_oversize();
    bring_up(4, 300);
    for (int d = 0; d < TB_DEVS; d++) begin
      traffic(d, scaled(200), 1, 1);
      for (int i = 0; i < 6; i++) ing[d].push(sysport(1 - d, ports[i % 4]), i, 4, TB_MAX_PKT + 1 + rng.range(0, 3000));
    end
    wait_drivers_idle();
    drain();
    end_of_test();
  endtask

  // ---------------------------------------------------------------------------
  // Faults
  // ---------------------------------------------------------------------------

  // Cells corrupted on the wire in both directions, more than a link has
  // credits. The receivers count them and recover the credits from the sent
  // counts, and afterwards every link carries its share of the traffic.
  task test_crc_recovery();
    longint start_cells[TB_DEVS][TB_LINKS];
    longint total;
    faults = 1;
    bring_up(8, 600);
    backpressure(900, 0, 0);
    for (int d = 0; d < TB_DEVS; d++) traffic(d, -1, 0, 1);
    wait_cycles(3000);
    for (int round = 0; round < 6; round++) begin
      for (int d = 0; d < TB_DEVS; d++)
        for (int l = 0; l < TB_LINKS; l++) begin
          fe.corrupt_to_dev[d][l] += (l == 1) ? 8 : rng.range(0, 2);
          fe.ep[d][l].drop_rx_data += (l == 2) ? 6 : rng.range(0, 1);
          fe.ep[d][l].send_junk += rng.range(0, 1);
        end
      wait_cycles(1500);
    end
    wait_cycles(3000);

    // Every link carries traffic again
    for (int d = 0; d < TB_DEVS; d++)
      for (int l = 0; l < TB_LINKS; l++) start_cells[d][l] = fe.ep[d][l].st_rx_cells[FT_DATA];
    wait_cycles(4000);
    for (int d = 0; d < TB_DEVS; d++) begin
      total = 0;
      for (int l = 0; l < TB_LINKS; l++) total += fe.ep[d][l].st_rx_cells[FT_DATA] - start_cells[d][l];
      for (int l = 0; l < TB_LINKS; l++) begin
        longint share;
        share = fe.ep[d][l].st_rx_cells[FT_DATA] - start_cells[d][l];
        if (total == 0 || share * 100 < total * 15)
          tb_log::error($sformatf("device %0d link %0d carried %0d of %0d data cells after the errors (%0d cells unreturned to it, %0d queued toward it)",
                                  dev_id[d], l, share, total, int'(8'(fe.ep[d][l].data_rcvd - fe.ep[d][l].data_advertised)),
                                  fe.ep[d][l].q_data.size()));
      end
    end
    for (int d = 0; d < TB_DEVS; d++) ing[d].cfg.remaining = 0;
    wait_drivers_idle();
    sweep();
    drain();
    check_loss_retired(0, 1);
    end_of_test();
  endtask

  // Packets dropped by the loss timeout retire their credit at the egress
  // scheduler. Once earlier charges have settled, four packets of a fresh
  // VOQ from s to d are corrupted on their way into d, and a fifth one after
  // them exposes the gap. Their cost was consumed at the source and never
  // reported at d, so SCHED_SETTLED_BYTES at d must rise by exactly that
  // cost within the retirement bound, and REO_LOSS_DROP by four.
  task check_loss_retired(int s, int d);
    int port;
    int vp;
    int sp;
    int data;
    int cost;
    bit in_use[int];
    longint settled_before;
    longint loss_before;
    longint arrived_before;
    longint deadline;
    longint settled;
    longint loss;

    // A destination port and a VOQ port that no traffic has used
    port = -1;
    for (int p = 0; p < TB_PORTS; p++) begin
      bit used;
      used = p == unused_port();
      foreach (ports[i]) if (ports[i] == p) used = 1;
      if (!used) begin
        port = p;
        break;
      end
    end
    foreach (voq_port_of[s][k]) in_use[voq_port_of[s][k]] = 1;
    vp = -1;
    for (int v = int'(TB_BUILD.voq_ports) - 1; v >= 0; v--)
      if (!in_use.exists(v)) begin
        vp = v;
        break;
      end
    sp = sysport(d, port);
    voq_port_of[s][sp] = vp;
    tbl_write(s, TBL_MAP, sp, 'h8000 | vp);
    tbl_write(s, TBL_VOQ_ATTR, vp, (port << 8) | dev_id[d]);
    cost = RETIRE_LEN + (pkm_dpi_reg(s, R_PKT_OVERHEAD) & 'hFF);

    wait_cycles(TB_SETTLE_BOUND);
    reg_read(d, C_SCHED_SETTLED_BYTES, data);
    settled_before = longint'(unsigned'(data));
    reg_read(d, C_REO_LOSS_DROP + 4 * RETIRE_CLASS, data);
    loss_before = longint'(unsigned'(data));

    // Every data cell toward d is corrupted until the four have passed
    arrived_before = sb.port_arrived[d][port];
    for (int l = 0; l < TB_LINKS; l++) fe.corrupt_to_dev[d][l] = 1000;
    for (int k = 0; k < RETIRE_PACKETS; k++) ing[s].push(sp, RETIRE_CLASS, 1, RETIRE_LEN);
    wait_drivers_idle();
    watchdog_armed = 0;
    deadline = cycle + 10000;
    while (sb.port_arrived[d][port] - arrived_before < RETIRE_PACKETS && cycle < deadline) wait_cycles(16);
    wait_cycles(200);
    for (int l = 0; l < TB_LINKS; l++) fe.corrupt_to_dev[d][l] = 0;
    if (sb.port_arrived[d][port] - arrived_before < RETIRE_PACKETS) begin
      tb_log::error($sformatf("%0d of %0d packets to port %0d of device %0d crossed the fabric within 10,000 cycles",
                              sb.port_arrived[d][port] - arrived_before, RETIRE_PACKETS, port, dev_id[d]));
      return;
    end
    ing[s].push(sp, RETIRE_CLASS, 1, RETIRE_LEN);
    wait_drivers_idle();
    watchdog_armed = 0;
    wait_cycles(TB_SETTLE_BOUND + 3000);

    reg_read(d, C_SCHED_SETTLED_BYTES, data);
    settled = longint'(unsigned'(data)) - settled_before;
    reg_read(d, C_REO_LOSS_DROP + 4 * RETIRE_CLASS, data);
    loss = longint'(unsigned'(data)) - loss_before;
    tb_log::info($sformatf("loss retirement at device %0d: %0d packets of %0d bytes lost to the loss timeout, %0d bytes settled, %0d expected",
                           dev_id[d], loss, RETIRE_LEN, settled, RETIRE_PACKETS * cost));
    if (loss != RETIRE_PACKETS)
      tb_log::error($sformatf("device %0d counted %0d loss-timeout drops in class %0d for %0d packets corrupted on the way",
                              dev_id[d], loss, RETIRE_CLASS, RETIRE_PACKETS));
    if (settled != RETIRE_PACKETS * cost)
      tb_log::error($sformatf("device %0d settled %0d bytes after %0d packets costing %0d bytes were lost to the loss timeout",
                              dev_id[d], settled, RETIRE_PACKETS, RETIRE_PACKETS * cost));
  endtask

  // One device loses every link. A data cell it was sending or offering on
  // a link as the link went down is counted as FTX_NO_ROUTE or
  // FTX_LINK_DOWN, and the traffic that does not need the links keeps
  // flowing. Isolation: each device's traffic to its own ports repeats
  // exactly with the stimulus period, so the bytes delivered to them in a
  // window of whole periods during the outage, starting after the lost
  // peer's charges are written off, must be within 1 % of a window of the
  // same length a whole number of periods before it.
  task test_link_loss_all();
    longint delivered_before[TB_DEVS];
    longint base_bytes[TB_DEVS];
    longint outage_bytes[TB_DEVS];
    longint mark[TB_DEVS];
    int outage;
    int period;
    int window;
    int write_off;
    int second_at;
    int data;
    faults = 1;
    fe.allow_unroutable = 1;
    bring_up(6, 600);
    backpressure(900, 0, 0);
    for (int d = 0; d < TB_DEVS; d++) begin
      traffic(d, -1, 1, 1);
      ing[d].cfg.dest_in_turn = 1;
      ing[d].cfg.len_mode = LEN_CYCLE;
      ing[d].cfg.len_cycle = '{64, 300, 1500, 129, 700};
      ing[d].cfg.gap_fixed = 30;
      ing[d].cfg.bubble_permille = 0;
      ing[d].cfg.unmapped_permille = 0;
    end

    // Stimulus period and windows
    period = stimulus_period(0);
    for (int d = 1; d < TB_DEVS; d++)
      if (stimulus_period(d) != period)
        tb_log::error($sformatf("device %0d stimulus period %0d differs from device %0d's %0d", dev_id[d],
                                stimulus_period(d), dev_id[0], period));
    window = 3 * period;

    // Write-off bound of one lost peer
    write_off = 0;
    for (int d = 0; d < TB_DEVS; d++) begin
      reg_read(d, R_PEER_LOSS_TICK, data);
      if (8 * data + int'(TB_BUILD.devices) + 264 > write_off) write_off = 8 * data + int'(TB_BUILD.devices) + 264;
    end
    second_at = (write_off + period - 1) / period * period;
    outage = second_at + window + 1500;
    tb_log::info($sformatf("stimulus period %0d cycles, windows of %0d cycles, the second %0d cycles after the failure (write-off bound %0d), outage %0d",
                           period, window, second_at, write_off, outage));

    wait_cycles(4000);
    for (int d = 0; d < TB_DEVS; d++) mark[d] = sb.own_bytes[d];
    wait_cycles(window);
    for (int d = 0; d < TB_DEVS; d++) base_bytes[d] = sb.own_bytes[d] - mark[d];

    for (int l = 0; l < TB_LINKS; l++) begin
      fe.fail_link(1, l, outage);
      link_bounced[1][l] = 1;
    end
    wait_cycles(400);
    for (int d = 0; d < TB_DEVS; d++) delivered_before[d] = sb.delivered[d];
    wait_cycles(second_at - 400);
    for (int d = 0; d < TB_DEVS; d++) mark[d] = sb.own_bytes[d];
    wait_cycles(window);
    for (int d = 0; d < TB_DEVS; d++) outage_bytes[d] = sb.own_bytes[d] - mark[d];
    for (int d = 0; d < TB_DEVS; d++) begin
      longint change;
      change = outage_bytes[d] - base_bytes[d];
      if (change < 0) change = -change;
      tb_log::info($sformatf("device %0d own ports: %0d bytes in %0d cycles before the outage, %0d during it",
                             dev_id[d], base_bytes[d], window, outage_bytes[d]));
      if (base_bytes[d] == 0 || change * 100 >= base_bytes[d])
        tb_log::error($sformatf("device %0d own ports carried %0d bytes in %0d cycles while device 2 had no link against %0d before, a change of 1 %% or more",
                                dev_id[d], outage_bytes[d], window, base_bytes[d]));
    end
    wait_cycles(outage - second_at - window);
    for (int d = 0; d < TB_DEVS; d++)
      if (sb.delivered[d] - delivered_before[d] < 20)
        tb_log::error($sformatf("device %0d delivered %0d packets while device 2 had no link", dev_id[d],
                                sb.delivered[d] - delivered_before[d]));
    wait_cycles(4000);
    for (int d = 0; d < TB_DEVS; d++) ing[d].cfg.remaining = 0;
    wait_drivers_idle();
    sweep();
    drain();
    end_of_test();
    begin
      longint discarded;
      discarded = cnt(1, C_FTX_NO_ROUTE);
      for (int l = 0; l < TB_LINKS; l++) discarded += cnt(1, C_FTX_LINK_DOWN + 4 * l);
      tb_log::info($sformatf("device %0d: %0d data cells waiting at a link as it went down, %0d cells counted as FTX_NO_ROUTE or FTX_LINK_DOWN",
                             dev_id[1], fe.cells_waiting_down[1], discarded));
      if (fe.cells_waiting_down[1] != 0 && discarded == 0)
        tb_log::error($sformatf("device 2 lost every link with %0d data cells waiting at them but counted none as FTX_NO_ROUTE or FTX_LINK_DOWN",
                                fe.cells_waiting_down[1]));
    end
  endtask

  // Cycles after which a device's stimulus repeats, with lengths and
  // destinations in turn and a fixed gap: one pass of both lists together,
  // each packet taking its beats and the gap after it
  function int stimulus_period(int d);
    int lens;
    int dests;
    int packets;
    int cycles;
    lens = ing[d].cfg.len_cycle.size();
    dests = ing[d].cfg.dests.size();
    if (lens == 0 || dests == 0 || ing[d].cfg.gap_fixed < 0 || !ing[d].cfg.dest_in_turn) begin
      tb_log::error($sformatf("device %0d stimulus has no period", dev_id[d]));
      return 1;
    end
    packets = lens;
    while (packets % dests != 0) packets += lens;
    cycles = 0;
    for (int p = 0; p < packets; p++)
      cycles += (ing[d].cfg.len_cycle[p % lens] + TB_BEAT_BYTES - 1) / TB_BEAT_BYTES + ing[d].cfg.gap_fixed;
    return cycles;
  endfunction

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------

  // The APB reset alone in mid-traffic: the core runs on with its
  // configuration, an access cut by the reset has no effect, and the first
  // access after it completes normally
  task test_reset_apb();
    int data;
    bring_up(8, 300);
    backpressure(800, 3, 2);
    for (int d = 0; d < TB_DEVS; d++) traffic(d, scaled(500), 1, 1);
    reg_write(0, R_SCRATCH, 'h1111_1111);
    reg_write(1, R_SCRATCH, 'h2222_2222);
    wait_cycles(3000);
    for (int round = 0; round < 4; round++) begin
      int d;
      d = round % TB_DEVS;
      fork
        begin
          reg_write(d, R_SCRATCH, 'h3000_0000 + round);
        end
        begin
          repeat (rng.range(1, 4)) @(posedge apb[d].vif.pclk);
          @(negedge apb[d].vif.pclk);
          apb[d].vif.presetn = 0;
        end
      join
      repeat (rng.range(2, 20)) @(posedge apb[d].vif.pclk);
      apb_reset_release_and_access(d, 0);
      reg_read(d, R_SCRATCH, data);
      reg_read(d, R_DEV_ID, data);
      reg_read(d, R_LINK_CREDITS, data);
      reg_read(d, R_IRQ_ENABLE, data);
      reg_read(d, R_PEER_ENABLE + 4 * (dev_id[1 - d] / 32), data);
      foreach (voq_port_of[d][sp]) begin
        tbl_read(d, TBL_MAP, sp, data);
        break;
      end
      wait_cycles(2000);
    end
    wait_drivers_idle();
    drain();
    end_of_test();
  endtask

  // Core resets of both devices together in mid-traffic: no transfer while in
  // reset, every access in reset fails, the first after it completes, all
  // state is cleared, and traffic resumes after reconfiguration
  task test_reset_core_both();
    int data;
    bring_up(8, 300);
    backpressure(800, 3, 2);
    for (int d = 0; d < TB_DEVS; d++) traffic(d, -1, 1, 1);
    wait_cycles(5000 + rng.range(0, 2000));

    @(negedge ctl.clk);
    for (int d = 0; d < TB_DEVS; d++) ctl.rst_n[d] = 0;
    for (int d = 0; d < TB_DEVS; d++) begin
      ing[d].cfg.enabled = 0;
      ing[d].push(sysport(1 - d, ports[0]), 2, 9, rng.range(1, 700));
    end
    fork
      begin
        reg_read(0, R_ID, data, 1);
        reg_write(0, R_DEV_ID, 9, 'hF, 1);
      end
      begin
        reg_read(1, R_SCRATCH, data, 1);
        reg_write(1, R_TBL_CMD, 2, 'hF, 1);
      end
    join
    wait_cycles(rng.range(4, 40));
    @(negedge ctl.clk);
    for (int d = 0; d < TB_DEVS; d++) ctl.rst_n[d] = 1;
    fork
      begin
        first_access_after_core_reset(0);
      end
      begin
        first_access_after_core_reset(1);
      end
    join

    // Everything at its reset value, the packet held through reset counted
    // as unmapped
    for (int d = 0; d < TB_DEVS; d++) begin
      for (int a = 'h0000; a < 'h0200; a += 4) if (pkm_dpi_addr_listed(a)) reg_read(d, a, data);
      read_reset_figures(d);
      reg_read(d, C_ING_PKT_ACCEPTED, data);
      if (data != 0) tb_log::error($sformatf("device %0d ING_PKT_ACCEPTED is %0d after reset", dev_id[d], data));
      reg_read(d, R_PEER_SYNCED + 4 * (dev_id[1 - d] / 32), data);
      if (data != 0) tb_log::error($sformatf("device %0d PEER_SYNCED is %08h after reset", dev_id[d], data));
    end
    wait_drivers_idle();

    configure_all();
    wait_synced();
    for (int d = 0; d < TB_DEVS; d++) traffic(d, scaled(300), 1, 1);
    wait_drivers_idle();
    drain();
    end_of_test();
  endtask

  // Core reset of one device alone in mid-traffic. The other device runs on,
  // the reset one synchronizes again, and traffic resumes both ways. The
  // core reset starts, and a later APB reset starts, at the earliest point
  // that the reset spacing allows, each with accesses in flight.
  task test_reset_core_one();
    int data;
    longint base_longest;
    longint sync_at;
    longint reset_at;
    bring_up(8, 300);
    backpressure(800, 3, 2);
    for (int d = 0; d < TB_DEVS; d++) traffic(d, -1, 1, 1);
    watch_start(0, PROGRESS_STEP);
    wait_cycles(5000 + rng.range(0, 2000));
    base_longest = watch_longest;
    if (watch_empty != 0 && $test$plusargs("own_progress"))
      tb_log::error($sformatf("device 1 delivered nothing to its own ports in %0d of %0d windows of %0d cycles before the reset",
                              watch_empty, watch_windows, PROGRESS_STEP));

    apb_reset_then_core_reset(1);
    reset_at = cycle;
    watch_start(0, PROGRESS_STEP);
    reg_read(1, R_ID, data, 1);
    wait_cycles(rng.range(4, 40));
    @(negedge ctl.clk);
    ctl.rst_n[1] = 1;
    apb_reset_after_core_reset(1, $time);
    read_reset_figures(1);
    configure_device(1);
    wait_synced();
    traffic(1, -1, 1, 1);

    // The pass over the VOQs toward the reset device runs after the full
    // sync, and enqueues must go on meanwhile
    sync_at = fe.session_start[0][1];
    tb_log::info($sformatf("device 2 reset at cycle %0d and synchronized again at cycle %0d", reset_at, sync_at));
    wait_cycles(int'(sync_at + PEER_PASS_CYCLES + 2000 - cycle));
    check_progress(0, base_longest, "device 2's reset");
    wait_cycles(2000);
    for (int d = 0; d < TB_DEVS; d++) ing[d].cfg.remaining = 0;
    wait_drivers_idle();
    drain();
    end_of_test();
  endtask

  // Enqueues at device d never stalled for long against the longest stall
  // seen before. With +own_progress its own ports must also have received
  // traffic in every window, which the known isolation issue of a peer
  // reset breaks, so that check runs in its own list entry.
  function void check_progress(int d, longint base_longest, string what);
    longint bound;
    bound = 2 * base_longest > PROGRESS_STALL ? 2 * base_longest : PROGRESS_STALL;
    tb_log::info($sformatf("device %0d through %s: longest ingress stall %0d cycles (before it %0d), %0d of %0d windows of %0d cycles without own-port traffic",
                           dev_id[d], what, watch_longest, base_longest, watch_empty, watch_windows, PROGRESS_STEP));
    if (watch_longest > bound)
      tb_log::error($sformatf("device %0d: the ingress held a beat for %0d cycles through %s, against %0d before it",
                              dev_id[d], watch_longest, what, base_longest));
    if (watch_empty != 0 && $test$plusargs("own_progress"))
      tb_log::error($sformatf("device %0d delivered nothing to its own ports in %0d of %0d windows of %0d cycles through %s, the first ending at cycle %0d",
                              dev_id[d], watch_empty, watch_windows, PROGRESS_STEP, what, watch_first_empty));
    else if (watch_empty != 0)
      tb_log::info($sformatf("device %0d delivered nothing to its own ports in %0d of %0d windows of %0d cycles through %s, the first ending at cycle %0d",
                             dev_id[d], watch_empty, watch_windows, PROGRESS_STEP, what, watch_first_empty));
    watch_dev = -1;
  endfunction

  // An APB reset, and the core reset 16 i_pclk cycles after its end, while
  // accesses handed to the crossing in between are in flight. Each of them
  // must complete, with or without an error, because the spacing is kept.
  task apb_reset_then_core_reset(int d);
    longint released;
    bit reset_started;
    @(negedge apb[d].vif.pclk);
    apb[d].vif.presetn = 0;
    repeat (rng.range(2, 6)) @(posedge apb[d].vif.pclk);
    @(negedge apb[d].vif.pclk);
    apb[d].vif.presetn = 1;
    released = $time;
    reset_started = 0;
    fork
      begin
        int data;
        bit err;
        bit completed;
        apb[d].access_now(0, R_ID, 0, 0, data, err, completed);
        if (!completed || err || data != 'h504B4643)
          tb_log::error($sformatf("device %0d: first APB access after the APB reset: completed=%0d pslverr=%0d ID=%08h",
                                  d, completed, err, data));
        while (!reset_started) begin
          @(negedge apb[d].vif.pclk);
          apb[d].access_now(0, R_DEV_ID, 0, 0, data, err, completed);
          if (!completed)
            tb_log::error($sformatf("device %0d: an APB access around the core reset never completed", d));
        end
      end
      begin
        while ($time - released < 16 * APB_PERIOD) @(negedge ctl.clk);
        ctl.rst_n[d] = 0;
        ing[d].cfg.enabled = 0;
        reset_started = 1;
      end
    join
  endtask

  // The APB reset 16 i_pclk cycles after the core reset ended, with
  // accesses in flight, the first of them started in the first cycle after
  // the core reset. An access that the APB reset does not cut completes
  // normally, a write that it cuts has no effect, and the first access after
  // the APB reset completes normally.
  task apb_reset_after_core_reset(int d, longint released);
    bit reset_started;
    int data;
    reset_started = 0;
    fork
      begin
        int value;
        bit err;
        bit completed;
        @(posedge ctl.clk);
        @(negedge apb[d].vif.pclk);
        apb[d].access_now(0, R_ID, 0, 0, data, err, completed);
        if (completed && (err || data != 'h504B4643))
          tb_log::error($sformatf("device %0d: first APB access after the core reset: pslverr=%0d ID=%08h", d, err,
                                  data));
        value = 'h5C00_0000;
        while (!reset_started) begin
          @(negedge apb[d].vif.pclk);
          if (reset_started) break;
          value++;
          apb[d].access_now(1, R_SCRATCH, value, 'hF, data, err, completed);
          if (completed && err)
            tb_log::error($sformatf("device %0d: SCRATCH write after the core reset completed with pslverr", d));
          if (completed && !err) pkm_dpi_apb_write(d, R_SCRATCH, value, 'hF);
        end
      end
      begin
        while ($time - released < 16 * APB_PERIOD) @(negedge apb[d].vif.pclk);
        apb[d].vif.presetn = 0;
        reset_started = 1;
      end
    join
    repeat (rng.range(2, 6)) @(posedge apb[d].vif.pclk);
    apb_reset_release_and_access(d, 0);
    reg_read(d, R_SCRATCH, data);
  endtask

  // ---------------------------------------------------------------------------
  // Egress buffer and control class
  // ---------------------------------------------------------------------------

  // 64-byte and 257-byte packets from the peer to one port of device 2 held
  // in xoff, with small packets to its other ports under random xoff. Each
  // packet takes whole pages while the pause rule counts bytes. Nothing may
  // overflow, and every packet to the held port arrives in order once the
  // xoff clears.
  task test_egress_small();
    int held;
    int sent;
    longint arrived_before;
    longint arrived;
    int pages;
    bring_up(4, 300);
    backpressure(1000, 0, 0);
    held = ports[0];
    for (int d = 0; d < TB_DEVS; d++) begin
      traffic_cfg cfg;
      cfg = ing[d].cfg;
      cfg.dests.delete();
      for (int i = 1; i < ports.size(); i++) cfg.dests.push_back(sysport(1, ports[i]));
      cfg.len_mode = LEN_CYCLE;
      cfg.len_cycle = '{64, 64, 257, 64};
      cfg.gap_permille = 1000;
      cfg.gap_max = 40;
      cfg.remaining = -1;
      cfg.enabled = 1;
      egr[d].cfg.xoff_permille = 4;
      egr[d].cfg.xoff_min = 200;
      egr[d].cfg.xoff_max = 2000;
    end
    wait_cycles(1000);

    // Packets to the held port are all expected unless admission refuses
    // them. Once the port's pause threshold is reached they wait in the
    // source VOQs, where admission may refuse some.
    egr[1].hold_xoff(held, 30000, cycle);
    arrived_before = sb.port_arrived[1][held];
    sb.strict_tally = 1;
    sb.strict_from[0][1] = cycle;
    sb.strict_port[1] = held;
    sent = 0;
    pages = 0;
    for (int k = 0; k < scaled(1000); k++) begin
      ing[0].push(sysport(1, held), k % 8, k % 32, (k % 3 == 2) ? 257 : 64);
      sent++;
      pages += (k % 3 == 2) ? 2 : 1;
      if (k % 16 == 15) wait_cycles(8);
    end
    wait_cycles(20000);

    // The packets need 1,333 pages, more than the device check of the egress
    // buffer lets one port hold (852 pages less the charges and one
    // decision), so counted in pages the port must have paused with some of
    // them still at device 1. Counted in bytes they would all fit.
    arrived = sb.port_arrived[1][held] - arrived_before;
    tb_log::info($sformatf("%0d of %0d packets (%0d pages) reached device 2 for port %0d while it was held", arrived, sent,
                           pages, held));
    if (pages > int'(TB_BUILD.egr_pages) * 3 / 4 && arrived >= sent)
      tb_log::error($sformatf("all %0d packets of 64 and 257 bytes reached port %0d of device 2 in xoff, so its pause counted fewer than the pages they take",
                              sent, held));
    sb.strict_from[0][1] = 64'h7FFF_FFFF_FFFF_FFFF;
    for (int d = 0; d < TB_DEVS; d++) ing[d].cfg.remaining = 0;
    egr[1].release_xoff();
    wait_drivers_idle();
    drain();
    end_of_test();
    tb_log::info($sformatf("%0d packets sent to port %0d in xoff, %0d packets delivered at device 2, %0d missing, %0d refused at device 1",
                           sent, held, sb.delivered[1], sb.strict_missed_from[0],
                           cnt(0, C_ING_DROP_ADMISSION) + cnt(0, C_ING_DROP_NO_DESC)));
    if (sb.strict_missed_from[0] > cnt(0, C_ING_DROP_ADMISSION) + cnt(0, C_ING_DROP_NO_DESC))
      tb_log::error($sformatf("%0d packets to port %0d in xoff are missing, more than the %0d refused at device 1",
                              sb.strict_missed_from[0], held, cnt(0, C_ING_DROP_ADMISSION) + cnt(0, C_ING_DROP_NO_DESC)));
  endtask

  // Both directions saturated with mixed sizes while every plane limits its
  // control class to one cell per 16 to 256 cycles. Credit and flow status
  // must keep moving: no stall, and every admitted packet is delivered.
  task test_saturate_ctrl();
    longint delivered_at[TB_DEVS];
    int gaps[4];
    bring_up(8, 300);
    backpressure(1000, 0, 0);
    gaps = '{16, 64, 128, 256};
    for (int l = 0; l < TB_LINKS; l++) fe.throttle_control(l, gaps[l % 4]);
    for (int d = 0; d < TB_DEVS; d++) begin
      traffic(d, -1, 1, 1);
      ing[d].cfg.gap_permille = 0;
      ing[d].cfg.bubble_permille = 0;
    end
    watchdog_armed = 1;
    for (int w = 0; w < 6; w++) begin
      for (int d = 0; d < TB_DEVS; d++) delivered_at[d] = sb.delivered[d];
      wait_cycles(4000);
      for (int d = 0; d < TB_DEVS; d++)
        if (sb.delivered[d] - delivered_at[d] < 10)
          tb_log::error($sformatf("device %0d delivered %0d packets in 4,000 saturated cycles with the control class throttled",
                                  dev_id[d], sb.delivered[d] - delivered_at[d]));
    end
    for (int d = 0; d < TB_DEVS; d++) ing[d].cfg.remaining = 0;
    wait_drivers_idle();
    drain();
    end_of_test();
  endtask

  // ---------------------------------------------------------------------------
  // VOQ flush, reserved flows and flow status
  // ---------------------------------------------------------------------------

  // Flushes by register while the VOQs hold packets and credits are on their
  // way: four VOQs toward a port of device 2 in xoff, and one toward a port
  // that flows. Every flushed packet is counted, later traffic to the same
  // VOQs is delivered, and the credit invariant holds at the end.
  task test_flush_voq();
    int held;
    int open_port;
    int voqs[$];
    longint flushed;
    longint missing;
    longint missing_other;
    longint refused;
    longint credits_before;
    longint credit_deadline;
    longint credit_at;
    flushes = 1;
    bring_up(4, 300);
    backpressure(1000, 0, 0);
    held = ports[0];
    open_port = ports[1];
    begin
      traffic_cfg cfg;
      cfg = ing[0].cfg;
      cfg.dests.delete();
      cfg.dests.push_back(sysport(1, held));
      cfg.dests.push_back(sysport(1, open_port));
      cfg.dests.push_back(sysport(0, ports[2]));
      cfg.tc_min = 0;
      cfg.tc_max = 3;
      cfg.len_mode = LEN_RANGE;
      cfg.len_min = 64;
      cfg.len_max = 600;
      cfg.gap_permille = 1000;
      cfg.gap_max = 60;
      cfg.remaining = -1;
      cfg.enabled = 1;
    end
    traffic(1, -1, 1, 1);
    ing[1].cfg.len_mode = LEN_RANGE;
    ing[1].cfg.len_min = 64;
    ing[1].cfg.len_max = 600;
    ing[1].cfg.gap_permille = 1000;
    ing[1].cfg.gap_max = 60;
    wait_cycles(3000);

    // Credit messages to the VOQ of the open port are counted, and the
    // flushes start as soon as one is seen on the fabric, so that credit is
    // on its way or just taken when the VOQ is flushed
    fe.watch_src = 0;
    fe.watch_dst = 1;
    fe.watch_port = open_port;
    fe.watch_tc = 1;
    egr[1].hold_xoff(held, 40000, cycle);
    wait_cycles(3000);
    for (int tc = 0; tc < 4; tc++) voqs.push_back((voq_port_of[0][sysport(1, held)] << 3) | tc);
    voqs.push_back((voq_port_of[0][sysport(1, open_port)] << 3) | 1);
    credits_before = fe.watch_credits;
    credit_deadline = cycle + 20000;
    while (fe.watch_credits == credits_before && cycle < credit_deadline) wait_cycles(1);
    if (fe.watch_credits == credits_before)
      tb_log::error($sformatf("no credit for the VOQ of port %0d class 1 was seen in 20,000 cycles before its flush",
                              open_port));
    credit_at = cycle;
    for (int i = voqs.size() - 1; i >= 0; i--) reg_write(0, R_FLUSH, voqs[i]);
    tb_log::info($sformatf("flush: a credit for the open VOQ was seen on the fabric %0d cycles before its flush completed",
                           cycle - credit_at));
    wait_cycles(6000);
    egr[1].release_xoff();
    wait_cycles(3000);
    for (int d = 0; d < TB_DEVS; d++) ing[d].cfg.remaining = 0;
    wait_drivers_idle();
    drain();
    end_of_test();

    flushed = cnt(0, C_BUF_PKT_FLUSHED);
    refused = cnt(0, C_ING_DROP_ADMISSION) + cnt(0, C_ING_DROP_NO_DESC);
    missing = 0;
    foreach (voqs[i]) if (sb.missed_off_wire[0].exists(voqs[i])) missing += sb.missed_off_wire[0][voqs[i]];
    missing_other = 0;
    foreach (sb.missed_off_wire[0][v]) begin
      bit flushed_voq;
      flushed_voq = 0;
      foreach (voqs[i]) if (voqs[i] == v) flushed_voq = 1;
      if (!flushed_voq) missing_other += sb.missed_off_wire[0][v];
    end
    tb_log::info($sformatf("flush: BUF_PKT_FLUSHED %0d, %0d packets of the flushed VOQs missing, %0d of others, %0d refused at admission",
                           flushed, missing, missing_other, refused));
    if (flushed == 0) tb_log::error("five VOQs with packets queued were flushed and BUF_PKT_FLUSHED is zero");
    if (missing < flushed || missing > flushed + refused)
      tb_log::error($sformatf("%0d packets of the flushed VOQs are missing, BUF_PKT_FLUSHED is %0d with %0d refused at admission",
                              missing, flushed, refused));
    if (missing_other > refused)
      tb_log::error($sformatf("%0d packets of VOQs that were not flushed are missing with %0d refused at admission",
                              missing_other, refused));
  endtask

  // A reserved flow whose VOQ port differs, in its low five bits, from its
  // egress port. The request and the Setup name the destination device and
  // egress port, so the rate must be reserved at the egress port: the Setup
  // carries it, and a second flow to that port that would exceed the port
  // rate together with the first is refused.
  task test_setup_port();
    int egress_port;
    int vp_first;
    int rate;
    int status;
    bring_up(4, 300);
    backpressure(1000, 0, 0);
    egress_port = -1;
    foreach (ports[i]) if ((voq_port_of[0][sysport(1, ports[i])] & 'h1F) != ports[i]) begin
      egress_port = ports[i];
      break;
    end
    if (egress_port < 0) begin
      tb_log::error("no mapped VOQ port differs from its egress port in the low five bits");
      return;
    end
    vp_first = voq_port_of[0][sysport(1, egress_port)];

    // Three quarters of the port rate, then a half
    rate = (pkm_dpi_reg(1, R_PORT_RATE + 4 * egress_port) & 'hFFFF) * 3 / 4;
    setup_request(0, 0, (vp_first << 3) | 5, (egress_port << 8) | dev_id[1], rate, 8, status);
    if (((status >> 8) & 1) == 0)
      tb_log::error($sformatf("reserved flow at three quarters of the rate of an idle port was not granted (SETUP_STATUS %08h)",
                              status));
    check_setup_port(egress_port, 5);
    rate = (pkm_dpi_reg(1, R_PORT_RATE + 4 * egress_port) & 'hFFFF) / 2;
    // The second flow is another class of the same VOQ port, because two VOQ
    // ports must not name one destination port
    setup_request(0, 1, (vp_first << 3) | 6, (egress_port << 8) | dev_id[1], rate, 8, status);
    check_setup_port(egress_port, 6);
    if (((status >> 8) & 1) != 0)
      tb_log::error($sformatf("reserved flows of three quarters and one half of the rate of egress port %0d were both granted: the first was reserved at port %0d",
                              egress_port, vp_first & 'h1F));
    check_rate_free(vp_first & 'h1F, egress_port);

    // Traffic on both VOQs, then teardown
    ing[0].push(sysport(1, egress_port), 5, 3, 1000);
    for (int k = 0; k < 20; k++) ing[0].push(sysport(1, egress_port), 5, 3, 64 + 50 * k);
    wait_drivers_idle();
    wait_cycles(2000);
    setup_request(0, 0, 0, dev_id[1], 0, 0, status, 1);
    setup_request(0, 1, 0, dev_id[1], 0, 0, status, 1);
    drain();
    end_of_test();
  endtask

  // The port that the low bits of the first flow's VOQ port name holds no
  // rate of it: a flow of three quarters of its rate is granted there and
  // torn down again. A VOQ port that names no destination yet is pointed at
  // it when no mapped one does.
  task check_rate_free(int port, int egress_port);
    int vp;
    int rate;
    int status;
    bit used[int];
    vp = -1;
    if (voq_port_of[0].exists(sysport(1, port))) begin
      vp = voq_port_of[0][sysport(1, port)];
    end else begin
      foreach (voq_port_of[0][sp]) used[voq_port_of[0][sp]] = 1;
      for (int v = 0; v < int'(TB_BUILD.voq_ports); v++)
        if (!used.exists(v)) begin
          vp = v;
          break;
        end
      tbl_write(0, TBL_VOQ_ATTR, vp, (port << 8) | dev_id[1]);
    end
    rate = (pkm_dpi_reg(1, R_PORT_RATE + 4 * port) & 'hFFFF) * 3 / 4;
    setup_request(0, 2, (vp << 3) | 5, (port << 8) | dev_id[1], rate, 8, status);
    check_setup_port(port, 5);
    if (((status >> 8) & 1) == 0)
      tb_log::error($sformatf("a reserved flow of three quarters of the rate of idle port %0d was refused while the flow of egress port %0d, whose VOQ port names port %0d in its low bits, was held",
                              port, egress_port, port));
    setup_request(0, 2, 0, dev_id[1], 0, 0, status, 1);
  endtask

  // One guaranteed-flow request or teardown, waiting for its answer
  task setup_request(int d, int flow, int voq, int peer, int rate, int min_pages, output int status,
                     input bit teardown = 0);
    longint deadline;
    if (!teardown) begin
      reg_write(d, R_SETUP_VOQ, voq);
      reg_write(d, R_SETUP_PEER, peer);
      reg_write(d, R_SETUP_RATE, rate);
      reg_write(d, R_SETUP_MIN, min_pages);
    end
    reg_write(d, R_SETUP_CMD, (int'(teardown) << 8) | flow);
    deadline = cycle + 40000;
    forever begin
      reg_read(d, R_SETUP_STATUS, status);
      if (((status >> 31) & 1) != 0 && (status & 'h3F) == flow) break;
      if (cycle > deadline) begin
        tb_log::error($sformatf("device %0d: no answer to the %s of flow %0d within 40,000 cycles", dev_id[d],
                                teardown ? "teardown" : "setup", flow));
        break;
      end
      wait_cycles(64);
    end
    tb_log::info($sformatf("device %0d flow %0d %s: SETUP_STATUS %08h", dev_id[d], flow, teardown ? "teardown" : "setup",
                           status));
  endtask

  // The last Setup seen on the fabric names the egress port and class
  function void check_setup_port(int port, int tc);
    bit [63:0] m;
    if (fe.setup_msgs.size() == 0) begin
      tb_log::error("no Setup message was seen on the fabric");
      return;
    end
    m = fe.setup_msgs[$];
    if (int'(m[12:8]) != port || int'(m[18:16]) != tc)
      tb_log::error($sformatf("Setup for egress port %0d class %0d carries port %0d class %0d", port, tc, m[12:8],
                              m[18:16]));
  endfunction

  // Design review L1: the flow status OFF that a VOQ sends when it empties
  // is lost with its control cell. Every cell from device 1 holding an OFF
  // of the VOQ is dropped until its last packet has arrived, with whatever
  // else the cell holds. The scheduler
  // still counts the source as active and sends it credit, and a credit that
  // reaches the VOQ while it is OFF must send OFF again, so the credits stop.
  // The packets are 6,000 bytes, so every ON of the VOQ says that one credit
  // does not cover its lack (6,000 + 256 less a balance below 4,096 is over
  // 2,048), and the scheduler keeps its bit until the OFF.
  task test_status_off_lost();
    int port;
    int tc;
    longint stop_at;
    longint credits_before;
    longint credits_late;
    longint off_before;
    int dropped;
    faults = 1;
    bring_up(4, 300);
    backpressure(1000, 0, 0);
    port = ports[1];
    tc = 6;

    // At the reset threshold one credit fills most of the port's limit, so a
    // VOQ that goes OFF holding two credits would keep the port paused and no
    // credit would ever meet it while OFF
    reg_write(1, R_PAUSE_THRESHOLD + 4 * port, XOFF_HOLD_THRESHOLD);
    fe.watch_src = 0;
    fe.watch_dst = 1;
    fe.watch_port = port;
    fe.watch_tc = 6;
    fe.drop_off_dev = 0;
    fe.drop_off_port = port;
    fe.drop_off_tc = tc;
    fe.drop_off_left = 1000;
    for (int k = 0; k < 5; k++) ing[0].push(sysport(1, port), tc, 2, 6000);
    wait_drivers_idle();
    wait_delivered(20000);
    dropped = 1000 - fe.drop_off_left;

    // Later OFFs of the VOQ, sent with its idle credit return, are lost too,
    // until a credit reaches the VOQ while it is OFF
    fe.drop_off_to_credit = 1;
    for (int w = 0; w < 6000 && fe.drop_off_left > 0; w++) wait_cycles(1);
    fe.drop_off_left = 0;
    fe.drop_off_to_credit = 0;
    if (dropped == 0) begin
      tb_log::error($sformatf("VOQ to port %0d class %0d emptied and sent no flow status OFF", port, tc));
      return;
    end
    stop_at = cycle;
    credits_before = fe.watch_credits;
    off_before = fe.watch_off;
    tb_log::info($sformatf("%0d cells with flow status OFF dropped, the last at cycle %0d", dropped, fe.drop_off_at));
    wait_cycles(2500);
    credits_late = fe.watch_credits;
    wait_cycles(4000);
    tb_log::info($sformatf("after the last delivery: %0d credits, %0d OFF sent, %0d credits in the last 4,000 cycles",
                           fe.watch_credits - credits_before, fe.watch_off - off_before,
                           fe.watch_credits - credits_late));
    if (fe.watch_credits - credits_late != 0)
      tb_log::error($sformatf("device 2 still sends credit to the VOQ of port %0d class %0d %0d cycles after its OFF was lost (%0d credits in the last 4,000 cycles)",
                              port, tc, cycle - stop_at, fe.watch_credits - credits_late));
    tb_log::info($sformatf("after the last lost OFF: %0d credits, %0d OFF sent", fe.watch_credits - fe.credits_at_drop,
                           fe.watch_off - fe.off_at_drop));
    if (fe.watch_credits == fe.credits_at_drop)
      tb_log::error("no credit reached the VOQ after its last OFF was lost, so the repair was not exercised");
    else if (fe.watch_off == fe.off_at_drop)
      tb_log::error("credit reached a VOQ whose status is OFF and no OFF was sent again");
    drain();
    end_of_test();
  endtask

  // Design review R6: device 2 is reset a second time within the sync guard
  // time of the first sync, under traffic. Its hold-off makes the peer take
  // the new request for a reset. Every packet admitted after the second
  // reset is delivered exactly once and in order, except packets device 1
  // queued toward device 2 before it learnt of the reset, which may be
  // flushed and counted. Packets refused at admission are not known one by
  // one, so the missing packets of each source may not exceed its admission
  // and descriptor drops since the second reset.
  task test_reset_core_twice();
    int data;
    int sessions_seen;
    int refused_at_reset;
    int flushed_at_sync;
    int value;
    flushed_at_sync = 0;
    bring_up(6, 300);
    backpressure(900, 0, 0);
    for (int d = 0; d < TB_DEVS; d++) begin
      traffic(d, -1, 1, 1);
      ing[d].cfg.len_mode = LEN_RANGE;
      ing[d].cfg.len_min = 64;
      ing[d].cfg.len_max = 1500;
      ing[d].cfg.gap_permille = 1000;
      ing[d].cfg.gap_max = 60;
    end
    wait_cycles(4000 + rng.range(0, 2000));

    for (int round = 0; round < 2; round++) begin
      @(negedge ctl.clk);
      if (round == 1) begin
        tb_log::info($sformatf("second reset %0d cycles after the first sync", cycle - fe.session_start[0][1]));
        if (cycle - fe.session_start[0][1] >= longint'(sync_guard))
          tb_log::error($sformatf("second reset came %0d cycles after the sync, not within the guard time of %0d",
                                  cycle - fe.session_start[0][1], sync_guard));
      end
      ctl.rst_n[1] = 0;
      ing[1].cfg.enabled = 0;
      reg_read(1, R_ID, data, 1);
      if (round == 1) begin
        reg_read(0, C_ING_DROP_ADMISSION, value);
        refused_at_reset = value;
        reg_read(0, C_ING_DROP_NO_DESC, value);
        refused_at_reset += value;
      end
      wait_cycles(rng.range(4, 40));
      @(negedge ctl.clk);
      ctl.rst_n[1] = 1;
      first_access_after_core_reset(1);
      read_reset_figures(1);
      if (round == 1) begin
        sb.strict_tally = 1;
        sb.strict_from[0][0] = cycle;
        sb.strict_from[1][0] = cycle;
        sb.strict_from[1][1] = cycle;
        sessions_seen = fe.sessions[0][1];

        // Device 1 learns of the reset at the Sync request and answers at
        // once, so its packets toward device 2 count from its ack on
        fork
          begin
            while (fe.sessions[0][1] == sessions_seen) @(posedge ctl.clk);
            sb.strict_from[0][1] = cycle;
            reg_read(0, C_BUF_PKT_FLUSHED, flushed_at_sync);
          end
        join_none
      end
      configure_device(1);
      wait_synced();
      traffic(1, -1, 1, 1);
      ing[1].cfg.len_mode = LEN_RANGE;
      ing[1].cfg.len_min = 64;
      ing[1].cfg.len_max = 1500;
      ing[1].cfg.gap_permille = 1000;
      ing[1].cfg.gap_max = 60;
      if (round == 0) wait_cycles(rng.range(200, sync_guard / 2));
    end

    if (fe.sessions[0][1] == sessions_seen)
      tb_log::error("device 2 synchronized after its second reset without a new session (same epochs)");
    wait_cycles(8000);
    for (int d = 0; d < TB_DEVS; d++) ing[d].cfg.remaining = 0;
    wait_drivers_idle();
    drain();
    end_of_test();
    // A packet that device 1 accepts after the full sync may still go with
    // its VOQ when the peer-reset pass flushes it, so flushes since the sync
    // count with the refusals
    for (int d = 0; d < TB_DEVS; d++) begin
      longint refused;
      longint flushed;
      refused = cnt(d, C_ING_DROP_ADMISSION) + cnt(d, C_ING_DROP_NO_DESC) - (d == 0 ? refused_at_reset : 0);
      flushed = d == 0 ? cnt(d, C_BUF_PKT_FLUSHED) - flushed_at_sync : 0;
      tb_log::info($sformatf("device %0d: %0d packets missing after the second reset, %0d refused at admission and %0d flushed since",
                             dev_id[d], sb.strict_missed_from[d], refused, flushed));
      if (sb.strict_missed_from[d] > refused + flushed)
        tb_log::error($sformatf("device %0d: %0d packets admitted after the second reset were not delivered (%0d missing, %0d refused at admission, %0d flushed)",
                                dev_id[d], sb.strict_missed_from[d] - refused - flushed, sb.strict_missed_from[d], refused,
                                flushed));
    end
  endtask
endclass
