// =============================================================================
// tb_tests_features.svh : multicast, guaranteed-flow and corner-case tests
// =============================================================================

localparam int R_SETUP_TIMEOUT      = 'h0038;
localparam int R_ALPHA              = 'h0048;
localparam int R_MC_PAGE_LIMIT      = 'h0080;
localparam int R_MC_DESC_LIMIT      = 'h00A0;
localparam int C_CTL_PROTOCOL_ERROR = 'h10C4;

class tb_features extends tb_test;
  localparam int FT_THRESHOLD = 65536;   // pause threshold that lets a port take a few credits

  int mc_next_base[TB_DEVS];

  function new(virtual tb_ctl_if #(.DEVS(TB_DEVS)) ctl_if, virtual tb_apb_if apb0, virtual tb_apb_if apb1);
    super.new(ctl_if, apb0, apb1);
    for (int d = 0; d < TB_DEVS; d++) mc_next_base[d] = 0;
  endfunction

  virtual task run_feature(string name, output bit found);
    found = 1;
    case (name)
      "mc_mix":          test_mc_mix();
      "mc_xoff":         test_mc_xoff();
      "mc_rewrite":      test_mc_rewrite();
      "mc_flush":        test_mc_flush();
      "setup_basic":     test_setup_basic();
      "setup_lost":      test_setup_lost();
      "setup_cex":       test_setup_cex();
      "rsv_jumbo":       test_rsv_jumbo();
      "peer_reset_mix":  test_peer_reset_mix();
      "seq_wrap":        test_seq_wrap();
      "link_fail_one":   test_link_fail_one();
      default:           found = 0;
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  // Member list written to free entries first, then the group entry in one
  // write, so a packet never sees a list that is half written
  task mc_group(int d, int group, int members[$], output int entry);
    int base;
    base = mc_next_base[d];
    foreach (members[i]) tbl_write(d, TBL_MC_MEMBER, base + i, members[i]);
    mc_next_base[d] = base + members.size();
    entry = (members.size() << 16) | base;
    tbl_write(d, TBL_MC_GROUP, group, entry);
  endtask

  task mc_limits(int d, int pages, int descs);
    for (int c = 0; c < 8; c++) begin
      reg_write(d, R_MC_PAGE_LIMIT + 4 * c, pages);
      reg_write(d, R_MC_DESC_LIMIT + 4 * c, descs);
    end
  endtask

  // VOQ ports of device d toward egress ports of device e
  function void member_ports(int d, int e, int egress_ports[$], ref int members[$]);
    foreach (egress_ports[i]) members.push_back(voq_port_of[d][sysport(e, egress_ports[i])]);
  endfunction

  task open_thresholds();
    for (int d = 0; d < TB_DEVS; d++)
      foreach (ports[i]) reg_write(d, R_PAUSE_THRESHOLD + 4 * ports[i], FT_THRESHOLD);
  endtask

  task check_protocol_errors();
    for (int d = 0; d < TB_DEVS; d++) begin
      int data;
      reg_read(d, C_CTL_PROTOCOL_ERROR, data);
      if (data != 0) tb_log::error($sformatf("device %0d CTL_PROTOCOL_ERROR is %0d", dev_id[d], data));
    end
  endtask

  // Packets refused at admission or for descriptors so far
  task refusals(int d, output int n);
    int admission;
    int no_desc;
    reg_read(d, C_ING_DROP_ADMISSION, admission);
    reg_read(d, C_ING_DROP_NO_DESC, no_desc);
    n = admission + no_desc;
  endtask

  function longint msgs(int from, int to, int kind);
    return fe.msg_count[from][to][kind];
  endfunction

  // ---------------------------------------------------------------------------
  // Multicast
  // ---------------------------------------------------------------------------

  // Random unicast and multicast from both devices. Groups run from one
  // member to every destination port of the system, with members on the own
  // device (loopback) and on the peer, and one group is empty.
  task test_mc_mix();
    int sizes[];
    int groups[TB_DEVS][$];
    bring_up(16, 400);
    backpressure(800, 3, 2);
    open_thresholds();
    sizes = '{1, 2, 3, 5, 8, 13, 24, 32};
    for (int d = 0; d < TB_DEVS; d++) begin
      int dests[$];
      int entry;
      mc_limits(d, 600, 900);
      for (int e = 0; e < TB_DEVS; e++) foreach (ports[i]) dests.push_back(voq_port_of[d][sysport(e, ports[i])]);
      foreach (sizes[k]) begin
        int members[$];
        int pool[$];
        int group;
        pool = dests;
        pool.shuffle();
        for (int i = 0; i < sizes[k]; i++) members.push_back(pool[i]);
        group = 16 * k + rng.range(0, 15);
        mc_group(d, group, members, entry);
        groups[d].push_back(group);
      end
      groups[d].push_back(200);
      tbl_write(d, TBL_MC_GROUP, 200, 0);
    end
    for (int d = 0; d < TB_DEVS; d++) begin
      traffic(d, scaled(220), 1, 1);
      ing[d].cfg.mc_groups = groups[d];
      ing[d].cfg.mc_permille = 300;
      ing[d].cfg.len_mode = LEN_RANGE;
      ing[d].cfg.len_min = 1;
      ing[d].cfg.len_max = 2500;
      for (int k = 0; k < 3; k++) ing[d].push_mc(groups[d][sizes.size() - 1], k, 3, TB_MAX_PKT);
    end
    wait_drivers_idle();
    drain();
    end_of_test();
    check_protocol_errors();
  endtask

  // Design review O4: a multicast group with a member port held in xoff
  // takes descriptors for every packet, and unicast must keep flowing.
  // Device 1 sends multicast to a group holding every port of device 2 and
  // two of its own, and unicast to device 2, while one member port of
  // device 2 is in xoff for 9,000 cycles. Unicast delivered in a window of
  // the hold must be at least half of that in a window before it.
  task test_mc_xoff();
    int members[$];
    int dest_ports[$];
    int entry;
    int held;
    int group;
    longint mark;
    longint rate_open;
    longint rate_held;
    bring_up(8, 300);
    backpressure(1000, 0, 0);
    open_thresholds();
    held = ports[0];
    group = 37;
    member_ports(0, 1, ports, members);
    dest_ports.push_back(ports[1]);
    dest_ports.push_back(ports[2]);
    member_ports(0, 0, dest_ports, members);
    mc_limits(0, 200, 400);
    mc_group(0, group, members, entry);

    begin
      traffic_cfg cfg;
      cfg = ing[0].cfg;
      cfg.dests.delete();
      for (int i = 1; i < ports.size(); i++) cfg.dests.push_back(sysport(1, ports[i]));
      cfg.mc_groups.push_back(group);
      cfg.mc_permille = 400;
      cfg.tc_min = 1;
      cfg.tc_max = 4;
      cfg.len_mode = LEN_RANGE;
      cfg.len_min = 64;
      cfg.len_max = 1500;
      cfg.gap_permille = 1000;
      cfg.gap_max = 24;
      cfg.remaining = -1;
      cfg.enabled = 1;
    end
    wait_cycles(3000);
    mark = sb.uc_delivered[1];
    wait_cycles(4000);
    rate_open = sb.uc_delivered[1] - mark;

    egr[1].hold_xoff(held, 9000, cycle);
    wait_cycles(3000);
    mark = sb.uc_delivered[1];
    wait_cycles(4000);
    rate_held = sb.uc_delivered[1] - mark;
    tb_log::info($sformatf("O4: %0d unicast packets delivered at device 2 in 4,000 cycles before port %0d went into xoff, %0d while it was held",
                           rate_open, held, rate_held));
    if (rate_open == 0 || rate_held * 2 < rate_open)
      tb_log::error($sformatf("unicast fell from %0d to %0d packets per 4,000 cycles while multicast member port %0d was in xoff",
                              rate_open, rate_held, held));
    wait_cycles(2500);
    ing[0].cfg.remaining = 0;
    wait_drivers_idle();
    drain();
    end_of_test();
    check_protocol_errors();
  endtask

  // A group rewritten under traffic. The new list goes to free member
  // entries and the group entry changes in one write. Each packet must reach
  // every member of the old list or every member of the new one, packets
  // taken after the write completes the new one, and the change happens once
  // in packet order. First with the member count kept, then with it changed.
  task test_mc_rewrite();
    int group;
    int entries[3];
    int lists[3][$];
    int phase_uids[2][$];
    int refused[2];
    int pool[$];
    int sizes[3];
    bring_up(8, 300);
    backpressure(1000, 0, 0);
    open_thresholds();
    group = 91;
    mc_limits(0, 600, 900);

    // Class 5 may take all the free pages, so the packets around the write
    // are admitted and reach one of the lists
    reg_write(0, R_ALPHA, 'h2202_2222);
    for (int e = 0; e < TB_DEVS; e++) foreach (ports[i]) pool.push_back(voq_port_of[0][sysport(e, ports[i])]);
    pool.shuffle();
    sizes = '{3, 3, 6};
    begin
      int k;
      k = 0;
      for (int v = 0; v < 3; v++)
        for (int i = 0; i < sizes[v]; i++) begin
          lists[v].push_back(pool[k]);
          k++;
        end
    end
    mc_group(0, group, lists[0], entries[0]);

    // Background unicast both ways, multicast from one source port and class
    for (int d = 0; d < TB_DEVS; d++) begin
      traffic(d, -1, 1, 1);
      ing[d].cfg.tc_min = 0;
      ing[d].cfg.tc_max = 1;
      ing[d].cfg.len_mode = LEN_RANGE;
      ing[d].cfg.len_min = 64;
      ing[d].cfg.len_max = 600;
      ing[d].cfg.gap_permille = 1000;
      ing[d].cfg.gap_max = 60;
    end
    wait_cycles(2000);

    for (int phase = 0; phase < 2; phase++) begin
      int from;
      int to;
      int next_entry;
      from = phase;
      to = phase + 1;
      for (int i = 0; i < 8; i++) ing[0].push_mc(group, 5, 9, rng.range(64, 3000));
      wait_cycles(1500);

      // The window opens well before the write, because a packet taken
      // before it may still be replicated after it
      refusals(0, refused[phase]);
      sb.alt_src = 0;
      sb.alt_group = group;
      sb.alt_entry[0] = entries[from];
      foreach (lists[to][i]) tbl_write(0, TBL_MC_MEMBER, mc_next_base[0] + i, lists[to][i]);
      next_entry = (lists[to].size() << 16) | mc_next_base[0];
      mc_next_base[0] += lists[to].size();
      sb.alt_entry[1] = next_entry;
      sb.alt_window = 1;
      fork
        begin
          for (int i = 0; i < 30; i++) begin
            ing[0].push_mc(group, 5, 9, rng.range(64, 3000));
            wait_cycles(rng.range(30, 120));
          end
        end
        begin
          wait_cycles(1500);
          tbl_write(0, TBL_MC_GROUP, group, next_entry);
          entries[to] = next_entry;
          tb_log::info($sformatf("group %0d rewritten from %0d to %0d members at cycle %0d", group, sizes[from], sizes[to],
                                 cycle));

          // A packet whose first beat came before the write may end after it
          wait_cycles(200);
          sb.alt_window = 0;
        end
      join
      for (int i = 0; i < 8; i++) ing[0].push_mc(group, 5, 9, rng.range(64, 3000));
      phase_uids[phase] = sb.alt_uids;
      sb.alt_uids.delete();
      while (ing[0].directed.size() != 0) wait_cycles(16);
      wait_cycles(200);
      begin
        int now_refused;
        refusals(0, now_refused);
        refused[phase] = now_refused - refused[phase];
      end
      wait_cycles(3000);
    end
    for (int d = 0; d < TB_DEVS; d++) ing[d].cfg.remaining = 0;
    wait_drivers_idle();
    drain();
    end_of_test();
    check_protocol_errors();

    // Packets of the window that reached no member were refused at admission
    for (int phase = 0; phase < 2; phase++) begin
      int old_list;
      int new_list;
      int neither;
      sb.alt_uids = phase_uids[phase];
      sb.check_alt(old_list, new_list, neither);
      tb_log::info($sformatf("rewrite %0d (%0d to %0d members): %0d packets of the window to the old list, %0d to the new, %0d to neither",
                             phase, sizes[phase], sizes[phase + 1], old_list, new_list, neither));
      if (neither > refused[phase])
        tb_log::error($sformatf("%0d packets of rewrite %0d reached no member, and device 1 refused %0d at admission meanwhile",
                                neither, phase, refused[phase]));
    end
  endtask

  // A member VOQ flushed while the other replicas of the same pages wait.
  // Two member ports of device 2 are held in xoff, multicast piles up on
  // both VOQs at device 1, and one of them is flushed. The flushed replicas
  // are counted, every other replica of those packets arrives intact once
  // the second port resumes, and every page comes back.
  task test_mc_flush();
    int members[$];
    int others[$];
    int entry;
    int group;
    int flushed_port;
    int kept_port;
    int voq;
    longint missing;
    longint flushed;
    longint refused;
    flushes = 1;
    bring_up(8, 300);
    backpressure(1000, 0, 0);
    open_thresholds();
    group = 12;
    flushed_port = ports[0];
    kept_port = ports[1];
    others.push_back(flushed_port);
    others.push_back(kept_port);
    others.push_back(ports[2]);
    member_ports(0, 1, others, members);
    others.delete();
    others.push_back(ports[3]);
    member_ports(0, 0, others, members);
    mc_limits(0, 300, 500);
    mc_group(0, group, members, entry);
    traffic(1, -1, 1, 1);
    ing[1].cfg.len_mode = LEN_RANGE;
    ing[1].cfg.len_min = 64;
    ing[1].cfg.len_max = 1500;
    ing[1].cfg.gap_permille = 1000;
    ing[1].cfg.gap_max = 40;

    egr[1].hold_xoff(flushed_port, 12000, cycle);
    egr[1].hold_xoff(kept_port, 12000, cycle);
    for (int i = 0; i < 60; i++) ing[0].push_mc(group, 3, 4, rng.range(64, 2000));
    while (!ing[0].idle()) wait_cycles(32);
    wait_cycles(3000);
    voq = (voq_port_of[0][sysport(1, flushed_port)] << 3) | 3;
    reg_write(0, R_FLUSH, voq);
    wait_cycles(3000);
    for (int i = 0; i < 20; i++) ing[0].push_mc(group, 3, 4, rng.range(64, 2000));
    wait_cycles(3000);
    egr[1].release_xoff();
    ing[1].cfg.remaining = 0;
    wait_drivers_idle();
    drain();
    end_of_test();
    check_protocol_errors();

    flushed = cnt(0, C_BUF_PKT_FLUSHED);
    refused = cnt(0, C_ING_DROP_ADMISSION) + cnt(0, C_ING_DROP_NO_DESC);
    missing = sb.missed_off_wire[0].exists(voq) ? sb.missed_off_wire[0][voq] : 0;
    tb_log::info($sformatf("mc flush: BUF_PKT_FLUSHED %0d, %0d replicas of the flushed VOQ missing, %0d packets refused",
                           flushed, missing, refused));
    if (flushed == 0) tb_log::error("a member VOQ holding replicas was flushed and BUF_PKT_FLUSHED is zero");
    if (missing < flushed || missing > flushed + refused)
      tb_log::error($sformatf("%0d replicas of the flushed VOQ are missing with BUF_PKT_FLUSHED %0d and %0d refused",
                              missing, flushed, refused));
    foreach (sb.mc_missed[uid]) begin
      if (!sb.mc_seen.exists(uid)) continue;
      foreach (sb.mc_missed[uid][v])
        if (v != voq)
          tb_log::error($sformatf("packet %0d reached some members but not VOQ %0d, which was not flushed", uid, v));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Guaranteed flows
  // ---------------------------------------------------------------------------

  function int port_rate(int d, int port);
    return pkm_dpi_reg(d, R_PORT_RATE + 4 * port) & 'hFFFF;
  endfunction

  function int voq_of(int d, int e, int port, int tc);
    return (voq_port_of[d][sysport(e, port)] << 3) | tc;
  endfunction

  // A request whose answer must be the one given
  task expect_setup(int flow, int voq, int port, int rate, int min_pages, bit granted, string what);
    int status;
    setup_request(0, flow, voq, (port << 8) | dev_id[1], rate, min_pages, status);
    if (((status >> 31) & 1) == 0 || (status & 'h3F) != flow || ((status >> 8) & 1) != granted)
      tb_log::error($sformatf("%s: SETUP_STATUS %08h, expected flow %0d %s", what, status, flow,
                              granted ? "granted" : "not granted"));
  endtask

  task teardown(int flow);
    int status;
    setup_request(0, flow, 0, dev_id[1], 0, 0, status, 1);
    if (((status >> 8) & 1) != 0)
      tb_log::error($sformatf("teardown of flow %0d answered granted (SETUP_STATUS %08h)", flow, status));
  endtask

  // The destination holds no rate at a port when a flow of seven eighths
  // of the port rate is granted there. Every flow of the tests takes at
  // least a quarter.
  task expect_port_free(int flow, int port, string what);
    expect_setup(flow, voq_of(0, 1, port, 7), port, port_rate(1, port) * 7 / 8, 4, 1,
                 {what, ": the port must hold no reserved rate"});
    teardown(flow);
  endtask

  task setup_config();
    reg_write(0, R_SETUP_TIMEOUT, 4000);
    reg_write(1, R_SETUP_TIMEOUT, 4000);
  endtask

  // Accepted, refused at the buffer, refused at the rate, released
  task test_setup_basic();
    int port;
    int setups;
    int data;
    bring_up(4, 300);
    backpressure(1000, 0, 0);
    port = ports[1];

    expect_setup(0, voq_of(0, 1, port, 5), port, port_rate(1, port) / 4, 16, 1, "a quarter of an idle port");
    reg_read(0, R_IRQ_STATUS, data);
    if ((data & 1) == 0) tb_log::error($sformatf("IRQ_STATUS %02h after an answer, bit 0 clear", data));
    reg_write(0, R_IRQ_STATUS, 'h3);

    // A minimum beyond the buffer is refused at the source, with no Setup
    setups = fe.setup_msgs.size();
    expect_setup(1, voq_of(0, 1, port, 6), port, port_rate(1, port) / 4, 'h7FFF, 0, "a minimum beyond the buffer");
    wait_cycles(2000);
    if (fe.setup_msgs.size() != setups)
      tb_log::error("a request refused at the source for its buffer minimum sent a Setup");
    reg_read(0, R_IRQ_STATUS, data);
    if ((data & 3) != 3) tb_log::error($sformatf("IRQ_STATUS %02h after a refusal, bits 0 and 1 expected", data));
    reg_write(0, R_IRQ_STATUS, 'h3);

    // Rate: a quarter is held, so seven eighths does not fit
    expect_setup(2, voq_of(0, 1, port, 3), port, port_rate(1, port) * 7 / 8, 8, 0, "seven eighths beside a quarter");
    wait_cycles(6000);
    if (msgs(1, 0, MSG_REFUSE) == 0) tb_log::error("no Refuse was seen from the destination");
    if (msgs(0, 1, MSG_RELEASE) == 0) tb_log::error("the source closed a refused tag and sent no Release");
    if (msgs(1, 0, MSG_RELEASE_ACK) == 0) tb_log::error("no Release ack was seen");

    // Reserved traffic, then release and the whole rate is free again
    for (int k = 0; k < 6; k++) ing[0].push(sysport(1, port), 5, 2, 200 + 300 * k);
    wait_drivers_idle();
    wait_cycles(3000);
    teardown(0);
    wait_cycles(3000);
    expect_port_free(3, port, "after the release");
    reg_read(0, C_CTL_SETUP_REFUSED, data);
    if (data < 2) tb_log::error($sformatf("CTL_SETUP_REFUSED is %0d after two refusals", data));
    drain();
    end_of_test();
    check_protocol_errors();
  endtask

  // Setup, Accept, Release and Release ack cells dropped or delayed by the
  // fabric. The handshake retries through each loss and ends with the port
  // holding no rate.
  task test_setup_lost();
    int port;
    int data;
    faults = 1;
    bring_up(4, 300);
    backpressure(1000, 0, 0);
    setup_config();
    port = ports[2];

    // Lost Setup: the retry is accepted
    fe.drop_msg[0][MSG_SETUP] = 1;
    expect_setup(0, voq_of(0, 1, port, 4), port, port_rate(1, port) / 4, 8, 1, "Setup lost once");
    if (fe.msg_dropped[0][MSG_SETUP] != 1) tb_log::error("no Setup was dropped");

    // Lost Accept: the retried Setup finds the flow held and is accepted again
    fe.drop_msg[1][MSG_ACCEPT] = 1;
    expect_setup(1, voq_of(0, 1, port, 5), port, port_rate(1, port) / 4, 8, 1, "Accept lost once");
    if (fe.msg_dropped[1][MSG_ACCEPT] != 1) tb_log::error("no Accept was dropped");

    // Lost Release and lost Release ack: both are resent
    fe.drop_msg[0][MSG_RELEASE] = 1;
    teardown(0);
    fe.drop_msg[1][MSG_RELEASE_ACK] = 1;
    teardown(1);
    wait_cycles(8000);
    if (fe.msg_dropped[0][MSG_RELEASE] != 1 || fe.msg_dropped[1][MSG_RELEASE_ACK] != 1)
      tb_log::error("the Release or the Release ack was not dropped");
    expect_port_free(2, port, "after a lost Release and a lost Release ack");

    // Delayed Accept: Setup copies meet a held flow and are accepted again
    fe.hold_msg_cycles[1][MSG_ACCEPT] = 1500;
    fe.hold_msg_left[1][MSG_ACCEPT] = 1;
    expect_setup(3, voq_of(0, 1, port, 6), port, port_rate(1, port) / 2, 8, 1, "Accept delayed");
    teardown(3);
    wait_cycles(6000);
    expect_port_free(4, port, "after a delayed Accept");

    // Every Accept lost: the source times out and its first Release is
    // lost too (model case RULE_RELEASE_RETRY). The resent Release must
    // free the rate that the destination holds.
    fe.drop_msg[1][MSG_ACCEPT] = 1000;
    fe.drop_msg[0][MSG_RELEASE] = 1;
    expect_setup(5, voq_of(0, 1, port, 2), port, port_rate(1, port) / 2, 8, 0, "every Accept lost");
    reg_read(0, C_CTL_SETUP_TIMEOUT, data);
    if (data == 0) tb_log::error("every Accept was lost and CTL_SETUP_TIMEOUT is zero");
    wait_cycles(10000);
    fe.drop_msg[1][MSG_ACCEPT] = 0;
    if (fe.msg_dropped[0][MSG_RELEASE] != 2) tb_log::error("the Release after the setup timeout was not dropped");
    expect_port_free(6, port, "after a timeout with its first Release lost");
    drain();
    end_of_test();
    check_protocol_errors();
  endtask

  // The counterexamples of the setup model, each as a directed case at the
  // top level, each ending with a check that the port holds no rate
  task test_setup_cex();
    int port;
    int refuses;
    int accepts;
    int status;
    faults = 1;
    bring_up(4, 300);
    backpressure(1000, 0, 0);
    setup_config();
    port = ports[3];

    // RULE_FREE_TOMBSTONE: every Setup copy is held past the setup timeout,
    // so the Release overtakes them and the late copies must be refused
    fe.hold_msg_cycles[0][MSG_SETUP] = 1800;
    fe.hold_msg_left[0][MSG_SETUP] = 100;
    refuses = msgs(1, 0, MSG_REFUSE);
    reg_write(0, R_SETUP_TIMEOUT, 1200);
    expect_setup(0, voq_of(0, 1, port, 1), port, port_rate(1, port) / 2, 8, 0, "Setup overtaken by its Release");
    wait_cycles(4000);
    fe.hold_msg_left[0][MSG_SETUP] = 0;
    reg_write(0, R_SETUP_TIMEOUT, 4000);
    if (msgs(1, 0, MSG_REFUSE) == refuses) tb_log::error("late Setup copies behind their Release were not refused");
    wait_cycles(8000);
    expect_port_free(1, port, "RULE_FREE_TOMBSTONE");

    // RULE_REFUSE_RELEASE: the first copy of a Setup is refused while
    // another flow holds the rate, and that flow is torn down at once. A
    // retried copy is accepted, but its Accept is held back behind the
    // delayed Refuse, so the source closes on the Refuse. Its Release must
    // free the rate that the accepted copy took.
    reg_write(0, R_SETUP_TIMEOUT, 1600);
    expect_setup(2, voq_of(0, 1, port, 2), port, port_rate(1, port) * 3 / 4, 8, 1, "the flow that holds the rate");
    fe.hold_msg_cycles[1][MSG_REFUSE] = 1200;
    fe.hold_msg_left[1][MSG_REFUSE] = 1;
    fe.hold_msg_cycles[1][MSG_ACCEPT] = 2000;
    fe.hold_msg_left[1][MSG_ACCEPT] = 10;
    accepts = msgs(1, 0, MSG_ACCEPT);
    reg_write(0, R_SETUP_VOQ, voq_of(0, 1, port, 3));
    reg_write(0, R_SETUP_PEER, (port << 8) | dev_id[1]);
    reg_write(0, R_SETUP_RATE, port_rate(1, port) / 2);
    reg_write(0, R_SETUP_MIN, 8);
    reg_write(0, R_SETUP_CMD, 3);
    teardown(2);
    wait_for_answer(3, status);
    if (((status >> 8) & 1) != 0)
      tb_log::error($sformatf("flow 3 granted although its first answer was a Refuse (SETUP_STATUS %08h)", status));
    wait_cycles(4000);
    fe.hold_msg_left[1][MSG_ACCEPT] = 0;
    if (msgs(1, 0, MSG_ACCEPT) == accepts)
      tb_log::error("no Setup copy was accepted after the rate was freed, so the case was not reached");
    wait_cycles(6000);
    expect_port_free(4, port, "RULE_REFUSE_RELEASE");

    // RULE_HELD_TOMBSTONE and RULE_TOMBSTONE_GUARD: the first Setup copy is
    // held, a retry is accepted, the flow is torn down, and the held copy
    // arrives after the Release, once soon and once at the largest delay
    // the guard time allows (half of it)
    for (int round = 0; round < 2; round++) begin
      fe.hold_msg_cycles[0][MSG_SETUP] = round == 0 ? 1500 : 2040;
      fe.hold_msg_left[0][MSG_SETUP] = 1;
      refuses = msgs(1, 0, MSG_REFUSE);
      expect_setup(5 + round, voq_of(0, 1, port, 4), port, port_rate(1, port) / 2, 8, 1, "first Setup copy held");
      teardown(5 + round);
      wait_cycles(3000);
      if (msgs(1, 0, MSG_REFUSE) == refuses)
        tb_log::error($sformatf("a Setup copy that arrived after its Release was not refused (round %0d)", round));
      wait_cycles(8000);
      expect_port_free(7, port, round == 0 ? "RULE_HELD_TOMBSTONE" : "RULE_TOMBSTONE_GUARD");
    end

    // RULE_TAG_QUARANTINE: setup and teardown of one flow in quick
    // succession with delayed answers, so tags are reused while answers of
    // their last use may be on the way
    for (int round = 0; round < 10; round++) begin
      fe.hold_msg_cycles[1][MSG_ACCEPT] = 400 + 100 * round;
      fe.hold_msg_left[1][MSG_ACCEPT] = 1;
      fe.hold_msg_cycles[1][MSG_RELEASE_ACK] = 600;
      fe.hold_msg_left[1][MSG_RELEASE_ACK] = 1;
      expect_setup(8, voq_of(0, 1, port, 5), port, port_rate(1, port) / 4, 8, 1, "quick setup");
      teardown(8);
    end
    wait_cycles(12000);
    expect_port_free(9, port, "RULE_TAG_QUARANTINE");
    drain();
    end_of_test();
    check_protocol_errors();
  endtask

  task wait_for_answer(int flow, output int status);
    longint deadline;
    deadline = cycle + 40000;
    forever begin
      reg_read(0, R_SETUP_STATUS, status);
      if (((status >> 31) & 1) != 0 && (status & 'h3F) == flow) break;
      if (cycle > deadline) begin
        tb_log::error($sformatf("no answer to flow %0d within 40,000 cycles", flow));
        break;
      end
      wait_cycles(64);
    end
  endtask

  // Design review R4: two reserved flows just below their minimum take a
  // 9,216-byte packet each while the shared pool is exhausted. Each flow's
  // set-aside must carry the packet to its end.
  task test_rsv_jumbo();
    int flow_ports[2];
    int fill_port;
    int minimum;
    int data;
    longint refused_before;
    bring_up(6, 300);
    backpressure(1000, 0, 0);
    flow_ports[0] = ports[0];
    flow_ports[1] = ports[1];
    fill_port = ports[2];
    minimum = 80;
    for (int f = 0; f < 2; f++)
      expect_setup(f, voq_of(0, 1, flow_ports[f], 4), flow_ports[f], port_rate(1, flow_ports[f]) / 4, minimum, 1,
                   "reserved flow for the jumbo packets");

    // The flows' ports and the filler's port stop at device 2
    egr[1].hold_xoff(flow_ports[0], 30000, cycle);
    egr[1].hold_xoff(flow_ports[1], 30000, cycle);
    egr[1].hold_xoff(fill_port, 30000, cycle);
    egr[1].hold_xoff(ports[3], 30000, cycle);
    wait_cycles(200);

    // Two jumbo packets on each flow put its page count at 72 of 80
    for (int k = 0; k < 2; k++)
      for (int f = 0; f < 2; f++) ing[0].push(sysport(1, flow_ports[f]), 4, 30 + f, TB_MAX_PKT);
    wait_drivers_idle();

    // Filler on seven classes of two ports until admission refuses. An
    // exponent of zero lets one VOQ take the whole shared pool.
    reg_write(0, R_ALPHA, 0);
    reg_read(0, C_ING_DROP_ADMISSION, data);
    refused_before = data;
    for (int k = 0; k < 6; k++)
      for (int tc = 0; tc < 8; tc++)
        if (tc != 4) begin
          ing[0].push(sysport(1, fill_port), tc, 1, TB_MAX_PKT);
          ing[0].push(sysport(1, ports[3]), tc, 1, TB_MAX_PKT);
        end
    wait_drivers_idle();
    reg_read(0, C_ING_DROP_ADMISSION, data);
    if (data == refused_before) tb_log::error("the filler traffic never exhausted the shared pool");
    reg_read(0, R_FREE_PAGES, data);
    tb_log::info($sformatf("R4: %0d free pages, set-asides included, once admission refuses filler packets", data));

    // Each flow is below its minimum, so its next jumbo packet is admitted
    for (int f = 0; f < 2; f++) ing[0].push(sysport(1, flow_ports[f]), 4, 30 + f, TB_MAX_PKT);
    wait_drivers_idle();
    wait_cycles(2000);
    egr[1].release_xoff();
    drain();
    for (int f = 0; f < 2; f++) begin
      int key;
      key = scoreboard::flow_key(sysport(0, 30 + f), dev_id[1], flow_ports[f], 4);
      if (!sb.flow_delivered.exists(key) || sb.flow_delivered[key] < 3)
        tb_log::error($sformatf("reserved flow %0d delivered %0d of its 3 jumbo packets", f,
                                sb.flow_delivered.exists(key) ? sb.flow_delivered[key] : 0));
    end
    for (int f = 0; f < 2; f++) teardown(f);
    end_of_test();
    check_protocol_errors();
  endtask

  // ---------------------------------------------------------------------------
  // Peer reset
  // ---------------------------------------------------------------------------

  // Device 2 is reset under traffic while device 1 holds a reserved flow
  // toward it, sends multicast to groups with members on both devices and
  // holds credits from it. After Sync the flow is closed at the source, a
  // new reservation fits the whole port, and traffic resumes both ways.
  task test_peer_reset_mix();
    longint base_longest;
    int status;
    int groups[TB_DEVS][$];
    int port;
    bring_up(8, 300);
    backpressure(900, 2, 1);
    open_thresholds();
    port = ports[1];
    expect_setup(0, voq_of(0, 1, port, 5), port, port_rate(1, port) / 4, 16, 1, "reserved flow before the reset");
    for (int d = 0; d < TB_DEVS; d++) begin
      int entry;
      int members[$];
      int pool[$];
      mc_limits(d, 300, 500);
      for (int e = 0; e < TB_DEVS; e++) foreach (ports[i]) pool.push_back(voq_port_of[d][sysport(e, ports[i])]);
      pool.shuffle();
      for (int i = 0; i < 6; i++) members.push_back(pool[i]);
      mc_group(d, 50 + d, members, entry);
      groups[d].push_back(50 + d);
    end
    for (int d = 0; d < TB_DEVS; d++) begin
      traffic(d, -1, 1, 1);
      ing[d].cfg.mc_groups = groups[d];
      ing[d].cfg.mc_permille = 250;
      ing[d].cfg.len_mode = LEN_RANGE;
      ing[d].cfg.len_min = 1;
      ing[d].cfg.len_max = 3000;
    end
    for (int k = 0; k < 10; k++) ing[0].push(sysport(1, port), 5, 6, 500 + 100 * k);
    watch_start(0, PROGRESS_STEP);
    wait_cycles(5000 + rng.range(0, 1000));
    base_longest = watch_longest;

    @(negedge ctl.clk);
    ctl.rst_n[1] = 0;
    ing[1].cfg.enabled = 0;
    watch_start(0, PROGRESS_STEP);
    wait_cycles(rng.range(4, 40));
    @(negedge ctl.clk);
    ctl.rst_n[1] = 1;
    first_access_after_core_reset(1);
    read_reset_figures(1);
    mc_next_base[1] = 0;
    configure_device(1);
    open_thresholds();
    mc_limits(1, 300, 500);
    wait_synced();

    // The reserved flow toward the reset device is closed at the source
    reg_read(0, R_SETUP_STATUS, status);
    if ((status & 'h3F) == 0 && ((status >> 8) & 1) != 0)
      tb_log::error($sformatf("reserved flow 0 still reported granted after its destination reset (SETUP_STATUS %08h)",
                              status));
    begin
      int entry;
      int members[$];
      for (int i = 0; i < 4; i++) members.push_back(voq_port_of[1][sysport(i % 2, ports[i])]);
      mc_group(1, 51, members, entry);
    end
    traffic(1, -1, 1, 1);
    ing[1].cfg.mc_groups = groups[1];
    ing[1].cfg.mc_permille = 250;
    ing[1].cfg.len_mode = LEN_RANGE;
    ing[1].cfg.len_min = 1;
    ing[1].cfg.len_max = 3000;
    wait_cycles(6000);
    if (cycle < fe.session_start[0][1] + PEER_PASS_CYCLES + 2000)
      wait_cycles(int'(fe.session_start[0][1] + PEER_PASS_CYCLES + 2000 - cycle));
    check_progress(0, base_longest, "device 2's reset");
    for (int d = 0; d < TB_DEVS; d++) ing[d].cfg.remaining = 0;
    wait_drivers_idle();
    drain();

    // With the buffer empty again a minimum always fits at the source
    expect_port_free(1, port, "after the destination's reset");
    end_of_test();
    check_protocol_errors();
  endtask

  // ---------------------------------------------------------------------------
  // Corner cases
  // ---------------------------------------------------------------------------

  // Sequence wrap inside a full reorder window: one context from device 1
  // to device 2 carries over 2^14 cells. Shortly before the wrap one cell is
  // lost on the wire, so the receiver holds every later cell across the
  // wrap until the loss timeout, with the largest skew between links.
  task test_seq_wrap();
    ctx_stream st;
    int tc;
    int dropped;
    faults = 1;
    bring_up(8, 600);
    backpressure(1000, 0, 0);
    open_thresholds();
    tc = 3;
    begin
      traffic_cfg cfg;
      cfg = ing[0].cfg;
      cfg.dests.delete();
      foreach (ports[i]) cfg.dests.push_back(sysport(1, ports[i]));
      cfg.tc_min = tc;
      cfg.tc_max = tc;
      cfg.len_mode = LEN_RANGE;
      cfg.len_min = 1;
      cfg.len_max = 400;
      cfg.gap_permille = 0;
      cfg.bubble_permille = 0;
      cfg.remaining = -1;
      cfg.enabled = 1;
    end
    st = fe.stream_of(dev_id[0], dev_id[1], tc);
    dropped = 0;
    while (st.st_cells < 17000 && cycle < 400000) begin
      wait_cycles(16);
      if (!dropped && st.next_seq >= (1 << 14) - 120) begin
        fe.ep[0][1].drop_rx_data += 1;
        dropped = 1;
        tb_log::info($sformatf("cell dropped near sequence %0d at cycle %0d", st.next_seq, cycle));
      end
    end
    tb_log::info($sformatf("context 1->2 tc %0d: %0d cells, next sequence %0d", tc, st.st_cells, st.next_seq));
    if (st.st_cells < 17000) tb_log::error($sformatf("only %0d cells in the context, the sequence did not wrap", st.st_cells));
    if (!dropped) tb_log::error("no cell was dropped before the wrap");
    ing[0].cfg.remaining = 0;
    wait_drivers_idle();
    sweep();
    drain();
    end_of_test();
    if (loss_drops(1) == 0) tb_log::error("a cell lost before the wrap caused no loss-timeout drop");
    check_protocol_errors();
  endtask

  // One link fails with cells in flight in both directions and returns.
  // Cells lost with it are counted, every other packet arrives, and the
  // link carries its share once it is back.
  task test_link_fail_one();
    longint start_cells;
    longint total;
    longint lost_before;
    faults = 1;
    bring_up(6, 500);
    backpressure(1000, 0, 0);
    open_thresholds();
    for (int d = 0; d < TB_DEVS; d++) begin
      traffic(d, -1, 1, 1);
      ing[d].cfg.len_mode = LEN_RANGE;
      ing[d].cfg.len_min = 64;
      ing[d].cfg.len_max = 3000;
      ing[d].cfg.gap_permille = 0;
    end
    wait_cycles(4000);
    lost_before = fe.late_for_down + fe.discarded_down;
    fe.fail_link(1, 2, 3000);
    link_bounced[1][2] = 1;
    wait_cycles(6000);
    if (fe.late_for_down + fe.discarded_down == lost_before)
      tb_log::error("link 2 of device 2 failed with no cell in flight on it");
    start_cells = fe.ep[1][2].st_tx_cells[FT_DATA];
    total = 0;
    for (int l = 0; l < TB_LINKS; l++) total -= fe.ep[1][l].st_tx_cells[FT_DATA];
    wait_cycles(4000);
    for (int l = 0; l < TB_LINKS; l++) total += fe.ep[1][l].st_tx_cells[FT_DATA];
    tb_log::info($sformatf("link 2 of device 2 carried %0d of %0d data cells toward it after its return",
                           fe.ep[1][2].st_tx_cells[FT_DATA] - start_cells, total));
    if (total == 0 || (fe.ep[1][2].st_tx_cells[FT_DATA] - start_cells) * 100 < total * 15)
      tb_log::error("the failed link did not take its share of the traffic after it returned");
    for (int d = 0; d < TB_DEVS; d++) ing[d].cfg.remaining = 0;
    wait_drivers_idle();
    sweep();
    drain();
    end_of_test();
    check_protocol_errors();
  endtask
endclass
