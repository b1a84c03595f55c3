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
  localparam int R_STATUS_INTERVAL = 'h0018;
  localparam int VS_PACKETS       = 1;
  localparam int VS_OWED_BYTES    = 6;
  localparam int MARK_FLUSHED     = 32'h8000_0000;   // word 1, flushed and empty
  localparam int MARK_CLASS       = 5;
  localparam int MARK_SRC_PORT    = 9;
  localparam int MARK_ROUNDS      = 40;
  localparam int MARK_SKEW        = 60;
  localparam int MARK_RTT         = 4000;    // an empty VOQ keeps one credit this long
  localparam int MARK_WALK        = 2;       // STATUS_INTERVAL, a walker round every 2,048 cycles
  localparam int MARK_SLOW_RATE   = 'h0600;
  localparam int MARK_GAP_OWN     = 40;      // most cycles from the rate write to FLUSH, loopback
  localparam int MARK_GAP_PEER    = 160;     // the same toward the peer, whose credit comes later
  localparam int MARK_GAP_FLIGHT  = 120;     // most cycles from a credit on the fabric to FLUSH
  localparam int MARK_JOIN        = 200;     // cycles from the last beat to the enqueue
  localparam int MARK_LIMIT       = 4000;    // cycles from the FLUSH write to the mark
  localparam int MARK_HOLD        = 3000;    // cycles the mark is watched once seen
  localparam int MARK_NEAR        = 40;      // credit this early before the FLUSH write counts as near
  localparam int MARK_SHOWN       = 300;     // credits this near the FLUSH write are listed
  localparam int MARK_OWN         = 0;
  localparam int MARK_PEER        = 1;
  localparam int MARK_IN_FLIGHT   = 2;

  bit trickle_on;
  bit mark_watch_on;
  longint mark_credit_at[$];   // credits of the pair reaching device 1
  longint mark_off_at[$];      // OFF of the watched VOQ leaving device 1

  function new(virtual tb_ctl_if #(.DEVS(TB_DEVS)) ctl_if, virtual tb_apb_if apb0, virtual tb_apb_if apb1);
    super.new(ctl_if, apb0, apb1);
  endfunction

  virtual task run_feature(string name, output bit found);
    found = 1;
    case (name)
      "credit_wrap": test_credit_wrap();
      "flush_twice": test_flush_twice();
      "flush_mark":  test_flush_mark();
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

  // ---------------------------------------------------------------------------
  // Flushed mark under credit and burst reports
  // ---------------------------------------------------------------------------

  // Each round queues packets on one VOQ of device 1, toward its own port
  // or the same port of device 2, holds the port's PORT_RATE at zero at the
  // destination so that a backlog waits for credit, then writes the rate
  // back and FLUSH 0 to 160 cycles later. Other rounds keep a slow rate and
  // write FLUSH up to 120 cycles after a credit of the VOQ is seen on the
  // fabric. Nothing joins the VOQ after FLUSH, so VOQ_STATE word 1 must read
  // flushed and empty with no packet once the flush is reported, and keep
  // it for 3,000 cycles whatever credits and burst reports follow. Credit
  // that reaches the VOQ meanwhile must be returned whole (pk_voq document,
  // section 5.2), so the balance never turns positive. RTT_INTERVAL is
  // raised so that a credit kept in error stays long enough to be read,
  // and the walker visits the VOQ about once in each watch.
  // Every packet of a round is delivered, refused or counted as flushed.
  task test_flush_mark();
    int rounds;
    int port;
    int voqs[2];
    int rates[];
    int alpha;
    int peer_rounds;
    int peer_near;
    int closest;
    int own_rounds;
    int own_returned;
    int late_rounds;
    longint flushed;
    longint missing;
    longint missing_other;
    longint refused;

    flushes = 1;
    rounds = arg_int("rounds", MARK_ROUNDS);
    rates = '{MARK_SLOW_RATE, 'h1800, 'h5355, 'hFFFF};
    bring_up(4, MARK_SKEW);
    backpressure(1000, 0, 0);
    port = ports[0];
    for (int dst = 0; dst < 2; dst++) voqs[dst] = (voq_port_of[0][sysport(dst, port)] << 3) | MARK_CLASS;
    reg_write(0, R_RTT_INTERVAL, MARK_RTT);
    reg_write(0, R_STATUS_INTERVAL, MARK_WALK);
    alpha = pkm_dpi_reg(0, R_ALPHA) & ~(32'hF << (4 * MARK_CLASS));
    reg_write(0, R_ALPHA, alpha);
    fe.watch_src = 0;
    fe.watch_dst = 1;
    fe.watch_port = port;
    fe.watch_tc = MARK_CLASS;
    arm_watchdog();
    mark_watch_on = 1;
    fork
      watch_mark_messages();
    join_none

    peer_rounds = 0;
    peer_near = 0;
    closest = -1;
    own_rounds = 0;
    own_returned = 0;
    late_rounds = 0;
    for (int round = 0; round < rounds; round++) begin
      int kind;
      int dst;
      int voq;
      int rate;
      int gap;
      int packets;
      int near;
      int word;
      bit seen;
      longint flush_at;
      longint mark_at;
      longint deadline;
      longint raw;
      longint first_off;
      longint last_near;
      longint credited_before;
      longint credited_at_mark;
      longint credited_after;
      longint returned_start;
      longint returned_before;
      longint returned_at_mark;
      longint returned_after;
      longint owed_start;
      longint owed_after;
      longint messages_start;
      longint delivered_start;
      longint flushed_start;
      longint refused_start;
      longint flushed_after;
      longint refused_after;
      longint delivered;
      longint sent;
      string offsets;

      kind = rng.range(MARK_OWN, MARK_IN_FLIGHT);
      dst = kind == MARK_OWN ? 0 : 1;
      voq = voqs[dst];
      rate = rates[rng.range(0, rates.size() - 1)];
      packets = 0;
      voq_state(0, voq, VS_RETURNED, returned_start);
      voq_state(0, voq, VS_OWED_BYTES, owed_start);
      messages_start = fe.all_arg[0][1][MSG_CREDIT_RET];
      delivered_start = egr[dst].st_port_packets[port];
      mark_books(flushed_start, refused_start);
      mark_credit_at.delete();
      mark_off_at.delete();

      if (kind != MARK_IN_FLIGHT) begin
        // A backlog that waits for credit, then the rate and FLUSH
        reg_write(dst, R_PORT_RATE + 4 * port, rate);
        mark_fill(dst, port, rng.range(0, 5), packets);
        wait_cycles(rng.range(0, 600));
        reg_write(dst, R_PORT_RATE + 4 * port, 0);
        mark_fill(dst, port, rng.range(5, 12), packets);
        wait_cycles(rng.range(300, 1200));
        voq_state(0, voq, VS_CREDITED, credited_before);
        voq_state(0, voq, VS_RETURNED, returned_before);
        gap = rng.range(0, kind == MARK_OWN ? MARK_GAP_OWN : MARK_GAP_PEER);
        flush_at = 0;
        if (dst == 0) begin
          reg_write(0, R_PORT_RATE + 4 * port, rate);
          wait_cycles(gap);
          reg_write(0, R_FLUSH, voq);
          flush_at = cycle;
        end else begin
          fork
            reg_write(1, R_PORT_RATE + 4 * port, rate);
            begin
              wait_cycles(gap);
              reg_write(0, R_FLUSH, voq);
              flush_at = cycle;
            end
          join
        end
      end else begin
        // FLUSH while a credit is on its way
        longint credits;
        rate = MARK_SLOW_RATE;
        reg_write(dst, R_PORT_RATE + 4 * port, rate);
        mark_fill(dst, port, rng.range(8, 16), packets);
        wait_cycles(rng.range(0, 800));
        voq_state(0, voq, VS_CREDITED, credited_before);
        voq_state(0, voq, VS_RETURNED, returned_before);
        credits = fe.watch_credits;
        deadline = cycle + 4000;
        while (fe.watch_credits == credits && cycle < deadline) wait_cycles(1);
        gap = rng.range(0, MARK_GAP_FLIGHT);
        wait_cycles(gap);
        reg_write(0, R_FLUSH, voq);
        flush_at = cycle;
      end

      // The mark, once the flush is reported
      seen = 0;
      word = 0;
      deadline = flush_at + MARK_LIMIT;
      while (!seen && cycle < deadline) begin
        voq_state(0, voq, VS_PACKETS, raw);
        word = int'(raw);
        if ((word & MARK_FLUSHED) != 0) seen = 1;
        else wait_cycles(16);
      end
      if (!seen)
        tb_log::error($sformatf("flush_mark round %0d: VOQ %0d word 1 reads %08h %0d cycles after its FLUSH write (%s, PORT_RATE %04h, %0d cycles after the rate or the credit), bit 31 never set",
                                round, voq, word, cycle - flush_at, mark_kind(kind), rate, gap));
      else if ((word & 'hFFFF) != 0)
        tb_log::error($sformatf("flush_mark round %0d: VOQ %0d word 1 reads %08h after its flush, flushed with packets",
                                round, voq, word));
      mark_at = cycle;
      voq_state(0, voq, VS_CREDITED, credited_at_mark);
      voq_state(0, voq, VS_RETURNED, returned_at_mark);

      // Held while nothing joins
      while (cycle < mark_at + MARK_HOLD) begin
        wait_cycles(rng.range(40, 400));
        voq_state(0, voq, VS_PACKETS, raw);
        word = int'(raw);
        if ((word & MARK_FLUSHED) == 0 || (word & 'hFFFF) != 0)
          tb_log::error($sformatf("flush_mark round %0d: VOQ %0d word 1 reads %08h %0d cycles after it read flushed and empty, with nothing joined since its FLUSH write (%s, PORT_RATE %04h, %0d cycles after the rate or the credit)",
                                  round, voq, word, cycle - mark_at, mark_kind(kind), rate, gap));
        voq_state(0, voq, VS_BALANCE, raw);
        if (signed_balance(raw) > 0)
          tb_log::error($sformatf("flush_mark round %0d: VOQ %0d holds a balance of %0d bytes %0d cycles after it read flushed and empty, so credit to it was not returned whole",
                                  round, voq, signed_balance(raw), cycle - mark_at));
      end

      // Books of the round
      voq_state(0, voq, VS_CREDITED, credited_after);
      voq_state(0, voq, VS_RETURNED, returned_after);
      voq_state(0, voq, VS_OWED_BYTES, owed_after);
      mark_books(flushed_after, refused_after);
      delivered = egr[dst].st_port_packets[port] - delivered_start;
      if (delivered + flushed_after - flushed_start + refused_after - refused_start != packets)
        tb_log::error($sformatf("flush_mark round %0d: %0d packets queued, %0d delivered, %0d counted in BUF_PKT_FLUSHED, %0d refused at admission",
                                round, packets, delivered, flushed_after - flushed_start, refused_after - refused_start));
      if (dst == 1) begin
        sent = fe.all_arg[0][1][MSG_CREDIT_RET] - messages_start;
        if (((returned_after - returned_start - sent - owed_after + owed_start) & 64'hFF_FFFF) != 0)
          tb_log::error($sformatf("flush_mark round %0d: the returned total of VOQ %0d rose by %0d bytes (mod 2^24) and its owed bytes by %0d, credit returns on the fabric carried %0d",
                                  round, voq, (returned_after - returned_start) & 64'hFF_FFFF, owed_after - owed_start,
                                  sent));
      end

      // Credit near the flush, where the testbench sees it
      near = 0;
      first_off = mark_at;
      foreach (mark_off_at[i]) if (mark_off_at[i] >= flush_at && mark_off_at[i] < first_off) first_off = mark_off_at[i];
      last_near = -1;
      foreach (mark_credit_at[i])
        if (mark_credit_at[i] + MARK_NEAR >= flush_at && mark_credit_at[i] <= first_off) begin
          near++;
          last_near = mark_credit_at[i];
        end
      if (dst == 1) begin
        peer_rounds++;
        if (near != 0) begin
          peer_near++;
          if (closest < 0 || first_off - last_near < closest) closest = int'(first_off - last_near);
        end
      end else begin
        own_rounds++;
        if (((returned_at_mark - returned_before) & 64'hFF_FFFF) != 0) own_returned++;
      end
      if (((credited_after - credited_at_mark) & 64'hFF_FFFF) != 0) late_rounds++;
      offsets = "";
      foreach (mark_credit_at[i])
        if (mark_credit_at[i] + MARK_SHOWN >= flush_at && mark_credit_at[i] <= flush_at + MARK_SHOWN)
          offsets = {offsets, $sformatf(" %0d", mark_credit_at[i] - flush_at)};
      tb_log::info($sformatf("flush_mark round %0d: %s, PORT_RATE %04h, FLUSH %0d cycles after, %0d packets, %0d delivered, %0d flushed, credited %0d bytes up to the mark and %0d after, returned %0d up to the mark",
                             round, mark_kind(kind), rate, gap, packets, delivered, flushed_after - flushed_start,
                             (credited_at_mark - credited_before) & 64'hFF_FFFF,
                             (credited_after - credited_at_mark) & 64'hFF_FFFF,
                             (returned_at_mark - returned_before) & 64'hFF_FFFF));
      if (dst == 1)
        tb_log::info($sformatf("flush_mark round %0d: OFF %0d cycles after the FLUSH write, credits at device 1 at%s", round,
                               first_off - flush_at, offsets));
    end
    mark_watch_on = 0;
    tb_log::info($sformatf("flush_mark: %0d rounds toward device 2, %0d with a credit reaching device 1 from %0d cycles before the FLUSH write to the flush's OFF (closest %0d cycles before the OFF), %0d through the loopback, %0d returning credit up to the mark, %0d rounds with credit reaching the VOQ while it read flushed",
                           peer_rounds, peer_near, MARK_NEAR, closest, own_rounds, own_returned, late_rounds));

    drain();
    end_of_test();

    flushed = cnt(0, C_BUF_PKT_FLUSHED);
    refused = cnt(0, C_ING_DROP_ADMISSION) + cnt(0, C_ING_DROP_NO_DESC);
    missing = 0;
    missing_other = 0;
    foreach (sb.missed_off_wire[0][v])
      if (v == voqs[0] || v == voqs[1]) missing += sb.missed_off_wire[0][v];
      else missing_other += sb.missed_off_wire[0][v];
    tb_log::info($sformatf("flush_mark: BUF_PKT_FLUSHED %0d, %0d packets of the flushed VOQs missing, %0d of others, %0d refused at admission",
                           flushed, missing, missing_other, refused));
    if (flushed == 0) tb_log::error($sformatf("%0d flushes of a VOQ with packets queued left BUF_PKT_FLUSHED at zero", rounds));
    if (missing < flushed || missing > flushed + refused)
      tb_log::error($sformatf("%0d packets of the flushed VOQs are missing, BUF_PKT_FLUSHED is %0d with %0d refused at admission",
                              missing, flushed, refused));
    if (missing_other > refused)
      tb_log::error($sformatf("%0d packets of VOQs that were not flushed are missing with %0d refused at admission",
                              missing_other, refused));
  endtask

  function string mark_kind(int kind);
    case (kind)
      MARK_OWN:  return "loopback, rate written back";
      MARK_PEER: return "toward device 2, rate written back";
      default:   return "toward device 2, credit on the fabric";
    endcase
  endfunction

  // Packets of 44 to 3,000 bytes on one VOQ of device 1, waited for until
  // they are enqueued
  task mark_fill(int dst, int port, int count, inout int packets);
    for (int i = 0; i < count; i++) ing[0].push(sysport(dst, port), MARK_CLASS, MARK_SRC_PORT, rng.range(44, 3000));
    packets += count;
    while (ing[0].directed.size() != 0 || ing[0].active) wait_cycles(8);
    wait_cycles(MARK_JOIN);
  endtask

  task mark_books(output longint flushed, output longint refused);
    int data;
    reg_read(0, C_BUF_PKT_FLUSHED, data);
    flushed = longint'(unsigned'(data));
    reg_read(0, C_ING_DROP_ADMISSION, data);
    refused = longint'(unsigned'(data));
    reg_read(0, C_ING_DROP_NO_DESC, data);
    refused += longint'(unsigned'(data));
  endtask

  // Cycles at which a credit of the pair reaches device 1 and an OFF of the
  // watched VOQ leaves it. Only the flushed VOQ of device 1 takes credit
  // from device 2.
  task watch_mark_messages();
    longint taken;
    longint off;
    taken = fe.taken_units[1][0];
    off = fe.watch_off;
    while (mark_watch_on) begin
      wait_cycles(1);
      if (fe.taken_units[1][0] != taken) mark_credit_at.push_back(cycle);
      if (fe.watch_off != off) mark_off_at.push_back(cycle);
      taken = fe.taken_units[1][0];
      off = fe.watch_off;
    end
  endtask

endclass
