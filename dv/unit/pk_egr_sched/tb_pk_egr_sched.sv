// =============================================================================
// tb_pk_egr_sched.sv : unit testbench of the egress credit scheduler
// =============================================================================

`timescale 1ns / 1ps

module tb_pk_egr_sched;
  import pk_pkg::*;

  localparam build_t BUILD = BUILD_DEFAULT;
  localparam int DEVS = BUILD.devices;
  localparam int PORTS = EGR_PORTS;
  localparam int OVERHEAD = 20;
  localparam int CREDIT = CREDIT_BYTES;
  localparam int MAX_PKT = MAX_PKT_BYTES;
  localparam int WORST = MAX_PKT + OVERHEAD - 1;
  localparam int CAPACITY = BUILD.egr_pages * PAGE_BYTES;
  localparam int VOQS = PORTS * CLASSES * DEVS;
  localparam int NOISE_PORT = 16;

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  regs_cfg_t                               cfg;
  logic             [PORTS-1:0][OCC_W-1:0] occupancy;
  logic             [ SLOT_W:0]            reo_free_slots;
  logic                                    arrival_valid;
  egr_arrival_t                            arrival;
  logic                                    msg_valid;
  logic                                    msg_ready;
  peer_msg_t                               msg;
  logic                                    credit_valid;
  logic                                    credit_ready;
  peer_msg_t                               credit;
  logic                                    rsv_valid;
  rsv_req_t                                rsv;
  logic                                    rsv_rsp_valid;
  rsv_rsp_t                                rsv_rsp;
  logic                                    peer_reset_valid;
  logic             [DEV_W-1:0]            peer_reset_dev;
  egr_sched_stats_t                        stats;

  pk_egr_sched #(
    .BUILD(BUILD)
  ) dut (
    .i_clk             (clk),
    .i_rst_n           (rst_n),
    .i_cfg             (cfg),
    .i_port_occupancy  (occupancy),
    .i_reo_free_slots  (reo_free_slots),
    .i_arrival_valid   (arrival_valid),
    .i_arrival         (arrival),
    .i_ctl_msg_valid   (msg_valid),
    .o_ctl_msg_ready   (msg_ready),
    .i_ctl_msg         (msg),
    .o_credit_valid    (credit_valid),
    .i_credit_ready    (credit_ready),
    .o_credit          (credit),
    .i_rsv_valid       (rsv_valid),
    .i_rsv             (rsv),
    .o_rsv_rsp_valid   (rsv_rsp_valid),
    .o_rsv_rsp         (rsv_rsp),
    .i_peer_reset_valid(peer_reset_valid),
    .i_peer_reset_dev  (peer_reset_dev),
    .o_stats           (stats)
  );

  // ---------------------------------------------------------------------------
  // Source and egress model
  // ---------------------------------------------------------------------------

  // One VOQ at a source, plus the totals the scheduler has seen for it:
  // credit issued, packet cost arrived and credit returned.
  typedef struct {
    bit     used;
    int     backlog;
    int     pkt_len;
    int     pace;
    int     bal;
    bit     on;
    longint last_send;
    longint idle_since;
    longint issued;
    longint consumed;
    longint returned;
    longint lost;
    int     count;
    int     window;
    int     rights;
    bit     overdraft;
  } voq_t;

  typedef struct {
    longint due;
    int     port;
    int     tc;
    int     src;
    int     len;
    int     count;
    bit     probe;
  } event_t;

  typedef struct {
    longint    due;
    peer_msg_t msg;
  } msg_event_t;

  voq_t       voq              [PORTS] [CLASSES][DEVS];
  int         used_list        [    $];
  event_t     credit_q         [    $];
  event_t     arrival_q        [    $];
  msg_event_t msg_q            [    $];
  bit         dead             [ DEVS];

  longint     now;
  bit         model_on;
  int         ctl_delay;
  int         fab_delay;
  int         return_idle;
  int         refresh_interval;
  int         credit_ready_pct;
  bit         noise;
  bit         drain_off        [PORTS];
  int         drain_rate       [PORTS];
  int         drain_acc        [PORTS];
  longint     occ              [PORTS];
  longint     occ_peak         [PORTS];

  longint     tb_issued;
  longint     tb_consumed;
  longint     tb_returned;
  longint     tb_lost;
  longint     tb_written_off;
  longint     tb_resets;
  longint     tb_probes;
  longint     tb_settles;
  int         lose_data_pct;
  int         lose_credit_pct;
  int         lose_msg_pct;
  bit         return_debt;
  int         debt_returns;
  longint     credits_total;
  longint     window_start;
  bit         window_on;
  longint     last_credit;
  longint     max_gap;
  int         errors;
  int         test_errors;
  int         reported_errors;
  bit         presented_from_q;

  function automatic int key(int port, int tc, int src);
    return (port * CLASSES + tc) * DEVS + src;
  endfunction

  function automatic void error(string text);
    if (test_errors < 8) begin
      $display("ERROR %0d: %s", now, text);
    end
    test_errors++;
    errors++;
  endfunction

  // Buffer bytes a source may still fill: K times its outstanding, rounded
  // up, plus one largest packet. K = 2^a + 2^b from the page factor.
  function automatic longint charge_of(longint outstanding);
    longint eighths;
    int     shift_a;
    int     shift_b;
    if (outstanding <= 0) begin
      return 0;
    end
    shift_a = int'($signed(cfg.page_factor[3:0])) + 3;
    shift_b = int'($signed(cfg.page_factor[7:4])) + 3;
    eighths = outstanding << shift_a;
    if (cfg.page_factor[8]) begin
      eighths += outstanding << shift_b;
    end
    return ((eighths + 7) >> 3) + MAX_PKT;
  endfunction

  // Outstanding of a VOQ as far as it can still arrive: what the scheduler
  // counts, less what was lost on the way
  function automatic longint true_outstanding(int port, int tc, int src);
    return voq[port][tc][src].issued - voq[port][tc][src].consumed - voq[port][tc][src].returned -
           voq[port][tc][src].lost;
  endfunction

  // The charge of a VOQ by the rule of the scheduler document, section 3.1:
  // the last-packet term only while a credit with the right, or a negative
  // return, may still land, and otherwise at least one credit
  function automatic longint rule_charge(longint outstanding, bit overdraft);
    longint charge;
    if (outstanding <= 0 || overdraft) begin
      return charge_of(outstanding);
    end
    charge = charge_of(outstanding) - MAX_PKT;
    return (charge < CREDIT) ? CREDIT : charge;
  endfunction

  function automatic longint exposure_of(int port);
    longint sum;
    sum = 0;
    for (int tc = 0; tc < CLASSES; tc++) begin
      for (int src = 0; src < DEVS; src++) begin
        if (voq[port][tc][src].used && !dead[src]) begin
          sum += rule_charge(true_outstanding(port, tc, src), voq[port][tc][src].overdraft);
        end
      end
    end
    return sum;
  endfunction

  function automatic int pages_of(int len);
    return (len + PAGE_BYTES - 1) / PAGE_BYTES * PAGE_BYTES;
  endfunction

  function automatic void use_voq(int port, int tc, int src, int backlog, int pkt_len, int pace);
    if (!voq[port][tc][src].used) begin
      used_list.push_back(key(port, tc, src));
    end
    voq[port][tc][src].used    = 1'b1;
    voq[port][tc][src].backlog = backlog;
    voq[port][tc][src].pkt_len = pkt_len;
    voq[port][tc][src].pace    = pace;
  endfunction

  function automatic peer_msg_t status_msg(int port, int tc, int src, bit on);
    peer_msg_t m;
    m              = '0;
    m.peer         = DEV_W'(src);
    m.msg.msg_type = MSG_FLOW_STATUS;
    m.msg.port     = PORT_W'(port);
    m.msg.tc       = TC_W'(tc);
    m.msg.on       = on;
    return m;
  endfunction

  task automatic send_later(peer_msg_t m);
    msg_event_t e;
    e.due = now + ctl_delay;
    e.msg = m;
    msg_q.push_back(e);
  endtask

  // Credit handshake: the credit or probe reaches the source after the
  // control delay, unless the test loses it
  task automatic take_credit();
    int     port;
    int     tc;
    int     src;
    int     count;
    bit     probe;
    longint expo;
    port  = int'(credit.msg.port);
    tc    = int'(credit.msg.tc);
    src   = int'(credit.peer);
    count = int'({credit.msg.reserved_tc, credit.msg.tag});
    probe = (credit.msg.arg == '0);
    if (credit.msg.msg_type != MSG_CREDIT || credit.msg.arg[31:1] != '0 || src >= DEVS) begin
      error($sformatf("malformed credit message %h", credit));
      return;
    end
    if (!voq[port][tc][src].used) begin
      error($sformatf("credit for port %0d class %0d source %0d, which never asked", port, tc, src
            ));
      return;
    end
    if (probe) begin
      tb_probes++;
      if (credit.msg.on) begin
        error($sformatf("probe of port %0d class %0d source %0d with the overdraft right", port, tc, src));
      end
    end else begin
      voq[port][tc][src].overdraft = credit.msg.on ||
          (voq[port][tc][src].overdraft && (true_outstanding(port, tc, src) > 0));
      voq[port][tc][src].rights += int'(credit.msg.on);
      voq[port][tc][src].issued += CREDIT;
      tb_issued += CREDIT;
      credits_total++;
      if (window_on) begin
        voq[port][tc][src].window++;
        if (last_credit >= 0 && now - last_credit > max_gap) begin
          max_gap = now - last_credit;
        end
        last_credit = now;
      end
      // The pause rule seen from the model: what may still arrive, plus
      // what is buffered, stays within the threshold
      expo = exposure_of(port) + occ[port];
      if (expo > longint'(cfg.pause_threshold[port])) begin
        error($sformatf(
              "credit to port %0d with exposure %0d over threshold %0d",
              port,
              expo,
              cfg.pause_threshold[port]
              ));
      end
    end
    if (count != int'((voq[port][tc][src].issued / CREDIT) % 4096)) begin
      error($sformatf("credit count %0d for port %0d class %0d source %0d, %0d issued", count,
                      port, tc, src, voq[port][tc][src].issued / CREDIT));
    end
    if (!dead[src]) begin
      if (!probe && $urandom_range(0, 99) < lose_credit_pct) begin
        return;
      end
      if (probe && $urandom_range(0, 99) < lose_msg_pct) begin
        return;
      end
      credit_q.push_back('{due: now + ctl_delay, port: port, tc: tc, src: src, len: 0,
                           count: count, probe: probe});
    end
  endtask

  // A control message from a source, lost at the test's rate
  task automatic send_lossy(peer_msg_t m, longint bytes_if_lost, int port, int tc, int src);
    if ($urandom_range(0, 99) < lose_msg_pct) begin
      voq[port][tc][src].lost += bytes_if_lost;
      tb_lost += bytes_if_lost;
      return;
    end
    send_later(m);
  endtask

  task automatic source_step(int port, int tc, int src);
    int len;
    bit want;
    if (dead[src]) begin
      return;
    end
    // Send while the balance is positive
    if (voq[port][tc][src].backlog != 0 && voq[port][tc][src].bal > 0 &&
        now - voq[port][tc][src].last_send >= voq[port][tc][src].pace) begin
      len = voq[port][tc][src].pkt_len;
      if (len == 0) begin
        len = ($urandom_range(0, 3) == 0) ? $urandom_range(1, MAX_PKT) : $urandom_range(1, 1500);
      end
      if (voq[port][tc][src].backlog > 0 && len > voq[port][tc][src].backlog) begin
        len = voq[port][tc][src].backlog;
      end
      voq[port][tc][src].bal -= len + OVERHEAD;
      if (voq[port][tc][src].backlog > 0) begin
        voq[port][tc][src].backlog -= len;
      end
      voq[port][tc][src].last_send = now;
      if ($urandom_range(0, 99) < lose_data_pct) begin
        voq[port][tc][src].lost += len + OVERHEAD;
        tb_lost += len + OVERHEAD;
      end else begin
        arrival_q.push_back('{due: now + fab_delay, port: port, tc: tc, src: src, len: len,
                              count: 0, probe: 1'b0});
      end
    end
    // Flow status: ON while there is data and the balance is below two credits
    want = (voq[port][tc][src].backlog != 0) && (voq[port][tc][src].bal < 2 * CREDIT);
    if (want != voq[port][tc][src].on) begin
      voq[port][tc][src].on = want;
      send_later(status_msg(port, tc, src, want));
    end else if (want && refresh_interval > 0 && ((now + key(
            port, tc, src
        )) % refresh_interval) == 0) begin
      send_later(status_msg(port, tc, src, 1'b1));
    end
    // An idle queue gives its balance back
    if (voq[port][tc][src].backlog == 0 && voq[port][tc][src].bal > 0 && return_idle > 0) begin
      if (voq[port][tc][src].idle_since < 0) begin
        voq[port][tc][src].idle_since = now;
      end else if (now - voq[port][tc][src].idle_since >= return_idle) begin
        peer_msg_t m;
        m                             = '0;
        m.peer                        = DEV_W'(src);
        m.msg.msg_type                = MSG_CREDIT_RET;
        m.msg.port                    = PORT_W'(port);
        m.msg.tc                      = TC_W'(tc);
        m.msg.arg                     = 32'(voq[port][tc][src].bal);
        voq[port][tc][src].idle_since = -1;
        send_lossy(m, voq[port][tc][src].bal, port, tc, src);
        voq[port][tc][src].bal = 0;
      end
    end else begin
      voq[port][tc][src].idle_since = -1;
    end
    // A VOQ that ends its backlog in debt gives the debt back with a
    // negative return, as a VOQ_ATTR write of its VOQ port does
    if (return_debt && voq[port][tc][src].backlog == 0 && voq[port][tc][src].bal < 0) begin
      peer_msg_t m;
      m                      = '0;
      m.peer                 = DEV_W'(src);
      m.msg.msg_type         = MSG_CREDIT_RET;
      m.msg.port             = PORT_W'(port);
      m.msg.tc               = TC_W'(tc);
      m.msg.arg              = 32'(voq[port][tc][src].bal);
      voq[port][tc][src].bal = 0;
      debt_returns++;
      send_later(m);
    end
  endtask

  // The model runs as synchronous logic: it sees the values before the edge
  // and drives new ones after it.
  always @(posedge clk) begin
    if (model_on) begin
      now++;

      if (credit_valid && credit_ready) begin
        take_credit();
      end

      if (msg_valid && msg_ready) begin
        if (msg.msg.msg_type == MSG_CREDIT_RET) begin
          voq[int'(msg.msg.port)][int'(msg.msg.tc)][int'(msg.peer)].returned +=
              longint'(signed'(msg.msg.arg));
          if (msg.msg.arg[31]) begin
            voq[int'(msg.msg.port)][int'(msg.msg.tc)][int'(msg.peer)].overdraft = 1'b1;
          end
          tb_returned += longint'(signed'(msg.msg.arg));
        end
        if (presented_from_q) begin
          void'(msg_q.pop_front());
        end
        msg_valid <= 1'b0;
      end

      while (credit_q.size() > 0 && credit_q[0].due <= now) begin
        event_t e;
        int     gained;
        e = credit_q.pop_front();
        if (!dead[e.src]) begin
          gained = (e.count - voq[e.port][e.tc][e.src].count + 4096) % 4096;
          if (gained >= 1 && gained <= 2047) begin
            voq[e.port][e.tc][e.src].bal += gained * CREDIT;
            voq[e.port][e.tc][e.src].count = e.count;
          end
          // A probe is answered at once with the count and the balance
          if (e.probe) begin
            peer_msg_t m;
            m              = '0;
            m.peer         = DEV_W'(e.src);
            m.msg.msg_type = MSG_CREDIT_SETTLE;
            m.msg.port     = PORT_W'(e.port);
            m.msg.tc       = TC_W'(e.tc);
            {m.msg.reserved_tc, m.msg.tag} = CREDIT_COUNT_W'(voq[e.port][e.tc][e.src].count);
            m.msg.arg = 32'(voq[e.port][e.tc][e.src].bal);
            tb_settles++;
            send_lossy(m, 0, e.port, e.tc, e.src);
          end
        end
      end

      foreach (used_list[index]) begin
        int k;
        k = used_list[index];
        source_step(k / (CLASSES * DEVS), (k / DEVS) % CLASSES, k % DEVS);
      end

      // One arrival per cycle, counted in the occupancy it is reported with
      arrival_valid <= 1'b0;
      if (arrival_q.size() > 0 && arrival_q[0].due <= now) begin
        event_t e;
        longint total;
        e = arrival_q.pop_front();
        arrival_valid   <= 1'b1;
        arrival.port    <= PORT_W'(e.port);
        arrival.tc      <= TC_W'(e.tc);
        arrival.src_dev <= DEV_W'(e.src);
        arrival.length  <= LEN_W'(e.len);
        occ[e.port] += pages_of(e.len);
        voq[e.port][e.tc][e.src].consumed += e.len + OVERHEAD;
        tb_consumed += e.len + OVERHEAD;
        if (occ[e.port] > occ_peak[e.port]) begin
          occ_peak[e.port] = occ[e.port];
        end
        if (occ[e.port] > longint'(cfg.pause_threshold[e.port])) begin
          error($sformatf("port %0d occupancy %0d over its threshold", e.port, occ[e.port]));
        end
        total = 0;
        for (int port = 0; port < PORTS; port++) begin
          total += occ[port];
        end
        if (total > CAPACITY) begin
          error($sformatf("egress buffer overflow, %0d bytes", total));
        end
      end

      for (int port = 0; port < PORTS; port++) begin
        if (!drain_off[port]) begin
          int take;
          drain_acc[port] += drain_rate[port];
          take = drain_acc[port] >> 8;
          if (take > occ[port]) begin
            take = int'(occ[port]);
            drain_acc[port] = 0;
          end else begin
            drain_acc[port] -= take << 8;
          end
          occ[port] -= take;
        end
        occupancy[port] <= OCC_W'(occ[port]);
      end

      // One message per cycle: a due model message, otherwise noise on the
      // ports no test schedules
      if (!msg_valid || msg_ready) begin
        if (msg_q.size() > 0 && msg_q[0].due <= now) begin
          msg_valid        <= 1'b1;
          msg              <= msg_q[0].msg;
          presented_from_q <= 1'b1;
        end else if (noise) begin
          msg_valid <= 1'b1;
          msg <= status_msg(
              $urandom_range(
                  NOISE_PORT, PORTS - 1
              ),
              $urandom_range(
                  0, CLASSES - 1
              ),
              $urandom_range(
                  0, DEVS - 1
              ),
              1'($urandom_range(
                  0, 1))
          );
          presented_from_q <= 1'b0;
        end else begin
          msg_valid        <= 1'b0;
          presented_from_q <= 1'b0;
        end
      end

      credit_ready <= ($urandom_range(0, 99) < credit_ready_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // Test control
  // ---------------------------------------------------------------------------

  task automatic reset_all(bit wait_clear = 1'b1);
    model_on         = 1'b0;
    rst_n            = 1'b0;
    cfg              = '0;
    cfg.pkt_overhead = 8'(OVERHEAD);
    cfg.page_factor  = PAGE_FACTOR_RESET;
    cfg.settle_wait  = 16'd2000;
    for (int tc = 0; tc < CLASSES; tc++) begin
      cfg.quantum[tc] = 16'(CREDIT);
    end
    for (int port = 0; port < PORTS; port++) begin
      cfg.port_rate[port]       = '0;
      cfg.pause_threshold[port] = OCC_W'(200000);
      drain_off[port]           = 1'b0;
      drain_rate[port]          = 0;
      drain_acc[port]           = 0;
      occ[port]                 = 0;
      occ_peak[port]            = 0;
    end
    for (int port = 0; port < PORTS; port++) begin
      for (int tc = 0; tc < CLASSES; tc++) begin
        for (int src = 0; src < DEVS; src++) begin
          voq[port][tc][src]            = '{default: 0};
          voq[port][tc][src].idle_since = -1;
          voq[port][tc][src].last_send  = -1000;
        end
      end
    end
    for (int src = 0; src < DEVS; src++) begin
      dead[src] = 1'b0;
    end
    used_list.delete();
    credit_q.delete();
    arrival_q.delete();
    msg_q.delete();
    now              = 0;
    ctl_delay        = 200;
    fab_delay        = 400;
    return_idle      = 0;
    refresh_interval = 0;
    credit_ready_pct = 100;
    noise            = 1'b1;
    tb_issued        = 0;
    tb_consumed      = 0;
    tb_returned      = 0;
    tb_lost          = 0;
    tb_written_off   = 0;
    tb_resets        = 0;
    tb_probes        = 0;
    tb_settles       = 0;
    lose_data_pct    = 0;
    lose_credit_pct  = 0;
    lose_msg_pct     = 0;
    return_debt      = 1'b0;
    debt_returns     = 0;
    credits_total    = 0;
    window_on        = 1'b0;
    last_credit      = -1;
    max_gap          = 0;
    test_errors      = 0;
    presented_from_q = 1'b0;
    reo_free_slots   = (SLOT_W + 1)'(BUILD.reo_slots);
    arrival_valid    = 1'b0;
    arrival          = '0;
    msg_valid        = 1'b0;
    msg              = '0;
    credit_ready     = 1'b0;
    rsv_valid        = 1'b0;
    rsv              = '0;
    peer_reset_valid = 1'b0;
    peer_reset_dev   = '0;
    occupancy        = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    // The debt table is cleared once per reset, one entry per cycle
    if (wait_clear) begin
      repeat (VOQS + 16) @(posedge clk);
    end else begin
      @(posedge clk);
    end
    model_on = 1'b1;
  endtask

  task automatic run(longint cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Gives each used VOQ of a live source that has drained a new backlog of
  // 1 to most bytes with a chance of one in odds
  function automatic void refill_idle(int unsigned odds, int unsigned most);
    foreach (used_list[index]) begin
      int k;
      k = used_list[index];
      if (!dead[k%DEVS] && voq[k/(CLASSES*DEVS)][(k/DEVS)%CLASSES][k%DEVS].backlog == 0 &&
          $urandom_range(0, odds - 1) == 0) begin
        voq[k/(CLASSES*DEVS)][(k/DEVS)%CLASSES][k%DEVS].backlog = $urandom_range(1, most);
      end
    end
  endfunction

  // Waits until nothing is left in flight anywhere in the model
  task automatic settle(longint limit, output bit ok);
    longint start;
    start = now;
    ok    = 1'b0;
    while (now - start < limit) begin
      bit busy;
      run(100);
      busy = (credit_q.size() > 0) || (arrival_q.size() > 0) || (msg_q.size() > 0);
      foreach (used_list[index]) begin
        int k;
        int port;
        int tc;
        int src;
        k    = used_list[index];
        port = k / (CLASSES * DEVS);
        tc   = (k / DEVS) % CLASSES;
        src  = k % DEVS;
        if (!dead[src] && (voq[port][tc][src].bal > 0 || voq[port][tc][src].backlog != 0)) begin
          busy = 1'b1;
        end
      end
      if (!busy) begin
        run(200);
        ok = 1'b1;
        return;
      end
    end
  endtask

  function automatic void report(string name, string reason);
    reported_errors += test_errors;
    if (test_errors == 0) begin
      $display("PASS %s", name);
    end else begin
      $display("FAIL %s: %s", name, reason);
    end
    // Flushed at once, so that a run killed later keeps the lines
    $fflush();
  endfunction

  // The unit's counters and exposure against the model's totals. Everything
  // lost has been settled by now, so the unit counts exactly what each
  // source holds.
  task automatic check_accounts(string name);
    longint outstanding;
    longint dropped;
    outstanding = 0;
    foreach (used_list[index]) begin
      int k;
      k = used_list[index];
      outstanding += true_outstanding(k / (CLASSES * DEVS), (k / DEVS) % CLASSES, k % DEVS);
    end
    // A credit made before a peer reset of its source and not handed over
    // by the pulse is dropped at the output and written off by the walk.
    // The model never sees it, so the unit may count up to the output
    // queue, the output register and the two cycles around each pulse more
    // issued, and exactly as much more written off.
    dropped = longint'(signed'(dut.u_account.issued_bytes_r - 32'(tb_issued)));
    if (dropped < 0 || dropped % CREDIT != 0 ||
        dropped > tb_resets * longint'(dut.CREDIT_DEPTH + 3) * CREDIT) begin
      error($sformatf("%s: issued %0d, model %0d and %0d peer resets", name,
                      dut.u_account.issued_bytes_r, tb_issued, tb_resets));
    end
    if (dut.u_account.consumed_bytes_r != 32'(tb_consumed)) begin
      error($sformatf(
            "%s: consumed %0d, model %0d", name, dut.u_account.consumed_bytes_r, tb_consumed));
    end
    if (dut.u_account.returned_bytes_r != 32'(tb_returned)) begin
      error($sformatf(
            "%s: returned %0d, model %0d", name, dut.u_account.returned_bytes_r, tb_returned));
    end
    // A loss that leaves the unit's outstanding at zero or below charges
    // nothing and is settled only after the VOQ's next credit, so the unit
    // may still count it
    if (longint'(dut.u_account.settled_bytes_r) > tb_lost) begin
      error($sformatf("%s: settled %0d, more than the %0d lost", name,
                      dut.u_account.settled_bytes_r, tb_lost));
    end
    outstanding += tb_lost - longint'(dut.u_account.settled_bytes_r);
    if (dut.u_account.written_off_r != 32'(tb_written_off + dropped)) begin
      error($sformatf(
            "%s: written off %0d, model %0d", name, dut.u_account.written_off_r, tb_written_off));
    end
    if (dut.u_account.outstanding_r != 32'(outstanding)) begin
      error($sformatf(
            "%s: outstanding %0d, model %0d", name, dut.u_account.outstanding_r, outstanding));
    end
    if (dut.u_account.negative_held_r != 0) begin
      error($sformatf("%s: %0d operations found a negative charge", name,
                      dut.u_account.negative_held_r));
    end
    for (int port = 0; port < PORTS; port++) begin
      if (longint'(dut.exposure[port]) != exposure_of(port)) begin
        error($sformatf(
              "%s: port %0d exposure %0d, model %0d",
              name,
              port,
              dut.exposure[port],
              exposure_of(
                  port
              )
              ));
      end
    end
  endtask

  // Runs until the unit's accounts match the model or the limit passes
  task automatic converge(longint limit);
    longint start;
    start = now;
    while (now - start < limit) begin
      bit same;
      run(500);
      same = 1'b1;
      for (int port = 0; port < PORTS; port++) begin
        if (longint'(dut.exposure[port]) != exposure_of(port)) begin
          same = 1'b0;
        end
      end
      if (same) begin
        run(200);
        return;
      end
    end
  endtask

  // Stops every used VOQ, lets the traffic drain and compares the accounts
  task automatic drain_and_check(string name, string settle_text, longint converge_limit);
    bit ok;
    foreach (used_list[index]) begin
      int k;
      k = used_list[index];
      voq[k/(CLASSES*DEVS)][(k/DEVS)%CLASSES][k%DEVS].backlog = 0;
    end
    settle(400000, ok);
    if (!ok) begin
      error(settle_text);
    end
    converge(converge_limit);
    check_accounts(name);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Fewest and most credits of the four sources of each class, port 3
  function automatic string class_range(int classes);
    string text;
    text = "";
    for (int tc = 0; tc < classes; tc++) begin
      int low;
      int high;
      low  = voq[3][tc][4*tc].window;
      high = low;
      for (int src = 4 * tc; src < 4 * tc + 4; src++) begin
        if (voq[3][tc][src].window < low) begin
          low = voq[3][tc][src].window;
        end
        if (voq[3][tc][src].window > high) begin
          high = voq[3][tc][src].window;
        end
      end
      if (tc != 0) begin
        text = {text, ", "};
      end
      text = {text, $sformatf("%0d: %0d to %0d", tc, low, high)};
    end
    return text;
  endfunction

  // Sixteen sources at weights 1:2:4:8 (four classes of four) overload one
  // port. In every window each source must get its weighted max-min share of
  // the port rate within 3 %. A class 0 source is owed about 20 credits in a
  // window of 30,000 cycles, so one credit more or less is 5 % of its share.
  task automatic test_fairness(longint warmup, longint window, int windows);
    int     weight     [CLASSES];
    longint total;
    real    capacity;
    real    worst_off;
    int     worst_src;
    int     worst_window;
    int     worst_got;
    real    worst_share;
    reset_all();
    for (int tc = 0; tc < 4; tc++) begin
      weight[tc]      = 1 << tc;
      cfg.quantum[tc] = 16'(CREDIT << tc);
    end
    cfg.page_factor        = 9'h000;
    cfg.port_rate[3]       = 16'h5355;
    cfg.pause_threshold[3] = OCC_W'(250000);
    drain_rate[3]          = 32'h5355;
    refresh_interval       = 2000;
    for (int src = 0; src < 16; src++) begin
      use_voq(3, src / 4, src, -1, 512, 4);
    end
    capacity     = real'(window) * (real'(16'h5355) / 256.0) / real'(CREDIT);
    worst_off    = 0.0;
    worst_src    = 0;
    worst_window = 0;
    worst_got    = 0;
    worst_share  = 0.0;
    run(warmup);

    // Consecutive windows
    for (int w = 0; w < windows; w++) begin
      for (int src = 0; src < 16; src++) begin
        voq[3][src/4][src].window = 0;
      end
      window_on = 1'b1;
      run(window);
      window_on = 1'b0;
      total = 0;
      for (int src = 0; src < 16; src++) begin
        total += voq[3][src/4][src].window;
      end
      for (int src = 0; src < 16; src++) begin
        real share;
        real off;
        int  got;
        share = capacity * real'(weight[src/4]) / 60.0;
        got   = voq[3][src/4][src].window;
        off   = (real'(got) - share) * 100.0 / share;
        if (off > worst_off || -off > worst_off) begin
          worst_off    = off < 0.0 ? -off : off;
          worst_src    = src;
          worst_window = w;
          worst_got    = got;
          worst_share  = share;
        end
        if (off > 3.0 || off < -3.0) begin
          error($sformatf("window %0d: source %0d class %0d got %0d credits, share %0.1f (%0.1f %%)", w,
                          src, src / 4, got, share, off));
        end
      end

      // The port's own rate bounds the total
      if (real'(total) > capacity * 1.01 || real'(total) < capacity * 0.95) begin
        error($sformatf("window %0d: port issued %0d credits in %0d cycles against %0.1f", w, total,
                        window, capacity));
      end
      $display("fairness window %0d: %0d credits in %0d cycles, per class %s", w, total, window,
               class_range(4));
    end

    $display(
        "fairness: worst source %0d class %0d, window %0d of %0d: %0d credits against a share of %0.1f (%0.1f %% off)",
        worst_src, worst_src / 4, worst_window, windows, worst_got, worst_share, worst_off);
    report("pk_egr_sched_fairness", $sformatf(
           "credit shares off the weighted max-min share by up to %0.1f %% in %0d-cycle windows (source %0d class %0d, window %0d: %0d credits against %0.1f)",
           worst_off, window, worst_src, worst_src / 4, worst_window, worst_got, worst_share));
  endtask

  // Eight ports without a rate limit, one source each: the scheduler itself
  // is the bottleneck and decides at least once every 16 cycles.
  task automatic test_decision_rate(longint window);
    reset_all();
    ctl_delay       = 20;
    fab_delay       = 20;
    cfg.page_factor = 9'h000;
    for (int port = 0; port < 8; port++) begin
      cfg.port_rate[port]       = 16'hFFFF;
      cfg.pause_threshold[port] = '1;
      drain_rate[port]          = 32'hFFFF << 4;
      use_voq(port, port % CLASSES, port, -1, CREDIT - OVERHEAD, 1);
    end
    run(2000);
    window_on    = 1'b1;
    credits_total = 0;
    last_credit  = -1;
    run(window);
    window_on = 1'b0;
    if (credits_total < window / 16) begin
      error($sformatf("%0d credits in %0d cycles", credits_total, window));
    end
    if (max_gap > 16) begin
      error($sformatf("%0d cycles without a credit under full demand", max_gap));
    end
    $display("decision rate: %0d credits in %0d cycles, longest gap %0d, %0d issues cancelled",
             credits_total, window, max_gap, dut.u_account.cancelled_issues_r);
    report("pk_egr_sched_decision_rate", "fewer than one credit every 16 cycles");
  endtask

  // One port at the reset rate, threshold and page factor, fed 64-byte
  // packets by one source over a credit round trip of about 500 cycles (the
  // top-level fabric at 300 cycles of skew): the port keeps its line rate.
  // The buffer drains one 64-byte packet per cycle, a page each, as the host
  // bus does at 400 Gb/s.
  task automatic test_line_rate(longint warmup, longint window);
    real line;
    reset_all();
    ctl_delay              = 60;
    fab_delay              = 440;
    cfg.port_rate[5]       = PORT_RATE_RESET;
    cfg.pause_threshold[5] = PAUSE_THRESHOLD_RESET;
    drain_rate[5]          = 32'hFE00;
    refresh_interval       = 2000;
    use_voq(5, 2, 7, -1, 64, 1);
    run(warmup);
    window_on     = 1'b1;
    credits_total = 0;
    run(window);
    window_on = 1'b0;
    line      = real'(window) * (real'(PORT_RATE_RESET) / 256.0) / real'(CREDIT);
    if (real'(credits_total) < line * 0.99) begin
      error($sformatf("%0d credits in %0d cycles, %0.1f at the port rate", credits_total, window,
                      line));
    end
    $display("line rate: %0d credits in %0d cycles (%0.1f at the port rate), peak buffer %0d bytes",
             credits_total, window, line, occ_peak[5]);
    report("pk_egr_sched_line_rate", "port below its line rate at reset values");
  endtask

  // The review case: every source holds a small positive balance after a
  // 64-byte packet, the port stops draining, then each source sends a
  // 9,216-byte packet. The port never holds more than its threshold.
  task automatic test_pause();
    bit ok;
    reset_all();
    cfg.port_rate[3]       = 16'h5355;
    cfg.pause_threshold[3] = OCC_W'(65536);
    drain_rate[3]          = 32'h5355;
    refresh_interval       = 1000;
    for (int src = 0; src < DEVS; src++) begin
      use_voq(3, 0, src, 64, 64, 1);
    end
    run(6000);
    drain_off[3] = 1'b1;
    for (int src = 0; src < DEVS; src++) begin
      voq[3][0][src].backlog = MAX_PKT;
      voq[3][0][src].pkt_len = MAX_PKT;
    end
    run(20000);
    $display("pause: peak occupancy %0d of threshold %0d with the port stopped", occ_peak[3],
             cfg.pause_threshold[3]);
    // Idle credit comes back, the port drains, and everyone finishes
    drain_off[3] = 1'b0;
    return_idle  = 300;
    settle(400000, ok);
    if (!ok) begin
      error("sources did not finish after the port resumed");
    end
    converge(50000);
    for (int src = 0; src < DEVS; src++) begin
      if (voq[3][0][src].backlog != 0) begin
        error($sformatf("source %0d still holds %0d bytes", src, voq[3][0][src].backlog));
      end
    end
    check_accounts("pause");
    report("pk_egr_sched_pause", "pause bound or accounting broken");
  endtask

  // Random traffic on four ports with returns, credit backpressure and a
  // peer reset, then the credit invariant against the model.
  task automatic test_accounting(longint cycles);
    int     victim;
    longint reset_at;
    reset_all();
    cfg.page_factor  = 9'h004;
    return_idle      = 300;
    refresh_interval = 1500;
    credit_ready_pct = 70;
    for (int tc = 0; tc < CLASSES; tc++) begin
      cfg.quantum[tc] = 16'(CREDIT * (1 + tc % 3));
    end
    for (int port = 0; port < 4; port++) begin
      cfg.port_rate[port]       = 16'h2000;
      cfg.pause_threshold[port] = OCC_W'(60000);
      drain_rate[port]          = 32'h2400;
    end
    for (int index = 0; index < 48; index++) begin
      use_voq($urandom_range(0, 3), $urandom_range(0, 3), $urandom_range(0, DEVS - 1), 0, 0,
              $urandom_range(1, 8));
    end
    victim   = 5;
    reset_at = -1;
    for (longint cycle = 0; cycle < cycles; cycle += 100) begin
      run(100);
      refill_idle(40, 30000);
      if (reset_at < 0 && cycle >= cycles / 2) begin
        // Everything of the victim in flight is lost with the reset
        reset_at = now;
        dead[victim] = 1'b1;
        peer_reset_dev   <= DEV_W'(victim);
        peer_reset_valid <= 1'b1;
        tb_resets++;
        @(posedge clk);
        peer_reset_valid <= 1'b0;
        for (int index = arrival_q.size() - 1; index >= 0; index--) begin
          if (arrival_q[index].src == victim) begin
            arrival_q.delete(index);
          end
        end
        for (int index = msg_q.size() - 1; index >= 0; index--) begin
          if (int'(msg_q[index].msg.peer) == victim && !(index == 0 && presented_from_q)) begin
            msg_q.delete(index);
          end
        end
      end
      if (reset_at >= 0 && dead[victim] && now - reset_at > 3000) begin
        // The scheduler wrote off what the victim held and it starts afresh
        foreach (used_list[index]) begin
          int k;
          k = used_list[index];
          if (k % DEVS == victim) begin
            tb_written_off += voq[k/(CLASSES*DEVS)][(k/DEVS)%CLASSES][victim].issued -
                              voq[k/(CLASSES*DEVS)][(k/DEVS)%CLASSES][victim].consumed -
                              voq[k/(CLASSES*DEVS)][(k/DEVS)%CLASSES][victim].returned;
            tb_lost -= voq[k/(CLASSES*DEVS)][(k/DEVS)%CLASSES][victim].lost;
            voq[k/(CLASSES*DEVS)][(k/DEVS)%CLASSES][victim].issued   = 0;
            voq[k/(CLASSES*DEVS)][(k/DEVS)%CLASSES][victim].consumed = 0;
            voq[k/(CLASSES*DEVS)][(k/DEVS)%CLASSES][victim].returned = 0;
            voq[k/(CLASSES*DEVS)][(k/DEVS)%CLASSES][victim].bal      = 0;
            voq[k/(CLASSES*DEVS)][(k/DEVS)%CLASSES][victim].on       = 1'b0;
            voq[k/(CLASSES*DEVS)][(k/DEVS)%CLASSES][victim].count    = 0;
            voq[k/(CLASSES*DEVS)][(k/DEVS)%CLASSES][victim].lost     = 0;
          end
        end
        dead[victim] = 1'b0;
      end
    end
    drain_and_check("accounting", "traffic did not settle", 50000);
    $display("accounting: issued %0d consumed %0d returned %0d written off %0d bytes", tb_issued,
             tb_consumed, tb_returned, tb_written_off);
    report("pk_egr_sched_accounting", "credit invariant broken");
  endtask

  // Data cells, credits, returns, probes and settles are lost while random
  // traffic runs on four ports. Afterwards every port drains, what was lost
  // is settled exactly, lost credits reach their sources through the counts,
  // and no charge is left over.
  task automatic test_loss(longint cycles);
    reset_all();
    cfg.page_factor  = 9'h004;
    return_idle      = 300;
    refresh_interval = 1500;
    lose_data_pct    = 3;
    lose_credit_pct  = 3;
    lose_msg_pct     = 5;
    for (int port = 0; port < 4; port++) begin
      cfg.port_rate[port]       = 16'h2000;
      cfg.pause_threshold[port] = OCC_W'(60000);
      drain_rate[port]          = 32'h2400;
    end
    for (int index = 0; index < 48; index++) begin
      use_voq($urandom_range(0, 3), $urandom_range(0, 3), $urandom_range(0, DEVS - 1), 0, 0,
              $urandom_range(1, 8));
    end
    for (longint cycle = 0; cycle < cycles; cycle += 100) begin
      run(100);
      refill_idle(40, 30000);
    end
    lose_data_pct   = 0;
    lose_credit_pct = 0;
    lose_msg_pct    = 0;
    drain_and_check("loss", "traffic did not settle after the losses", 100000);
    $display("loss: %0d bytes lost, %0d settled, %0d probes, %0d settles sent", tb_lost,
             dut.u_account.settled_bytes_r, tb_probes, tb_settles);
    if (tb_lost == 0) begin
      error("the test lost nothing");
    end
    report("pk_egr_sched_loss", "lost credit not settled exactly");
  endtask

  // Sources on two ports send 3,000-byte packets in random backlogs, so most
  // backlogs end below zero, and each debt comes back as a negative return
  // while the last packets are still on the way and settles of the source
  // wait. Afterwards the accounts match the model, with the returns summed
  // as signed amounts, and nothing was settled. The ports keep their reset
  // thresholds, because the model charges a return at once and the unit a
  // few cycles later, so a credit issued between looks over a threshold
  // that binds.
  task automatic test_debt_return(longint cycles, int seed);
    // The stream restarts from the seed, so that the test sees the same
    // traffic whether it runs alone or after the others
    void'($urandom(seed));
    reset_all();
    return_idle = 300;
    return_debt = 1'b1;
    for (int port = 0; port < 2; port++) begin
      cfg.port_rate[port] = 16'h2000;
      drain_rate[port]    = 32'h2400;
    end
    for (int index = 0; index < 24; index++) begin
      use_voq($urandom_range(0, 1), $urandom_range(0, 3), $urandom_range(0, DEVS - 1), 0, 3000,
              $urandom_range(1, 8));
    end
    for (longint cycle = 0; cycle < cycles; cycle += 100) begin
      run(100);
      refill_idle(20, 20000);
    end
    drain_and_check("debt return", "traffic did not settle", 50000);
    $display("debt return: %0d negative returns, %0d bytes returned in all", debt_returns,
             tb_returned);
    if (debt_returns == 0) begin
      error("no backlog ended below zero");
    end
    report("pk_egr_sched_debt_return", "negative return not taken as a rise of the outstanding");
  endtask

  // 64-byte and 257-byte packets from eight sources to a port held in xoff.
  // The buffer bytes the port holds, in whole pages, never pass its
  // threshold, and after the port resumes every source finishes.
  task automatic test_pages();
    bit ok;
    reset_all();
    cfg.port_rate[5]       = 16'h5355;
    cfg.pause_threshold[5] = OCC_W'(65536);
    drain_rate[5]          = 32'h5355;
    refresh_interval       = 1000;
    for (int src = 0; src < 8; src++) begin
      use_voq(5, src % 2, src, -1, (src < 4) ? 64 : 257, 1);
    end
    run(3000);
    drain_off[5] = 1'b1;
    run(30000);
    $display("pages: peak %0d buffer bytes of threshold %0d with the port in xoff", occ_peak[5],
             cfg.pause_threshold[5]);
    if (occ_peak[5] < longint'(cfg.pause_threshold[5]) / 2) begin
      error($sformatf("port filled only %0d bytes while held", occ_peak[5]));
    end
    for (int src = 0; src < 8; src++) begin
      voq[5][src%2][src].backlog = 0;
    end
    drain_off[5] = 1'b0;
    return_idle  = 300;
    settle(400000, ok);
    if (!ok) begin
      error("sources did not finish after the port resumed");
    end
    converge(50000);
    check_accounts("pages");
    report("pk_egr_sched_pages", "page occupancy over the threshold");
  endtask

  // A reserved flow at a quarter of the port rate keeps its rate against an
  // overloading best-effort class, and admission refuses more than the port.
  task automatic test_reserved(longint window);
    longint got;
    reset_all();
    rsv_responses          = 0;
    cfg.page_factor        = 9'h000;
    cfg.port_rate[3]       = 16'h5355;
    cfg.pause_threshold[3] = OCC_W'(250000);
    drain_rate[3]          = 32'h5355;
    refresh_interval       = 2000;
    for (int src = 0; src < 8; src++) begin
      use_voq(3, 0, src, -1, 1024, 2);
    end
    use_voq(3, 5, 9, -1, 1024, 2);
    run(3000);
    // Setup of the reserved flow, then one the port cannot carry
    rsv_valid        <= 1'b1;
    rsv.release_flow <= 1'b0;
    rsv.flow         <= 6'd3;
    rsv.voq          <= VOQ_W'({10'(3), 3'(5)});
    rsv.peer         <= DEV_W'(9);
    rsv.rate         <= 16'h14D5;
    @(posedge clk);
    rsv.flow <= 6'd4;
    rsv.peer <= DEV_W'(10);
    rsv.rate <= 16'h4000;
    @(posedge clk);
    rsv_valid <= 1'b0;
    run(3000);
    voq[3][5][9].window = 0;
    window_on = 1'b1;
    run(window);
    window_on = 1'b0;
    if (rsv_responses != 2) begin
      error($sformatf("%0d reservation responses for two requests", rsv_responses));
    end
    got = voq[3][5][9].window;
    if (real'(got) < real'(window) * (real'(16'h14D5) / 256.0) / real'(CREDIT) * 0.97) begin
      error($sformatf("reserved flow got %0d credits in %0d cycles", got, window));
    end
    $display("reserved: %0d credits in %0d cycles for a quarter of the port", got, window);
    report("pk_egr_sched_reserved", "reserved rate not kept");
  endtask

  // A source that resets stops at once. Its messages and packets still on
  // the way reach the unit first, then the reset pulse follows.
  task automatic peer_reset(int src);
    bit busy;
    dead[src] = 1'b1;
    do begin
      @(posedge clk);
      busy = msg_valid && (int'(msg.peer) == src);
      foreach (msg_q[index]) begin
        if (int'(msg_q[index].msg.peer) == src) begin
          busy = 1'b1;
        end
      end
      foreach (arrival_q[index]) begin
        if (arrival_q[index].src == src) begin
          busy = 1'b1;
        end
      end
    end while (busy);
    peer_reset_dev   <= DEV_W'(src);
    peer_reset_valid <= 1'b1;
    tb_resets++;
    @(posedge clk);
    peer_reset_valid <= 1'b0;
  endtask

  // The restarted source begins a new session with nothing held, and what
  // its old session had outstanding is written off. Credits and probes of
  // the old session still on their way carry its epoch and are dropped.
  function automatic void restart_source(int src);
    credit_q = credit_q.find(entry) with (entry.src != src);
    foreach (used_list[index]) begin
      int k;
      int port;
      int tc;
      k    = used_list[index];
      port = k / (CLASSES * DEVS);
      tc   = (k / DEVS) % CLASSES;
      if (k % DEVS == src) begin
        tb_written_off += voq[port][tc][src].issued - voq[port][tc][src].consumed -
                          voq[port][tc][src].returned;
        tb_lost -= voq[port][tc][src].lost;
        voq[port][tc][src].issued   = 0;
        voq[port][tc][src].overdraft = 1'b0;
        voq[port][tc][src].consumed = 0;
        voq[port][tc][src].returned = 0;
        voq[port][tc][src].bal      = 0;
        voq[port][tc][src].on       = 1'b0;
        voq[port][tc][src].count    = 0;
        voq[port][tc][src].lost     = 0;
      end
    end
    dead[src] = 1'b0;
  endfunction

  // A settle of the old session, as a source sends it after one credit and
  // a largest packet
  task automatic send_old_settle(int port, int tc, int src);
    peer_msg_t m;
    m                              = '0;
    m.peer                         = DEV_W'(src);
    m.msg.msg_type                 = MSG_CREDIT_SETTLE;
    m.msg.port                     = PORT_W'(port);
    m.msg.tc                       = TC_W'(tc);
    {m.msg.reserved_tc, m.msg.tag} = CREDIT_COUNT_W'(1);
    m.msg.arg                      = 32'(CREDIT - WORST);
    send_later(m);
  endtask

  // Two resets of one source, the second before the unit has handled the
  // first: both during the table clear after reset, then the second during
  // the walk of the first while a settle of the old session waits in the
  // unit, then again with probe rounds short enough to fall in the walks.
  // The restarted source takes credits at once. Its counts start from zero,
  // nothing it takes is written off or settled, and no charge goes below
  // zero.
  task automatic test_double_reset(longint cycles);
    localparam int VICTIM = 6;
    longint got;
    reset_all(1'b0);
    ctl_delay         = 20;
    fab_delay         = 60;
    refresh_interval  = 64;
    return_idle       = 300;
    cfg.port_rate[0]  = 16'h8000;
    cfg.port_rate[13] = 16'h8000;
    drain_rate[0]     = 32'h9000;
    drain_rate[13]    = 32'h9000;
    use_voq(13, 7, VICTIM, -1, 0, 2);
    use_voq(0, 1, VICTIM, -1, 0, 2);
    use_voq(0, 3, VICTIM, 0, 0, 2);
    use_voq(13, 7, 3, -1, 0, 2);
    use_voq(13, 0, 9, -1, 0, 2);
    use_voq(0, 1, 11, -1, 0, 2);
    dead[VICTIM] = 1'b1;

    // Both resets during the table clear
    run(300);
    peer_reset(VICTIM);
    run(1200);
    peer_reset(VICTIM);
    if (dut.init_done) begin
      error("second reset after the table clear");
    end
    restart_source(VICTIM);
    run(cycles / 3);

    // The second reset during the walk of the first, with a settle of the
    // old session queued. The restarted source then takes a few credits on
    // the settled VOQ before the settle is due.
    send_old_settle(0, 3, VICTIM);
    peer_reset(VICTIM);
    run(40);
    if (int'(dut.walk_state_r) == 0 || int'(dut.walk_dev_r) != VICTIM) begin
      error("second reset outside the walk of the first");
    end
    peer_reset(VICTIM);
    restart_source(VICTIM);
    voq[0][3][VICTIM].backlog = 5000;
    run(cycles / 3);

    // Probe rounds shorter than the walks
    cfg.settle_wait = 16'd64;
    run(2000);
    peer_reset(VICTIM);
    run(20);
    peer_reset(VICTIM);
    restart_source(VICTIM);
    run(cycles / 3);

    drain_and_check("double_reset", "traffic did not settle", 50000);
    got = (voq[13][7][VICTIM].issued + voq[0][1][VICTIM].issued) / CREDIT;
    if (got == 0) begin
      error("the restarted source took no credit");
    end
    $display("double reset: %0d credits to the restarted source, %0d bytes written off, %0d probes",
             got, tb_written_off, tb_probes);
    report("pk_egr_sched_double_reset", "credit of the new session written off");
  endtask

  // One reservation request of the control plane
  task automatic rsv_request(int flow, int port, int tc, int src, bit release_flow);
    rsv_valid        <= 1'b1;
    rsv.release_flow <= release_flow;
    rsv.flow         <= RSV_FLOW_W'(flow);
    rsv.voq          <= VOQ_W'({10'(port), 3'(tc)});
    rsv.peer         <= DEV_W'(src);
    rsv.rate         <= 16'h0100;
    @(posedge clk);
    rsv_valid <= 1'b0;
  endtask

  function automatic bit flow_held(int flow, int src);
    return dut.u_rsv.flow_r[flow].valid && (int'(dut.u_rsv.flow_r[flow].peer) == src);
  endfunction

  // Waits for the end of every walk due for the source
  task automatic wait_walked(int src, longint limit);
    longint start;
    start = now;
    while ((dut.reset_block_r[src] || !dut.init_done) && now - start < limit) begin
      @(posedge clk);
    end
    if (dut.reset_block_r[src]) begin
      error($sformatf("walk of source %0d not ended after %0d cycles", src, limit));
    end
  endtask

  // Statuses of the watched source taken while its walk still has to pass
  // their port and class, during the table clear and during the steps
  int  watch_src;
  int  taken_in_clear;
  int  taken_ahead;

  always @(posedge clk) begin
    if (rst_n && watch_src >= 0 && dut.b_op_valid && !dut.walk_b && dut.msg_take &&
        dut.msg_flow && dut.msg.on && int'(dut.msg.port) < NOISE_PORT &&
        int'(dut.head.message.peer) == watch_src && dut.reset_block_r[watch_src]) begin
      if (!dut.init_done) begin
        taken_in_clear++;
      end else if (int'(dut.walk_state_r) == 2 && int'(dut.walk_dev_r) == watch_src &&
                   int'({dut.msg.port, dut.msg.tc}) > int'(dut.walk_step_r)) begin
        taken_ahead++;
      end
    end
  end

  // A source resets twice during the table clear after reset, and its
  // sessions each ask for credit on their own VOQ and set up their own
  // reserved flow. The walk runs after the clear. Later the source resets
  // under traffic, and its new session sends ON and a setup while the walk
  // runs ahead of them. Every flow status and setup of the current session
  // must outlive the walk, and nothing of an earlier session may.
  task automatic test_new_session(longint cycles);
    localparam int VICTIM = 5;
    reset_all(1'b0);
    ctl_delay         = 20;
    fab_delay         = 60;
    return_idle       = 300;
    taken_in_clear    = 0;
    taken_ahead       = 0;
    watch_src         = VICTIM;
    for (int port = 13; port < 16; port++) begin
      cfg.port_rate[port] = 16'h8000;
      drain_rate[port]    = 32'h9000;
    end
    use_voq(13, 4, VICTIM, -1, 0, 2);
    use_voq(15, 6, 3, -1, 0, 2);
    use_voq(13, 0, 9, -1, 0, 2);

    // Ports without a rate limit keep the operation pipeline busy, so that
    // walk steps take more than one cycle and statuses pass between them
    for (int port = 0; port < 6; port++) begin
      cfg.port_rate[port]       = 16'hFFFF;
      cfg.pause_threshold[port] = '1;
      drain_rate[port]          = 32'hFFFF << 4;
      use_voq(port, port % CLASSES, (port < 4) ? port : port + 2, -1, CREDIT - OVERHEAD, 1);
    end

    // Old session in the clear: ON for (13, 4) and flow 8
    run(100);
    rsv_request(8, 13, 4, VICTIM, 1'b0);
    run(100);
    peer_reset(VICTIM);
    restart_source(VICTIM);
    voq[13][4][VICTIM].backlog = 0;

    // Second session in the clear: ON for (14, 2) and flow 9
    use_voq(14, 2, VICTIM, -1, 0, 2);
    rsv_request(9, 14, 2, VICTIM, 1'b0);
    run(200);
    peer_reset(VICTIM);
    restart_source(VICTIM);
    voq[14][2][VICTIM].backlog = 0;

    // Current session in the clear: ON for (15, 6) and flow 10
    use_voq(15, 6, VICTIM, -1, 0, 2);
    rsv_request(10, 15, 6, VICTIM, 1'b0);
    run(200);
    if (dut.init_done) begin
      error("the sessions outlasted the table clear");
    end
    wait_walked(VICTIM, 20000);
    if (!flow_held(10, VICTIM)) begin
      error("flow 10 of the current session released by the walk after the clear");
    end
    if (flow_held(8, VICTIM) || flow_held(9, VICTIM)) begin
      error("a flow of an earlier session outlived the walk after the clear");
    end
    run(cycles / 2);
    if (voq[15][6][VICTIM].issued == 0) begin
      error("no credit for the ON taken during the table clear");
    end
    if (voq[13][4][VICTIM].issued != 0 || voq[14][2][VICTIM].issued != 0) begin
      error("credit for an ON of an earlier session");
    end

    // Reset under traffic. The old session holds flow 11 and ON for
    // (14, 2). The new session asks for (15, 6) again and sets up flow 13
    // as soon as the walk has started.
    voq[14][2][VICTIM].backlog = -1;
    rsv_request(11, 14, 2, VICTIM, 1'b0);
    run(2000);
    peer_reset(VICTIM);
    restart_source(VICTIM);
    voq[14][2][VICTIM].backlog = 0;
    while (!(int'(dut.walk_state_r) == 2 && int'(dut.walk_dev_r) == VICTIM)) begin
      @(posedge clk);
    end
    if (int'(dut.walk_step_r) >= 13) begin
      error($sformatf("walk already at step %0d when flow 13 was set up", dut.walk_step_r));
    end
    rsv_request(13, 15, 6, VICTIM, 1'b0);
    wait_walked(VICTIM, 20000);
    if (!flow_held(13, VICTIM)) begin
      error("flow 13 of the current session released by the walk");
    end
    if (flow_held(10, VICTIM) || flow_held(11, VICTIM)) begin
      error("a flow of an earlier session outlived the walk");
    end
    if (taken_in_clear == 0 || taken_ahead == 0) begin
      error($sformatf("ON of the current session taken %0d times in the clear and %0d ahead of the walk",
                      taken_in_clear, taken_ahead));
    end
    voq[15][6][VICTIM].window = 0;
    voq[14][2][VICTIM].window = 0;
    window_on = 1'b1;
    run(cycles / 2);
    window_on = 1'b0;
    if (voq[15][6][VICTIM].window == 0) begin
      error("no credit for the ON taken ahead of the walk");
    end
    if (voq[14][2][VICTIM].window != 0) begin
      error("credit for an ON of the session before the reset");
    end
    watch_src = -1;

    drain_and_check("new_session", "traffic did not settle", 50000);
    $display("new session: %0d and %0d ON taken in the clear and ahead of the walk, %0d credits to (15, 6) after the last walk",
             taken_in_clear, taken_ahead, voq[15][6][VICTIM].window);
    report("pk_egr_sched_new_session", "state of the current session cleared by the walk");
  endtask

  // Probes every few hundred cycles to sources that take credits about as
  // fast as the port decides, while the credit output is held back most of
  // the time. Credits of a probed VOQ then commit after its probe and leave
  // before it, and every message must still carry the count after it.
  task automatic test_probe_order(longint window);
    longint probes;
    reset_all();
    ctl_delay        = 20;
    fab_delay        = 20;
    credit_ready_pct = 25;
    cfg.page_factor  = 9'h000;
    cfg.settle_wait  = 16'd64;
    for (int src = 0; src < 2; src++) begin
      cfg.port_rate[src]       = 16'hFFFF;
      cfg.pause_threshold[src] = '1;
      drain_rate[src]          = 32'hFFFF << 4;
      use_voq(src, 0, src, -1, CREDIT - OVERHEAD, 1);
    end
    run(2000);
    probes = tb_probes;
    run(window);
    probes = tb_probes - probes;
    $display("probe order: %0d probes and %0d credits in %0d cycles", probes, credits_total,
             window);
    if (probes < window / 1000) begin
      error($sformatf("only %0d probes in %0d cycles", probes, window));
    end
    report("pk_egr_sched_probe_order", "probe count older than a credit sent before it");
  endtask

  // Sources whose ON says that one credit covers the lack get one credit
  // each, without the overdraft right, and their bits are cleared after it.
  // Each holds K x 2,048 bytes of charge, at least a credit. A source whose
  // ON says more gets credits with the right until its OFF, each charged
  // with the last-packet term.
  function automatic longint floor_charge(longint outstanding);
    longint charge;
    charge = charge_of(outstanding) - MAX_PKT;
    return (charge < CREDIT) ? CREDIT : charge;
  endfunction

  task automatic test_single(longint window);
    peer_msg_t m;
    longint    expected;
    reset_all();
    cfg.port_rate[5] = 16'hFFFF;
    for (int src = 0; src < 4; src++) begin
      use_voq(5, 1, src, 0, 64, 1);
      m         = status_msg(5, 1, src, 1'b1);
      m.msg.arg = 32'd1;
      send_later(m);
    end
    run(window);
    for (int src = 0; src < 4; src++) begin
      if (voq[5][1][src].issued != CREDIT || voq[5][1][src].rights != 0) begin
        error($sformatf("source %0d got %0d bytes of credit, %0d with the right, for one ON that asked one",
                        src, voq[5][1][src].issued, voq[5][1][src].rights));
      end
    end
    expected = 4 * floor_charge(CREDIT);
    if (longint'(dut.u_account.expo_r[5]) != expected) begin
      error($sformatf("charge of port 5 %0d after single credits, model %0d", dut.u_account.expo_r[5],
                      expected));
    end
    m = status_msg(5, 1, 0, 1'b1);
    send_later(m);
    run(window);
    m = status_msg(5, 1, 0, 1'b0);
    send_later(m);
    run(window);
    $display("single: %0d credits to the source that asked for more, %0d with the right",
             voq[5][1][0].issued / CREDIT, voq[5][1][0].rights);
    if (voq[5][1][0].rights < 2 || voq[5][1][0].rights != voq[5][1][0].issued / CREDIT - 1) begin
      error($sformatf("source 0 got %0d credits with the right of %0d after an ON without the flag",
                      voq[5][1][0].rights, voq[5][1][0].issued / CREDIT));
    end
    expected = 3 * floor_charge(CREDIT) + charge_of(voq[5][1][0].issued);
    if (longint'(dut.u_account.expo_r[5]) != expected) begin
      error($sformatf("charge of port 5 %0d with the right, model %0d", dut.u_account.expo_r[5],
                      expected));
    end

    // Source 0 returns all it holds, which ends its overdraft flag, so the
    // one credit of its next single ON is charged without the term
    m           = '0;
    m.peer      = DEV_W'(0);
    m.msg.msg_type = MSG_CREDIT_RET;
    m.msg.port  = PORT_W'(5);
    m.msg.tc    = TC_W'(1);
    m.msg.arg   = 32'(voq[5][1][0].issued);
    voq[5][1][0].bal = 0;
    send_later(m);
    run(window);
    m         = status_msg(5, 1, 0, 1'b1);
    m.msg.arg = 32'd1;
    send_later(m);
    run(window);
    expected = 4 * floor_charge(CREDIT);
    if (longint'(dut.u_account.expo_r[5]) != expected) begin
      error($sformatf("charge of port 5 %0d after a full return and a single credit, model %0d",
                      dut.u_account.expo_r[5], expected));
    end

    // A negative return of source 1 raises its outstanding to 3,048 and
    // sets the flag, so its charge takes the term
    m           = '0;
    m.peer      = DEV_W'(1);
    m.msg.msg_type = MSG_CREDIT_RET;
    m.msg.port  = PORT_W'(5);
    m.msg.tc    = TC_W'(1);
    m.msg.arg   = -32'sd1000;
    send_later(m);
    run(window);
    expected = 3 * floor_charge(CREDIT) + charge_of(CREDIT + 1000);
    if (longint'(dut.u_account.expo_r[5]) != expected) begin
      error($sformatf("charge of port 5 %0d after a negative return, model %0d", dut.u_account.expo_r[5],
                      expected));
    end
    report("pk_egr_sched_single", "single credit, clear or charge differ from the rule");
  endtask

  // Responses of the two setups above
  int rsv_responses;
  always @(posedge clk) begin
    if (rst_n && rsv_rsp_valid) begin
      rsv_responses++;
      if (rsv_rsp.flow == 6'd3 && !rsv_rsp.granted) begin
        error("reserved flow within the port rate refused");
      end
      if (rsv_rsp.flow == 6'd4 && rsv_rsp.granted) begin
        error("reserved flow beyond the port rate granted");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  longint watchdog_limit;

  initial begin
    int    seed;
    string only;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("test=%s", only)) begin
      only = "all";
    end
    void'($urandom(seed));
    errors          = 0;
    reported_errors = 0;
    rsv_responses   = 0;
    watch_src       = -1;
    watchdog_limit  = 4000000;
    if (only == "all" || only == "fairness") begin
      test_fairness(40000, 30000, 7);
    end
    if (only == "all" || only == "decision") begin
      test_decision_rate(20000);
    end
    if (only == "all" || only == "line_rate") begin
      test_line_rate(20000, 100000);
    end
    if (only == "all" || only == "pause") begin
      test_pause();
    end
    if (only == "all" || only == "accounting") begin
      test_accounting(120000);
    end
    if (only == "all" || only == "loss") begin
      test_loss(100000);
    end
    if (only == "all" || only == "pages") begin
      test_pages();
    end
    if (only == "all" || only == "reserved") begin
      test_reserved(60000);
    end
    if (only == "all" || only == "probe_order") begin
      test_probe_order(40000);
    end
    if (only == "all" || only == "double_reset") begin
      test_double_reset(40000);
    end
    if (only == "all" || only == "new_session") begin
      test_new_session(20000);
    end
    if (only == "all" || only == "single") begin
      test_single(3000);
    end
    if (only == "all" || only == "debt_return") begin
      test_debt_return(150000, seed);
    end
    // The Makefile tells a known failure by its check's line, so the last
    // line says whether every error belongs to a check named above
    if (errors == 0) begin
      $display("PASS pk_egr_sched seed=%0d", seed);
    end else if (errors == reported_errors) begin
      $display("FAIL pk_egr_sched: %0d errors, all in the checks above, seed=%0d", errors, seed);
    end else begin
      $display("FAIL pk_egr_sched: %0d errors, %0d outside the checks above, seed=%0d", errors,
               errors - reported_errors, seed);
    end
    $finish;
  end

  // A run that makes no progress fails
  longint total_cycles = 0;

  always @(posedge clk) begin
    total_cycles++;
    if (total_cycles > watchdog_limit) begin
      $display("FAIL pk_egr_sched: watchdog after %0d cycles", total_cycles);
      $finish;
    end
  end

endmodule
