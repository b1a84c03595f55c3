// =============================================================================
// tb_tests_credit.svh : credit count and credit accounting tests
// =============================================================================

class tb_credit extends tb_loss;
  localparam int VS_COUNT         = 7;
  localparam int WRAP_CLASS       = 5;
  localparam int WRAP_SRC_PORT    = 3;
  localparam int WRAP_PAST        = 1024;    // credits issued past the count wrap
  localparam int WRAP_STEP        = 4000;    // cycles per progress window
  localparam int WRAP_RATE_PCT    = 85;      // egress rate after the wrap against before
  localparam int WRAP_LIMIT       = 200000;  // cycles to reach the wrap
  localparam int FLUSH_CLASS      = 3;
  localparam int FLUSH_SRC_PORT   = 7;
  localparam int FLUSH_ROUNDS     = 24;
  localparam int FLUSH_PACKETS    = 30;      // packets queued on the flushed VOQ per round
  localparam int FLUSH_RATE       = 'h0600;  // 6 bytes per cycle, a credit every 341 cycles
  localparam int FLUSH_SETTLE     = 1000;    // cycles from the flush pair to the progress window
  localparam int FLUSH_WINDOW     = 2000;
  localparam int FLUSH_BG_GBPS    = 300;
  localparam int FLUSH_BG_CLASSES = 4;

  bit trickle_on;

  function new(virtual tb_ctl_if #(.DEVS(TB_DEVS)) ctl_if, virtual tb_apb_if apb0, virtual tb_apb_if apb1);
    super.new(ctl_if, apb0, apb1);
  endfunction

  virtual task run_feature(string name, output bit found);
    found = 1;
    case (name)
      "credit_wrap": test_credit_wrap();
      "flush_twice": test_flush_twice();
      default:       super.run_feature(name, found);
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  task credits_issued(int d, output longint issued);
    int data;
    reg_read(d, C_SCHED_CREDIT_ISSUED, data);
    issued = longint'(unsigned'(data));
  endtask

  // A VOQ sends while its balance is positive, so the balance never falls
  // below minus the cost of one largest packet
  task check_voq_balance(int d, int voq, string when, output longint balance, output longint count);
    longint raw;
    voq_state(d, voq, VS_BALANCE, raw);
    balance = signed_balance(raw);
    voq_state(d, voq, VS_COUNT, count);
    if (balance < -longint'(TB_MAX_PKT + 255))
      tb_log::error($sformatf("device %0d VOQ %0d holds a balance of %0d bytes (count %0d) %s", dev_id[d], voq, balance,
                              count, when));
  endtask

  // ---------------------------------------------------------------------------
  // Credit count wrap
  // ---------------------------------------------------------------------------

  // One VOQ of device 1 toward its own port, fed with largest packets at
  // 400 Gb/s, is carried past 4,096 credits, so the scheduler's count for it
  // wraps to zero. Every window after the wrap must see credit issued and
  // the port deliver at the rate it had before. The port rate is raised to
  // its highest value so that credit never paces the loop.
  task test_credit_wrap();
    int port;
    int voq;
    int dests[$];
    longint issued;
    longint last_issued;
    longint bytes;
    longint last_bytes;
    longint rate_bytes;
    longint rate_cycles;
    longint deadline;
    longint balance;
    longint count;
    longint credited;
    int windows_after;

    perf_bring_up(4);
    port = ports[0];
    voq = (voq_port_of[0][sysport(0, port)] << 3) | WRAP_CLASS;
    reg_write(0, R_PORT_RATE + 4 * port, 'hFFFF);
    dests.push_back(sysport(0, port));
    paced(0, TARGET_GBPS, dests, WRAP_CLASS, TB_MAX_PKT);
    ing[0].cfg.src_port_min = WRAP_SRC_PORT;
    ing[0].cfg.src_port_max = WRAP_SRC_PORT;
    sb.strict_from[0][0] = cycle;
    arm_watchdog();

    // Up to the wrap
    rate_bytes = 0;
    rate_cycles = 0;
    issued = 0;
    last_issued = 0;
    last_bytes = egr[0].st_port_bytes[port];
    deadline = cycle + WRAP_LIMIT;
    while (issued < TB_COUNT_MOD && cycle < deadline) begin
      wait_cycles(WRAP_STEP);
      credits_issued(0, issued);
      bytes = egr[0].st_port_bytes[port];
      check_voq_balance(0, voq, "before the count wrap", balance, count);
      tb_log::note($sformatf("wrap: %0d credits issued, %0d bytes in %0d cycles, balance %0d, count %0d", issued,
                             bytes - last_bytes, WRAP_STEP, balance, count));
      if (last_issued >= TB_COUNT_MOD / 4) begin
        rate_bytes += bytes - last_bytes;
        rate_cycles += WRAP_STEP;
      end
      last_issued = issued;
      last_bytes = bytes;
    end
    if (issued < TB_COUNT_MOD || rate_cycles == 0) begin
      tb_log::error($sformatf("only %0d credits issued to the VOQ in %0d cycles, short of the count wrap", issued,
                              WRAP_LIMIT));
      return;
    end
    tb_log::info($sformatf("wrap: %0d credits issued by cycle %0d, port %0d delivered %0d bytes per %0d cycles before",
                           issued, cycle, port, rate_bytes * WRAP_STEP / rate_cycles, WRAP_STEP));

    // Past the wrap
    windows_after = 0;
    while (issued < TB_COUNT_MOD + WRAP_PAST || windows_after < 3) begin
      wait_cycles(WRAP_STEP);
      credits_issued(0, issued);
      bytes = egr[0].st_port_bytes[port];
      check_voq_balance(0, voq, "after the count wrap", balance, count);
      windows_after++;
      tb_log::note($sformatf("wrap: %0d credits issued, %0d bytes in %0d cycles, balance %0d, count %0d", issued,
                             bytes - last_bytes, WRAP_STEP, balance, count));
      if (issued == last_issued)
        tb_log::error($sformatf("SCHED_CREDIT_ISSUED stayed at %0d for %0d cycles after the count wrap", issued,
                                WRAP_STEP));
      if ((bytes - last_bytes) * 100 * rate_cycles < rate_bytes * WRAP_STEP * WRAP_RATE_PCT)
        tb_log::error($sformatf("port %0d delivered %0d bytes in %0d cycles after the count wrap against %0d before",
                                port, bytes - last_bytes, WRAP_STEP, rate_bytes * WRAP_STEP / rate_cycles));
      last_issued = issued;
      last_bytes = bytes;
    end
    tb_log::info($sformatf("wrap: %0d credits issued by cycle %0d, balance %0d, count %0d", issued, cycle, balance,
                           count));

    ing[0].cfg.remaining = 0;
    wait_drivers_idle();
    drain();
    end_of_test();

    // The idle VOQ's count is every credit taken, modulo 4,096, and so is
    // the scheduler's, because no other VOQ took credit from it
    voq_state(0, voq, VS_COUNT, count);
    voq_state(0, voq, VS_CREDITED, credited);
    tb_log::info($sformatf("wrap: SCHED_CREDIT_ISSUED %0d, VOQ count %0d, credited total %0d (mod 2^24)",
                           cnt(0, C_SCHED_CREDIT_ISSUED), count, credited));
    if (count != cnt(0, C_SCHED_CREDIT_ISSUED) % TB_COUNT_MOD || count != (credited / TB_CREDIT) % TB_COUNT_MOD)
      tb_log::error($sformatf("VOQ %0d count is %0d with a credited total of %0d bytes and SCHED_CREDIT_ISSUED %0d",
                              voq, count, credited, cnt(0, C_SCHED_CREDIT_ISSUED)));
  endtask

  // ---------------------------------------------------------------------------
  // Two flushes of one VOQ
  // ---------------------------------------------------------------------------

  // One VOQ of device 1 toward a slow own port is refilled with 30 packets
  // each round and takes single packets throughout, while both devices load
  // their other own ports. Each round waits a random time, so that a credit
  // may be on its way, and writes FLUSH for the VOQ twice, back to back or up
  // to 400 cycles apart. A burst handed over behind both flushes must take
  // no credit, so credit keeps flowing: after each round SCHED_CREDIT_ISSUED
  // rises and every port of device 1 in use delivers, the flushed one
  // included. Every packet of the VOQ is delivered or counted as flushed.
  task test_flush_twice();
    int port;
    int voq;
    int rounds;
    int spacings[];
    int alpha;
    longint flushed;
    longint missing;
    longint missing_other;
    longint refused;

    flushes = 1;
    rounds = arg_int("rounds", FLUSH_ROUNDS);
    spacings = '{0, 0, 8, 24, 60, 120, 0, 250, 16, 400, 0, 40};
    bring_up(6, 300);
    backpressure(1000, 0, 0);
    port = ports[0];
    voq = (voq_port_of[0][sysport(0, port)] << 3) | FLUSH_CLASS;
    reg_write(0, R_PORT_RATE + 4 * port, FLUSH_RATE);

    // The flushed class may take the whole shared pool, so that the queued
    // packets are never refused at admission
    alpha = pkm_dpi_reg(0, R_ALPHA) & ~(32'hF << (4 * FLUSH_CLASS));
    reg_write(0, R_ALPHA, alpha);

    // Each device loads its own other ports
    for (int d = 0; d < TB_DEVS; d++) begin
      traffic_cfg cfg;
      cfg = ing[d].cfg;
      cfg.dests.delete();
      foreach (ports[i]) if (d != 0 || ports[i] != port) cfg.dests.push_back(sysport(d, ports[i]));
      cfg.unmapped.delete();
      cfg.len_mode = LEN_MIX;
      cfg.tc_min = 0;
      cfg.tc_max = FLUSH_BG_CLASSES - 1;
      cfg.gap_permille = 0;
      cfg.bubble_permille = 0;
      cfg.pace_num = 5 * FLUSH_BG_GBPS;
      cfg.pace_den = PACE_DEN;
      cfg.remaining = -1;
      cfg.enabled = 1;
    end
    arm_watchdog();
    trickle_on = 1;
    fork
      trickle(port, FLUSH_CLASS);
    join_none

    for (int round = 0; round < rounds; round++) begin
      int spacing;
      longint credits_before;
      longint credits_after;
      longint packets_before[TB_PORTS];
      spacing = spacings[round % spacings.size()];
      fill_voq(port, FLUSH_CLASS);
      wait_cycles(rng.range(200, 2000));

      reg_write(0, R_FLUSH, voq);
      wait_cycles(spacing);
      reg_write(0, R_FLUSH, voq);
      tb_log::note($sformatf("flush round %0d: VOQ %0d flushed twice, %0d cycles between the writes", round, voq,
                             spacing));

      // Progress after the pair
      wait_cycles(FLUSH_SETTLE);
      credits_issued(0, credits_before);
      foreach (ports[i]) packets_before[ports[i]] = egr[0].st_port_packets[ports[i]];
      wait_cycles(FLUSH_WINDOW);
      credits_issued(0, credits_after);
      if (credits_after == credits_before)
        tb_log::error($sformatf("flush round %0d: SCHED_CREDIT_ISSUED stayed at %0d for %0d cycles after two flushes of VOQ %0d %0d cycles apart",
                                round, credits_after, FLUSH_WINDOW, voq, spacing));
      foreach (ports[i])
        if (egr[0].st_port_packets[ports[i]] == packets_before[ports[i]])
          tb_log::error($sformatf("flush round %0d: port %0d of device %0d delivered nothing in %0d cycles after two flushes of VOQ %0d %0d cycles apart",
                                  round, ports[i], dev_id[0], FLUSH_WINDOW, voq, spacing));
    end

    // The last fill is never flushed, so all of it must arrive
    trickle_on = 0;
    for (int d = 0; d < TB_DEVS; d++) ing[d].cfg.remaining = 0;
    wait_drivers_idle();
    drain();
    sb.strict_from[0][0] = cycle;
    fill_voq(port, FLUSH_CLASS);
    drain();
    end_of_test();

    flushed = cnt(0, C_BUF_PKT_FLUSHED);
    refused = cnt(0, C_ING_DROP_ADMISSION) + cnt(0, C_ING_DROP_NO_DESC);
    missing = sb.missed_off_wire[0].exists(voq) ? sb.missed_off_wire[0][voq] : 0;
    missing_other = 0;
    foreach (sb.missed_off_wire[0][v]) if (v != voq) missing_other += sb.missed_off_wire[0][v];
    tb_log::info($sformatf("flush: BUF_PKT_FLUSHED %0d, %0d packets of the flushed VOQ missing, %0d of others, %0d refused at admission",
                           flushed, missing, missing_other, refused));
    if (flushed == 0) tb_log::error($sformatf("%0d flush pairs of a VOQ with packets queued left BUF_PKT_FLUSHED at zero",
                                              rounds));
    if (missing < flushed || missing > flushed + refused)
      tb_log::error($sformatf("%0d packets of the flushed VOQ are missing, BUF_PKT_FLUSHED is %0d with %0d refused at admission",
                              missing, flushed, refused));
    if (missing_other > refused)
      tb_log::error($sformatf("%0d packets of VOQs that were not flushed are missing with %0d refused at admission",
                              missing_other, refused));
  endtask

  // Single packets on the VOQ while the rounds run, so that packets arrive
  // behind each flush as a credit reaches the VOQ
  task trickle(int port, int tc);
    while (trickle_on) begin
      wait_cycles(rng.range(30, 300));
      if (trickle_on) ing[0].push(sysport(0, port), tc, FLUSH_SRC_PORT, rng.range(44, 3000));
    end
  endtask

  // Queues a round of packets of 44 to 3,000 bytes on one own VOQ, ahead of
  // the random traffic
  task fill_voq(int port, int tc);
    for (int i = 0; i < FLUSH_PACKETS; i++) ing[0].push(sysport(0, port), tc, FLUSH_SRC_PORT, rng.range(44, 3000));
    while (ing[0].directed.size() != 0) wait_cycles(16);
  endtask

endclass
