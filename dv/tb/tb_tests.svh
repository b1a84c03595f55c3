// =============================================================================
// tb_tests.svh : top-level tests
// =============================================================================

class tb_test extends tb_env;
  int scale = 100;   // percent of the default packet counts

  function new(virtual tb_ctl_if ctl_if, virtual tb_apb_if apb0, virtual tb_apb_if apb1);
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
    pkm_dpi_init(16, 0, 1);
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
      default:           tb_log::error($sformatf("unknown test %s", name));
    endcase
    tb_log::finish();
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
    unlisted = '{'h000C, 'h004C, 'h0204, 'h0310, 'h0408, 'h0FFC, 'h1018, 'h2000, 'hFFFC};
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
      tbl_write(0, TBL_VOQ_MIN, entry, rng.range(0, 64));
      tbl_read(0, TBL_VOQ_MIN, entry, data);
      entry = rng.range(0, int'(TB_BUILD.mc_groups) - 1);
      tbl_write(0, TBL_MC_GROUP, entry, int'(rng.u32()) & 'h07FF_03FF);
      tbl_read(0, TBL_MC_GROUP, entry, data);
      entry = rng.range(0, int'(TB_BUILD.mc_members) - 1);
      tbl_write(0, TBL_MC_MEMBER, entry, int'(rng.u32()));
      tbl_read(0, TBL_MC_MEMBER, entry, data);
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
  // port runs. At most 18 packets already chosen may start on it, the other
  // port keeps flowing, and nothing overflows.
  task test_xoff_hold();
    longint delivered_before;
    int held;
    bring_up(4, 300);
    backpressure(1000, 0, 0);
    held = ports[0];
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
    end_of_test();
  endtask

  // One device loses every link with cells queued toward it. The cells are
  // counted as FTX_NO_ROUTE or FTX_LINK_DOWN, and the traffic that does not
  // need the links keeps flowing.
  task test_link_loss_all();
    longint delivered_before[TB_DEVS];
    int outage;
    faults = 1;
    fe.allow_unroutable = 1;
    bring_up(6, 600);
    backpressure(900, 0, 0);
    for (int d = 0; d < TB_DEVS; d++) traffic(d, -1, 1, 1);
    wait_cycles(4000);
    outage = 6000;
    for (int l = 0; l < TB_LINKS; l++) begin
      fe.fail_link(1, l, outage);
      link_bounced[1][l] = 1;
    end
    wait_cycles(400);
    for (int d = 0; d < TB_DEVS; d++) delivered_before[d] = sb.delivered[d];
    wait_cycles(outage - 1000);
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
      if (discarded == 0)
        tb_log::error("device 2 lost every link with cells queued but counted none as FTX_NO_ROUTE or FTX_LINK_DOWN");
    end
  endtask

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
  // the reset one synchronizes again, and traffic resumes both ways.
  task test_reset_core_one();
    int data;
    bring_up(8, 300);
    backpressure(800, 3, 2);
    for (int d = 0; d < TB_DEVS; d++) traffic(d, -1, 1, 1);
    wait_cycles(5000 + rng.range(0, 2000));

    @(negedge ctl.clk);
    ctl.rst_n[1] = 0;
    ing[1].cfg.enabled = 0;
    reg_read(1, R_ID, data, 1);
    wait_cycles(rng.range(4, 40));
    @(negedge ctl.clk);
    ctl.rst_n[1] = 1;
    first_access_after_core_reset(1);
    read_reset_figures(1);
    configure_device(1);
    wait_synced();
    traffic(1, -1, 1, 1);
    wait_cycles(8000);
    for (int d = 0; d < TB_DEVS; d++) ing[d].cfg.remaining = 0;
    wait_drivers_idle();
    drain();
    end_of_test();
  endtask
endclass
