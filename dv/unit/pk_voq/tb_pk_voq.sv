// =============================================================================
// tb_pk_voq.sv : credit counts, settles, returns, resets, moves and count wrap
// =============================================================================

`timescale 1ns / 1ps

module tb_pk_voq;
  import pk_pkg::*;

  localparam build_t BUILD = BUILD_DEFAULT;
  localparam int DEVS = BUILD.devices;
  localparam int VOQS = BUILD.voqs;
  localparam int CREDIT = CREDIT_BYTES;
  localparam int COUNT_MOD = 1 << CREDIT_COUNT_W;

  // Devices 1 to 3, ports 0 to 7 of each, on VOQ ports 8 x device + port
  localparam int FIRST_DEV = 1;
  localparam int TEST_DEVS = 3;
  localparam int TEST_PORTS = 8;
  localparam int RESET_DEV = 2;
  localparam int MESSAGES = 6000;

  // Count wrap: one VOQ of device 4 with a backlog of largest packets
  localparam int WRAP_DEV = FIRST_DEV + TEST_DEVS;
  localparam int WRAP_PORT = 0;
  localparam int WRAP_TC = 0;
  localparam int WRAP_CREDITS = COUNT_MOD + 256;
  localparam int WRAP_LENGTH = MAX_PKT_BYTES;
  localparam int WRAP_BACKLOG = 3;
  localparam int WRAP_HOLD = 8;

  // Two flushes on the way at once: one VOQ of device 5
  localparam int FLUSH_DEV = WRAP_DEV + 1;
  localparam int FLUSH_PORT = 5;
  localparam int FLUSH_TC = 3;

  // Messages of an ended session: credits of device 6 and flow status
  // toward device 7 in flight at a reset of their device
  localparam int CREDIT_DEV = FLUSH_DEV + 1;
  localparam int STATUS_DEV = CREDIT_DEV + 1;
  localparam int OLD_COUNT = 40;

  // Flushed mark of an empty VOQ: device 8
  localparam int MARK_DEV = STATUS_DEV + 1;
  localparam int MARK_LENGTH = 1000;

  // Eight resets of one device within one pass: device 9, or device 10
  // when the pass is about to visit device 9's VOQs
  localparam int GEN_DEV = STATUS_DEV + 2;
  localparam int GEN_RESETS = 8;

  // Flow status resends: VOQs of device 12, and of device 13 across a reset
  localparam int RESEND_DEV = GEN_DEV + 3;
  localparam int RESEND_RESET_DEV = RESEND_DEV + 1;
  localparam int RESEND_RTT = 400;
  localparam int RESEND_SLACK = 40;
  localparam int RESENDS = 2;
  localparam int RACE_OFFSETS = 12;

  // VOQ port moves between device 14 and device 15
  localparam int MOVE_DEV = RESEND_RESET_DEV + 1;
  localparam int MOVE_NEW_DEV = MOVE_DEV + 1;
  localparam int MOVE_LENGTH = 1000;

  // Reset values: VOQ port 0 keeps its reset pair, device 0 port 0, and
  // every other VOQ port still at reset is parked on port 31 of device 0.
  // A table read answers within six cycles of the held request, which is
  // seven after the edge that takes it.
  localparam int VOQ_PORTS = BUILD.voq_ports;
  localparam int SPARE_DEV = 0;
  localparam int SPARE_PORT = EGR_PORTS - 1;
  localparam int READ_CYCLES = 6 + 1;

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  regs_cfg_t              cfg;
  regs_cmd_t              cmd;
  logic                   tbl_valid;
  tbl_req_t               tbl_req;
  tbl_rsp_t               tbl_rsp;
  logic                   enq_valid;
  logic                   enq_ready;
  enq_req_t               enq;
  logic                   desc_valid;
  desc_enq_t              desc;
  logic                   burst_req_valid;
  logic                   burst_req_ready;
  burst_req_t             burst_req;
  logic                   burst_valid;
  burst_t                 burst;
  logic                   rpt_valid;
  burst_rpt_t             rpt;
  logic                   elig_valid;
  elig_evt_t              elig;
  logic                   msg_in_valid;
  logic                   msg_in_ready;
  peer_msg_t              msg_in;
  logic                   msg_out_valid;
  logic                   msg_out_ready;
  peer_msg_t              msg_out;
  logic                   peer_reset_valid;
  logic       [DEV_W-1:0] peer_reset_dev;
  voq_stats_t             stats;

  pk_voq #(
    .BUILD(BUILD)
  ) u_dut (
    .i_clk             (clk),
    .i_rst_n           (rst_n),
    .i_cfg             (cfg),
    .i_cmd             (cmd),
    .i_tbl_valid       (tbl_valid),
    .i_tbl_req         (tbl_req),
    .o_tbl_rsp         (tbl_rsp),
    .i_enq_valid       (enq_valid),
    .o_enq_ready       (enq_ready),
    .i_enq             (enq),
    .o_desc_valid      (desc_valid),
    .i_desc_ready      (1'b1),
    .o_desc            (desc),
    .i_burst_req_valid (burst_req_valid),
    .o_burst_req_ready (burst_req_ready),
    .i_burst_req       (burst_req),
    .o_burst_valid     (burst_valid),
    .i_burst_ready     (1'b1),
    .o_burst           (burst),
    .i_rpt_valid       (rpt_valid),
    .i_rpt             (rpt),
    .o_elig_valid      (elig_valid),
    .o_elig            (elig),
    .i_ctl_msg_valid   (msg_in_valid),
    .o_ctl_msg_ready   (msg_in_ready),
    .i_ctl_msg         (msg_in),
    .o_ctl_msg_valid   (msg_out_valid),
    .i_ctl_msg_ready   (msg_out_ready),
    .o_ctl_msg         (msg_out),
    .i_voq_rsv_valid   (1'b0),
    .i_voq_rsv         ('0),
    .i_peer_synced     ({DEVS{1'b1}}),
    .i_peer_reset_valid(peer_reset_valid),
    .i_peer_reset_dev  (peer_reset_dev),
    .o_stats           (stats)
  );

  // ---------------------------------------------------------------------------
  // Reference model of an empty VOQ at the source
  // ---------------------------------------------------------------------------

  // Per VOQ: the count held, whether it is known, the balance, the bytes
  // returned, and every state a settle may report. A probe that merges with
  // a neighbouring credit of its VOQ reports the state after both, so every
  // state counts. The destination side keeps its own count.
  int unsigned model_count   [VOQS];
  bit          model_unknown [VOQS];
  int          model_balance [VOQS];
  longint      model_returned[VOQS];
  int unsigned issued        [VOQS];
  bit          state_seen    [longint];
  longint      returned_seen [VOQS];
  int          errors;
  bit          credit_right = 1'b1;
  int          settles;
  bit          attr_written  [VOQ_PORTS];
  int          returns;

  function automatic int voq_of(int dev, int port, int tc);
    return ((dev * TEST_PORTS) + port) * CLASSES + tc;
  endfunction

  function automatic longint settle_key(int voq, int unsigned arg);
    return (longint'(voq) << 32) | longint'(arg);
  endfunction

  // Credit message with count c: the rule of the interface specification.
  // After a VOQ_ATTR write the first message sets the count, and a credit
  // adds one.
  function automatic void model_credit(int voq, int unsigned count, bit probe);
    int unsigned step;
    step = (count - model_count[voq]) % COUNT_MOD;
    if (model_unknown[voq]) begin
      model_unknown[voq] = 1'b0;
      model_count[voq]   = count;
      if (!probe) model_balance[voq] += CREDIT;
    end else if ((step >= 1) && (step <= COUNT_MOD / 2 - 1)) begin
      model_balance[voq] += CREDIT * step;
      model_count[voq] = count;
    end
    if (model_balance[voq] > CREDIT) begin
      model_returned[voq] += model_balance[voq] - CREDIT;
      model_balance[voq] = CREDIT;
    end
    state_seen[settle_key(voq, (model_count[voq]<<20)|(model_balance[voq]&32'hFFFFF))] = 1'b1;
  endfunction

  // Renewal at a peer reset: the old balance is written off, count zero
  function automatic void model_reset(int dev);
    for (int port = 0; port < TEST_PORTS; port++) begin
      for (int tc = 0; tc < CLASSES; tc++) begin
        int voq;
        voq                = voq_of(dev, port, tc);
        model_count[voq]   = 0;
        model_unknown[voq] = 1'b0;
        model_balance[voq] = 0;
        issued[voq]        = 0;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Message sink with random backpressure
  // ---------------------------------------------------------------------------

  // Messages toward the devices of the moves, kept for their own checks
  typedef struct {
    int        cycle;
    peer_msg_t msg;
  } sent_t;

  sent_t move_msgs[$];

  int unsigned ready_percent;
  bit          reset_done;
  int          reset_time;
  int          cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    msg_out_ready <= ($urandom_range(99) < ready_percent);
  end

  always @(posedge clk) begin
    if (rst_n && msg_out_valid && msg_out_ready) begin
      int dev;
      int voq;
      dev = int'(msg_out.peer);
      voq = voq_of(dev, int'(msg_out.msg.port), int'(msg_out.msg.tc));
      // Messages toward the devices of the moves are kept apart. Messages to
      // the reset device from before its reset are dropped by the unit.
      if (dev >= MOVE_DEV) begin
        move_msgs.push_back('{cycle, msg_out});
      end else if (msg_out.msg.msg_type == MSG_CREDIT_RET) begin
        returns++;
        if (!((dev == RESET_DEV) && reset_done)) begin
          returned_seen[voq] += longint'(msg_out.msg.arg);
        end
      end else if (msg_out.msg.msg_type == MSG_CREDIT_SETTLE) begin
        int unsigned reported;
        settles++;
        // Count from the count field, balance from the argument, which holds it
        // sign-extended from 20 bits
        reported = ({20'd0, msg_out.msg.reserved_tc, msg_out.msg.tag} << 20) | (msg_out.msg.arg & 32'hFFFFF);
        if (!state_seen.exists(settle_key(voq, reported)) ||
            (msg_out.msg.arg[31:20] != {12{msg_out.msg.arg[19]}})) begin
          errors++;
          $display("ERROR: settle %08x count %03x for VOQ %0d matches no state of the model",
                   msg_out.msg.arg, {msg_out.msg.reserved_tc, msg_out.msg.tag}, voq);
        end
      end
    end
  end

  // Flow status ON of one VOQ that leaves after a reset of its device, and
  // ON decided for it after that reset on either side
  int status_voq;
  bit status_after;
  int status_on_seen;
  int status_on_decided;

  always @(posedge clk) begin
    if (rst_n && status_after) begin
      if (msg_out_valid && msg_out_ready && (msg_out.msg.msg_type == MSG_FLOW_STATUS)
          && msg_out.msg.on
          && (voq_of(int'(msg_out.peer), int'(msg_out.msg.port), int'(msg_out.msg.tc)) == status_voq)) begin
        status_on_seen++;
      end
      if (u_dut.u_credit.c4_push && u_dut.u_credit.msg_in.status && u_dut.u_credit.msg_in.on
          && (voq_of(int'(u_dut.u_credit.msg_in.peer), int'(u_dut.u_credit.msg_in.port),
                     int'(u_dut.u_credit.msg_in.tc)) == status_voq)) begin
        status_on_decided++;
      end
      if (u_dut.u_enq.msg_push && u_dut.u_enq.msg_in_ready
          && (voq_of(int'(u_dut.u_enq.msg_in.peer), int'(u_dut.u_enq.msg_in.msg.port),
                     int'(u_dut.u_enq.msg_in.msg.tc)) == status_voq)) begin
        status_on_decided++;
      end
    end
  end

  // Cycle in which each flow status ON of the resend devices left
  int on_times[int][$];

  always @(posedge clk) begin
    if (rst_n && msg_out_valid && msg_out_ready && (msg_out.msg.msg_type == MSG_FLOW_STATUS)
        && msg_out.msg.on && (int'(msg_out.peer) >= RESEND_DEV)) begin
      on_times[voq_of(int'(msg_out.peer), int'(msg_out.msg.port), int'(msg_out.msg.tc))].push_back(
          cycle);
    end
  end

  function automatic int ons_between(int voq, int from, int to);
    int count;
    count = 0;
    if (on_times.exists(voq)) begin
      foreach (on_times[voq][i]) begin
        if ((on_times[voq][i] >= from) && (on_times[voq][i] < to)) count++;
      end
    end
    return count;
  endfunction

  // Credits that the credit side decides in the cycle of an enqueue to the
  // same VOQ
  int race_hits;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_credit.c4_valid && u_dut.u_credit.c4_fixup
        && (u_dut.u_credit.c4_kind == VOQ_OP_CREDIT) && (int'(u_dut.u_credit.c4_voq) >= voq_of(RESEND_DEV, 1, 0))
        && (int'(u_dut.u_credit.c4_voq) < voq_of(RESEND_DEV + 1, 0, 0))) begin
      race_hits++;
    end
  end

  // The slow sink must make the unit owe messages, or the owed path is not
  // exercised
  int owed;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_credit.c4_defer) owed++;
  end

  // Credits are taken in the cycle they are offered
  always @(posedge clk) begin
    if (rst_n && msg_in_valid && !msg_in_ready) begin
      errors++;
      $display("ERROR: credit message not taken at cycle %0d", cycle);
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer model
  // ---------------------------------------------------------------------------

  // Descriptors queue per VOQ as in pk_buf, and bursts wait for the
  // stimulus to dequeue and report them
  int     buf_lengths[int][$];
  burst_t bursts     [$];
  int     descs;
  int     credits_in;
  int     done_events;
  int     flush_reports;

  // Every burst carries its device's generation as it was when the burst
  // path read it, at most four cycles before the handover
  int     gen_model  [DEVS];
  int     gen_changed[DEVS];
  int     gen_tagged;

  always @(posedge clk) begin
    if (rst_n && desc_valid) begin
      buf_lengths[int'(desc.voq)].push_back(int'(desc.length));
      descs++;
    end
    if (rst_n && burst_valid) begin
      int dev;
      dev = int'(burst.dst_dev);
      if ((int'(burst.gen) != gen_model[dev] % 8) &&
          !((int'(burst.gen) == (gen_model[dev] + 7) % 8) && (cycle - gen_changed[dev] <= 4))) begin
        errors++;
        $display("ERROR: burst of VOQ %0d has generation %0d, device %0d is at %0d", burst.voq,
                 burst.gen, dev, gen_model[dev] % 8);
      end
      if (burst.gen != '0) gen_tagged++;
      bursts.push_back(burst);
    end
    if (rst_n && peer_reset_valid) begin
      gen_model[int'(peer_reset_dev)]++;
      gen_changed[int'(peer_reset_dev)] = cycle;
    end
    if (rst_n && u_dut.u_credit.o_credit_in) begin
      credits_in++;
    end
    if (rst_n && elig_valid && elig.burst_done) begin
      done_events++;
    end
    if (rst_n && u_dut.u_credit.o_flush_done) begin
      flush_reports++;
    end
  end

  // ---------------------------------------------------------------------------
  // Table access
  // ---------------------------------------------------------------------------

  // Writes other than MAP are answered by the unit, a VOQ_ATTR write once
  // its VOQ port's VOQs are renewed
  int table_wait;

  task automatic table_write(tbl_id_e id, int addr, logic [31:0] data);
    int start;
    @(posedge clk);
    tbl_valid        <= 1'b1;
    tbl_req.write    <= 1'b1;
    tbl_req.table_id <= id;
    tbl_req.addr     <= 16'(addr);
    tbl_req.wdata    <= data;
    start = cycle;
    @(posedge clk);
    tbl_valid <= 1'b0;
    if (id == TBL_MAP) begin
      repeat (3) @(posedge clk);
    end else begin
      do @(posedge clk); while (!tbl_rsp.valid);
    end
    table_wait = cycle - start;
  endtask

  // The count of every VOQ of the VOQ port is unknown after the write
  task automatic attr_write(int voq_port, int dev, int port);
    table_write(TBL_VOQ_ATTR, voq_port, {19'd0, 5'(port), 1'b0, 7'(dev)});
    for (int c = 0; c < CLASSES; c++) model_unknown[voq_port * CLASSES + c] = 1'b1;
    attr_written[voq_port] = 1'b1;
  endtask

  // One read of a table entry. A read that the unit leaves unanswered ends
  // after 64 cycles with answered clear, so the test goes on to report it.
  task automatic table_read(tbl_id_e id, int addr, output logic [31:0] data, output bit answered,
                            output int waited);
    @(posedge clk);
    tbl_valid        <= 1'b1;
    tbl_req.write    <= 1'b0;
    tbl_req.table_id <= id;
    tbl_req.addr     <= 16'(addr);
    tbl_req.wdata    <= '0;
    @(posedge clk);
    tbl_valid <= 1'b0;
    waited   = 0;
    answered = 1'b0;
    while (!answered && (waited < 64)) begin
      @(posedge clk);
      waited++;
      answered = tbl_rsp.valid;
    end
    data = tbl_rsp.rdata;
  endtask

  task automatic state_read(int voq, int word, output logic [31:0] data);
    @(posedge clk);
    tbl_valid        <= 1'b1;
    tbl_req.write    <= 1'b0;
    tbl_req.table_id <= TBL_VOQ_STATE;
    tbl_req.addr     <= {3'(word), 13'(voq)};
    tbl_req.wdata    <= '0;
    @(posedge clk);
    tbl_valid <= 1'b0;
    do @(posedge clk); while (!tbl_rsp.valid);
    data = tbl_rsp.rdata;
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  // The message port changes at the falling edge: one message or an idle
  // cycle per call
  task automatic drive_credit(int dev, int port, int tc, int unsigned count, bit probe);
    @(negedge clk);
    msg_in_valid        = 1'b1;
    msg_in              = '0;
    msg_in.peer         = DEV_W'(dev);
    msg_in.msg.msg_type = MSG_CREDIT;
    msg_in.msg.port     = PORT_W'(port);
    msg_in.msg.tc       = TC_W'(tc);
    {msg_in.msg.reserved_tc, msg_in.msg.tag} = 12'(count);
    msg_in.msg.arg      = probe ? 32'd0 : 32'd1;
    msg_in.msg.on       = !probe && credit_right;
  endtask

  task automatic send_credit(int dev, int port, int tc, int unsigned count, bit probe);
    drive_credit(dev, port, tc, count, probe);
    model_credit(voq_of(dev, port, tc), count, probe);
  endtask

  task automatic send_idle();
    @(negedge clk);
    msg_in_valid = 1'b0;
  endtask

  // One unicast enqueue, which returns once its descriptor has left
  task automatic enqueue_one(int voq, int length);
    int earlier;
    earlier = descs;
    @(negedge clk);
    enq_valid  = 1'b1;
    enq        = '0;
    enq.voq    = VOQ_W'(voq);
    enq.length = LEN_W'(length);
    enq.pages  = PKT_PAGES_W'((length + PAGE_BYTES - 1) / PAGE_BYTES);
    enq.refs   = MC_REFS_W'(1);
    do @(posedge clk); while (!enq_ready);
    @(negedge clk);
    enq_valid = 1'b0;
    do @(posedge clk); while (descs == earlier);
  endtask

  // One burst request, which returns the burst handed to the buffer
  task automatic request_burst(int voq, output burst_t taken);
    @(negedge clk);
    burst_req_valid = 1'b1;
    burst_req       = '0;
    burst_req.voq   = VOQ_W'(voq);
    do @(posedge clk); while (!burst_req_ready);
    @(negedge clk);
    burst_req_valid = 1'b0;
    while (bursts.size() == 0) @(posedge clk);
    taken = bursts.pop_front();
  endtask

  // Dequeue and report as pk_buf does: a burst pops whole packets while its
  // balance is positive and each packet costs less than the balance or the
  // burst has the overdraft right, a flush pops them all. Returns once the
  // credit side has decided the report.
  task automatic report_burst(burst_t taken, output int packets, output int cost);
    int voq;
    int balance;
    int bytes;
    int earlier;
    voq     = int'(taken.voq);
    balance = int'(taken.balance);
    packets = 0;
    bytes   = 0;
    cost    = 0;
    while ((buf_lengths[voq].size() != 0) && (taken.flush || ((balance > 0) && (taken.right ||
           (buf_lengths[voq][0] + int'(PKT_OVERHEAD_RESET) < balance))))) begin
      int length;
      length = buf_lengths[voq].pop_front();
      packets++;
      bytes += length;
      cost += length + int'(PKT_OVERHEAD_RESET);
      balance -= length + int'(PKT_OVERHEAD_RESET);
    end
    earlier = taken.flush ? flush_reports : done_events;
    @(negedge clk);
    rpt_valid   = 1'b1;
    rpt         = '0;
    rpt.voq     = taken.voq;
    rpt.packets = 16'(packets);
    rpt.bytes   = BYTES_W'(bytes);
    rpt.cost    = BYTES_W'(cost);
    rpt.empty   = (buf_lengths[voq].size() == 0);
    rpt.flush   = taken.flush;
    rpt.unfit   = !taken.flush && (balance > 0) && (buf_lengths[voq].size() != 0);
    rpt.head    = rpt.unfit ? PKT_COST_W'(buf_lengths[voq][0] + int'(PKT_OVERHEAD_RESET)) : '0;
    @(negedge clk);
    rpt_valid = 1'b0;
    if (taken.flush) begin
      do @(posedge clk); while (flush_reports == earlier);
    end else begin
      do @(posedge clk); while (done_events == earlier);
    end
  endtask

  // One register flush, which returns the flush handed to the buffer
  task automatic request_flush(int voq, output burst_t taken);
    @(negedge clk);
    cmd.flush_valid = 1'b1;
    cmd.flush_voq   = VOQ_W'(voq);
    @(negedge clk);
    cmd.flush_valid = 1'b0;
    while (bursts.size() == 0) @(posedge clk);
    taken = bursts.pop_front();
  endtask

  // One credit, which returns once the credit side has decided it
  task automatic credit_one(int dev, int port, int tc, int unsigned count);
    int earlier;
    earlier = credits_in;
    drive_credit(dev, port, tc, count, 1'b0);
    send_idle();
    do @(posedge clk); while (credits_in == earlier);
  endtask

  // One probe, which returns once the credit side has decided it
  task automatic credit_probe(int dev, int port, int tc, int unsigned count);
    int earlier;
    earlier = credits_in;
    drive_credit(dev, port, tc, count, 1'b1);
    send_idle();
    do @(posedge clk); while (credits_in == earlier);
  endtask

  // A settle of a count and a zero balance toward one VOQ since a cycle
  task automatic expect_settle(string when, int dev, int port, int tc, int unsigned count, int since);
    bit found;
    repeat (20) @(posedge clk);
    found = 1'b0;
    foreach (move_msgs[i]) begin
      if ((move_msgs[i].cycle >= since) && (move_msgs[i].msg.msg.msg_type == MSG_CREDIT_SETTLE)
          && (int'(move_msgs[i].msg.peer) == dev) && (int'(move_msgs[i].msg.msg.port) == port)
          && (int'(move_msgs[i].msg.msg.tc) == tc)
          && ({move_msgs[i].msg.msg.reserved_tc, move_msgs[i].msg.msg.tag} == 12'(count))
          && (move_msgs[i].msg.msg.arg == '0)) begin
        found = 1'b1;
      end
    end
    if (!found) begin
      errors++;
      $display("ERROR: %s: no settle of count %0d and balance 0 to port %0d class %0d of device %0d",
               when, count, port, tc, dev);
    end
  endtask

  // A flow status OFF toward one VOQ since a cycle
  task automatic expect_off(string when, int dev, int port, int tc, int since);
    bit found;
    repeat (20) @(posedge clk);
    found = 1'b0;
    foreach (move_msgs[i]) begin
      if ((move_msgs[i].cycle >= since) && (move_msgs[i].msg.msg.msg_type == MSG_FLOW_STATUS)
          && !move_msgs[i].msg.msg.on && (int'(move_msgs[i].msg.peer) == dev)
          && (int'(move_msgs[i].msg.msg.port) == port) && (int'(move_msgs[i].msg.msg.tc) == tc)) begin
        found = 1'b1;
      end
    end
    if (!found) begin
      errors++;
      $display("ERROR: %s: no OFF to port %0d class %0d of device %0d", when, port, tc, dev);
    end
  endtask

  // Credit returns toward one VOQ of the devices of the moves since a cycle:
  // how many, and the sum of their arguments as two's complement
  task automatic move_returns(int dev, int port, int tc, int since, output int count,
                              output longint sum);
    count = 0;
    sum   = 0;
    foreach (move_msgs[i]) begin
      if ((move_msgs[i].cycle >= since) && (move_msgs[i].msg.msg.msg_type == MSG_CREDIT_RET)
          && (int'(move_msgs[i].msg.peer) == dev) && (int'(move_msgs[i].msg.msg.port) == port)
          && (int'(move_msgs[i].msg.msg.tc) == tc)) begin
        count++;
        sum += longint'(signed'(move_msgs[i].msg.msg.arg));
      end
    end
  endtask

  // Exactly one return of the given amount toward one VOQ since a cycle, or
  // none for amount zero
  task automatic expect_return(string when, int dev, int port, int tc, longint amount, int since);
    int     count;
    longint sum;
    repeat (20) @(posedge clk);
    move_returns(dev, port, tc, since, count, sum);
    if ((amount == 0) ? (count != 0) : ((count != 1) || (sum != amount))) begin
      errors++;
      $display("ERROR: %s: %0d returns of %0d bytes in all to port %0d class %0d of device %0d, expected %0d bytes",
               when, count, sum, port, tc, dev, amount);
    end
  endtask

  // Exactly one flow status ON with the given argument toward one VOQ of the
  // devices of the moves since a cycle
  task automatic expect_on(string when, int dev, int port, int tc, int arg, int since);
    expect_ons(when, dev, port, tc, 1, arg, since);
  endtask

  // A number of flow status ON messages, each with the given argument
  task automatic expect_ons(string when, int dev, int port, int tc, int expected, int arg, int since);
    int count;
    repeat (20) @(posedge clk);
    count = 0;
    foreach (move_msgs[i]) begin
      if ((move_msgs[i].cycle >= since) && (move_msgs[i].msg.msg.msg_type == MSG_FLOW_STATUS)
          && move_msgs[i].msg.msg.on && (int'(move_msgs[i].msg.peer) == dev)
          && (int'(move_msgs[i].msg.msg.port) == port) && (int'(move_msgs[i].msg.msg.tc) == tc)) begin
        count++;
        if (move_msgs[i].msg.msg.arg != 32'(arg)) begin
          errors++;
          $display("ERROR: %s: ON with argument %0d, expected %0d", when, move_msgs[i].msg.msg.arg, arg);
        end
      end
    end
    if (count != expected) begin
      errors++;
      $display("ERROR: %s: %0d ON messages to port %0d class %0d of device %0d, expected %0d", when,
               count, port, tc, dev, expected);
    end
  endtask

  // ON messages sent to one port and class of the new device of the moves
  function automatic int move_ons(int port, int tc);
    int count;
    count = 0;
    foreach (move_msgs[i]) begin
      if ((move_msgs[i].msg.msg.msg_type == MSG_FLOW_STATUS) && move_msgs[i].msg.msg.on
          && (int'(move_msgs[i].msg.peer) == MOVE_NEW_DEV) && (int'(move_msgs[i].msg.msg.port) == port)
          && (int'(move_msgs[i].msg.msg.tc) == tc)) begin
        count++;
      end
    end
    return count;
  endfunction

  // One peer-reset pulse, driven at the falling edge
  task automatic reset_device(int dev);
    @(negedge clk);
    peer_reset_valid = 1'b1;
    peer_reset_dev   = DEV_W'(dev);
    @(negedge clk);
    peer_reset_valid = 1'b0;
  endtask

  task automatic check_burst(string when, burst_t taken, int balance);
    if (taken.flush || (taken.balance != balance)) begin
      errors++;
      $display("ERROR: %s: burst with flush %0d and balance %0d, model balance %0d", when,
               taken.flush, int'(taken.balance), balance);
    end
  endtask

  // Credit identity and totals of one VOQ against the model
  task automatic check_totals(string when, int voq, int balance, longint credited,
                              longint consumed, longint returned, int unsigned count);
    logic [31:0] word_balance;
    logic [31:0] word_credited;
    logic [31:0] word_consumed;
    logic [31:0] word_returned;
    logic [31:0] word_count;
    state_read(voq, 2, word_balance);
    state_read(voq, 3, word_credited);
    state_read(voq, 4, word_consumed);
    state_read(voq, 5, word_returned);
    state_read(voq, 7, word_count);
    if ((word_credited[23:0] - word_consumed[23:0] - word_returned[23:0]) != word_balance[23:0]) begin
      errors++;
      $display("ERROR: %s: credited %06x - consumed %06x - returned %06x is not balance %06x", when,
               word_credited[23:0], word_consumed[23:0], word_returned[23:0], word_balance[23:0]);
    end
    if (($signed(word_balance[23:0]) != balance) || (word_credited[23:0] != 24'(credited))
        || (word_consumed[23:0] != 24'(consumed)) || (word_returned[23:0] != 24'(returned))
        || (word_count != count)) begin
      errors++;
      $display("ERROR: %s: balance %0d credited %06x consumed %06x returned %06x count %0d,",
               when, $signed(word_balance[23:0]), word_credited[23:0], word_consumed[23:0],
               word_returned[23:0], word_count);
      $display("       model %0d %06x %06x %06x %0d", balance, 24'(credited), 24'(consumed),
               24'(returned), count);
    end
  endtask

  initial begin
    int unsigned        seed;
    int                 dev;
    int                 port;
    int                 tc;
    int                 voq;
    int                 kind;
    logic        [31:0] data;
    int                 wrap_balance;
    longint             wrap_credited;
    longint             wrap_consumed;
    int                 wrap_packets;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    cfg                 = '0;
    cfg.pkt_overhead    = PKT_OVERHEAD_RESET;
    cfg.status_interval = 16'hFFFF;
    cfg.rtt_interval    = 16'hFFFF;
    cmd                 = '0;
    enq_valid           = 1'b0;
    enq                 = '0;
    burst_req_valid     = 1'b0;
    burst_req           = '0;
    rpt_valid           = 1'b0;
    rpt                 = '0;
    descs               = 0;
    credits_in          = 0;
    done_events         = 0;
    flush_reports       = 0;
    tbl_valid           = 1'b0;
    tbl_req             = '0;
    msg_in_valid        = 1'b0;
    msg_in              = '0;
    peer_reset_valid    = 1'b0;
    peer_reset_dev      = '0;
    ready_percent       = 100;
    reset_done          = 1'b0;
    cycle               = 0;
    errors              = 0;
    settles             = 0;
    returns             = 0;
    owed                = 0;
    gen_tagged = 0;
    race_hits = 0;
    status_voq = -1;
    status_after = 1'b0;
    status_on_seen = 0;
    status_on_decided = 0;
    for (int d = 0; d < DEVS; d++) begin
      gen_model[d]   = 0;
      gen_changed[d] = 0;
    end
    for (int p = 0; p < VOQ_PORTS; p++) attr_written[p] = 1'b0;
    for (int v = 0; v < VOQS; v++) begin
      model_count[v]    = 0;
      model_unknown[v]  = 1'b0;
      model_balance[v]  = 0;
      model_returned[v] = 0;
      returned_seen[v]  = 0;
      issued[v]         = 0;
    end

    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    do @(posedge clk); while (!msg_in_ready);

    // Map the test devices and their ports
    for (dev = FIRST_DEV; dev < FIRST_DEV + TEST_DEVS; dev++) begin
      for (port = 0; port < TEST_PORTS; port++) begin
        table_write(TBL_MAP, dev * EGR_PORTS + port, 32'h8000 | 32'(dev * TEST_PORTS + port));
        attr_write(dev * TEST_PORTS + port, dev, port);
      end
    end

    // Credits, probes, repeats and lost credits in random order, with the
    // message sink slow enough to make the unit owe messages
    ready_percent = 30;
    for (int m = 0; m < MESSAGES; m++) begin
      if (m == MESSAGES / 2) begin
        // The reset device is quiet for its hold-off before it resets
        send_idle();
        repeat (200) @(posedge clk);
        reset_time = cycle;
        peer_reset_valid <= 1'b1;
        peer_reset_dev   <= DEV_W'(RESET_DEV);
        @(posedge clk);
        peer_reset_valid <= 1'b0;
        model_reset(RESET_DEV);
        reset_done = 1'b1;
      end
      dev  = FIRST_DEV + $urandom_range(TEST_DEVS - 1);
      port = $urandom_range(TEST_PORTS - 1);
      tc   = $urandom_range(CLASSES - 1);
      voq  = voq_of(dev, port, tc);
      kind = $urandom_range(99);
      if (kind < 55) begin
        issued[voq] = (issued[voq] + 1) % COUNT_MOD;
        send_credit(dev, port, tc, issued[voq], 1'b0);
      end else if (kind < 75) begin
        send_credit(dev, port, tc, issued[voq], 1'b1);
      end else if (kind < 85) begin
        // Overtaken or repeated
        send_credit(dev, port, tc, (issued[voq] + COUNT_MOD - $urandom_range(3)) % COUNT_MOD, 1'b0);
      end else if (kind < 92) begin
        // Lost on the way
        issued[voq] = (issued[voq] + 1) % COUNT_MOD;
        send_idle();
      end else begin
        // Back to back on one VOQ
        issued[voq] = (issued[voq] + 1) % COUNT_MOD;
        send_credit(dev, port, tc, issued[voq], 1'b0);
        issued[voq] = (issued[voq] + 1) % COUNT_MOD;
        send_credit(dev, port, tc, issued[voq], $urandom_range(1));
      end
      if ($urandom_range(3) == 0) send_idle();
    end

    // Every count reaches its VOQ once more, then the owed messages drain
    for (int d = FIRST_DEV; d < FIRST_DEV + TEST_DEVS; d++) begin
      for (int p = 0; p < TEST_PORTS; p++) begin
        for (int c = 0; c < CLASSES; c++) begin
          send_credit(d, p, c, issued[voq_of(d, p, c)], 1'b1);
        end
      end
    end
    send_idle();
    ready_percent = 100;
    repeat (4000) @(posedge clk);

    // Balances and counts against the model, returns on the devices that
    // did not reset
    for (dev = FIRST_DEV; dev < FIRST_DEV + TEST_DEVS; dev++) begin
      for (port = 0; port < TEST_PORTS; port++) begin
        for (tc = 0; tc < CLASSES; tc++) begin
          voq = voq_of(dev, port, tc);
          state_read(voq, 2, data);
          if ($signed(data[23:0]) != model_balance[voq]) begin
            errors++;
            $display("ERROR: VOQ %0d balance %0d, model %0d", voq, $signed(data[23:0]),
                     model_balance[voq]);
          end
          state_read(voq, 7, data);
          if (data != model_count[voq]) begin
            errors++;
            $display("ERROR: VOQ %0d count %0d, model %0d", voq, data, model_count[voq]);
          end
          state_read(voq, 6, data);
          if (data != 0) begin
            errors++;
            $display("ERROR: VOQ %0d still owes %0d bytes", voq, data);
          end
          if ((dev != RESET_DEV) && (returned_seen[voq] != model_returned[voq])) begin
            errors++;
            $display("ERROR: VOQ %0d returned %0d bytes, model %0d", voq, returned_seen[voq],
                     model_returned[voq]);
          end
        end
      end
    end

    if ((settles == 0) || (returns == 0) || (owed == 0)) begin
      errors++;
      $display("ERROR: %0d settles, %0d returns and %0d owed messages seen", settles, returns,
               owed);
    end

    // Count wrap. One credit at a time carries a VOQ with a backlog of
    // largest packets past 4,096 credits, and a burst request follows each
    // credit but the last few before the wrap, so that the balance is
    // positive when the credit with count zero meets K = 4,095.
    voq = voq_of(WRAP_DEV, WRAP_PORT, WRAP_TC);
    table_write(TBL_MAP, WRAP_DEV * EGR_PORTS + WRAP_PORT,
                32'h8000 | 32'(WRAP_DEV * TEST_PORTS + WRAP_PORT));
    attr_write(WRAP_DEV * TEST_PORTS + WRAP_PORT, WRAP_DEV, WRAP_PORT);
    wrap_balance  = 0;
    wrap_credited = 0;
    wrap_consumed = 0;
    wrap_packets  = 0;
    for (int credit = 1; credit <= WRAP_CREDITS; credit++) begin
      burst_t taken;
      int     packets;
      int     cost;
      int     earlier;
      while (buf_lengths[voq].size() < WRAP_BACKLOG) begin
        enqueue_one(voq, WRAP_LENGTH);
      end
      earlier = credits_in;
      drive_credit(WRAP_DEV, WRAP_PORT, WRAP_TC, credit % COUNT_MOD, 1'b0);
      send_idle();
      do @(posedge clk); while (credits_in == earlier);
      wrap_balance += CREDIT;
      wrap_credited += CREDIT;

      if ((credit <= COUNT_MOD - WRAP_HOLD) || (credit >= COUNT_MOD)) begin
        request_burst(voq, taken);
        if (taken.balance != ((wrap_balance > 0) ? wrap_balance : 0)) begin
          errors++;
          $display("ERROR: credit %0d: burst balance %0d, model %0d", credit, int'(taken.balance),
                   wrap_balance);
        end
        report_burst(taken, packets, cost);
        wrap_balance -= cost;
        wrap_consumed += cost;
        if (credit >= COUNT_MOD) begin
          wrap_packets += packets;
        end
      end

      if ((credit == COUNT_MOD - 1) || (credit == COUNT_MOD) || (credit == WRAP_CREDITS)) begin
        check_totals($sformatf("credit %0d", credit), voq, wrap_balance, wrap_credited,
                     wrap_consumed, 0, credit % COUNT_MOD);
      end
    end
    if (wrap_packets == 0) begin
      errors++;
      $display("ERROR: no packet dequeued in %0d credits after the count wrapped",
               WRAP_CREDITS - COUNT_MOD + 1);
    end

    // Two flushes of one VOQ on the way at once. Every burst handed over
    // while either is on the way takes no credit, whichever report arrives
    // first, and credit flows again once both have returned theirs. The
    // buffer serves the flushes and bursts in the order handed over.
    voq = voq_of(FLUSH_DEV, FLUSH_PORT, FLUSH_TC);
    table_write(TBL_MAP, FLUSH_DEV * EGR_PORTS + FLUSH_PORT,
                32'h8000 | 32'(FLUSH_DEV * TEST_PORTS + FLUSH_PORT));
    attr_write(FLUSH_DEV * TEST_PORTS + FLUSH_PORT, FLUSH_DEV, FLUSH_PORT);
    begin
      burst_t first_flush;
      burst_t second_flush;
      burst_t held_burst;
      burst_t later_burst;
      burst_t taken;
      int     packets;
      int     cost;

      repeat (4) enqueue_one(voq, 1000);
      request_flush(voq, first_flush);
      request_flush(voq, second_flush);
      if (!first_flush.flush || !second_flush.flush) begin
        errors++;
        $display("ERROR: flush requests of VOQ %0d handed over as bursts", voq);
      end

      // Both on the way
      credit_one(FLUSH_DEV, FLUSH_PORT, FLUSH_TC, 1);
      request_burst(voq, held_burst);
      check_burst("burst behind two flushes", held_burst, 0);

      // The first report returns the balance, the second flush is on the way
      report_burst(first_flush, packets, cost);
      repeat (2) enqueue_one(voq, 1100);
      credit_one(FLUSH_DEV, FLUSH_PORT, FLUSH_TC, 2);
      request_burst(voq, later_burst);
      check_burst("burst behind the second flush", later_burst, 0);
      report_burst(second_flush, packets, cost);

      // Packets that arrive after the flushes stay for later credit
      repeat (2) enqueue_one(voq, 1100);
      report_burst(held_burst, packets, cost);
      report_burst(later_burst, packets, cost);
      check_totals("after two flushes", voq, 0, 2 * CREDIT, 0, 2 * CREDIT, 2);
      if (returned_seen[voq] != 2 * CREDIT) begin
        errors++;
        $display("ERROR: VOQ %0d returned %0d bytes after two flushes, model %0d", voq,
                 returned_seen[voq], 2 * CREDIT);
      end

      credit_one(FLUSH_DEV, FLUSH_PORT, FLUSH_TC, 3);
      request_burst(voq, taken);
      check_burst("burst after both flush reports", taken, CREDIT);
      report_burst(taken, packets, cost);
      if (packets != 2) begin
        errors++;
        $display("ERROR: VOQ %0d dequeued %0d packets after both flush reports, model 2", voq,
                 packets);
      end
      check_totals("credit after two flushes", voq, CREDIT - cost, 3 * CREDIT, cost, 2 * CREDIT, 3);

      // Bursts and flushes after two more resets of the device carry its
      // new generation, and the reset of a device in the cycle of a burst
      // request leaves the old one on that burst
      for (int r = 0; r < 2; r++) begin
        @(negedge clk);
        peer_reset_valid = 1'b1;
        peer_reset_dev   = DEV_W'(FLUSH_DEV);
        @(negedge clk);
        peer_reset_valid = 1'b0;
      end
      repeat (2) enqueue_one(voq, 700);
      request_burst(voq, taken);
      if (int'(taken.gen) != 2) begin
        errors++;
        $display("ERROR: burst after two resets has generation %0d, expected 2", taken.gen);
      end
      report_burst(taken, packets, cost);
      request_flush(voq, taken);
      if (int'(taken.gen) != 2) begin
        errors++;
        $display("ERROR: flush after two resets has generation %0d, expected 2", taken.gen);
      end
      report_burst(taken, packets, cost);
      if (gen_tagged < 2) begin
        errors++;
        $display("ERROR: %0d bursts with a nonzero generation seen", gen_tagged);
      end
    end

    // A credit of the session between two resets is taken in the cycle
    // before the second reset, so it is still in the translation stages
    // when the reset arrives. It must not count in the new session, whose
    // first credit has count 1.
    voq = voq_of(CREDIT_DEV, 0, 0);
    table_write(TBL_MAP, CREDIT_DEV * EGR_PORTS, 32'h8000 | 32'(CREDIT_DEV * TEST_PORTS));
    attr_write(CREDIT_DEV * TEST_PORTS, CREDIT_DEV, 0);
    reset_device(CREDIT_DEV);
    credit_one(CREDIT_DEV, 0, 0, 1);
    drive_credit(CREDIT_DEV, 0, 0, OLD_COUNT, 1'b0);
    @(negedge clk);
    msg_in_valid     = 1'b0;
    peer_reset_valid = 1'b1;
    peer_reset_dev   = DEV_W'(CREDIT_DEV);
    @(negedge clk);
    peer_reset_valid = 1'b0;
    repeat (40) @(posedge clk);
    credit_one(CREDIT_DEV, 0, 0, 1);
    check_totals("first credit after a reset that met a credit in flight", voq, CREDIT, 2 * CREDIT,
                 0, CREDIT, 1);

    // With the message output stalled, an enqueue to an empty VOQ puts its
    // ON into the output register, and an enqueue to a second VOQ queues
    // its ON behind it. The device then resets. The offered ON may still
    // leave, but every ON of the second VOQ that leaves after the reset
    // must be one decided after it.
    table_write(TBL_MAP, STATUS_DEV * EGR_PORTS, 32'h8000 | 32'(STATUS_DEV * TEST_PORTS));
    attr_write(STATUS_DEV * TEST_PORTS, STATUS_DEV, 0);
    repeat (200) @(posedge clk);
    ready_percent = 0;
    repeat (2) @(posedge clk);
    enqueue_one(voq_of(STATUS_DEV, 0, 0), 500);
    enqueue_one(voq_of(STATUS_DEV, 0, 1), 500);
    repeat (10) @(posedge clk);
    status_voq   = voq_of(STATUS_DEV, 0, 1);
    status_after = 1'b1;
    reset_device(STATUS_DEV);
    repeat (2 * VOQS) @(posedge clk);
    ready_percent = 100;
    repeat (2000) @(posedge clk);
    if ((status_on_seen != status_on_decided) || (status_on_decided == 0)) begin
      errors++;
      $display("ERROR: %0d ON messages of VOQ %0d left after the reset of device %0d, %0d decided after it",
               status_on_seen, status_voq, STATUS_DEV, status_on_decided);
    end

    // Eight resets of one device in a row, which the pass meets before it
    // reaches an idle VOQ of the device that holds one credit. The pass
    // must still renew the VOQ, so that the next session starts from
    // count zero. The first credit after the VOQ_ATTR write sets the count
    // to 5 and adds one credit.
    begin
      int gen_dev;
      int start;
      start   = int'(u_dut.u_cin.pass_voq_r);
      gen_dev = ((start >= voq_of(GEN_DEV, 0, 0) - 16) && (start < voq_of(GEN_DEV, 0, 0) + CLASSES))
              ? GEN_DEV + 1 : GEN_DEV;
      voq = voq_of(gen_dev, 0, 0);
      table_write(TBL_MAP, gen_dev * EGR_PORTS, 32'h8000 | 32'(gen_dev * TEST_PORTS));
      attr_write(gen_dev * TEST_PORTS, gen_dev, 0);
      credit_one(gen_dev, 0, 0, 5);
      repeat (20) @(posedge clk);
      @(negedge clk);
      peer_reset_valid = 1'b1;
      peer_reset_dev   = DEV_W'(gen_dev);
      repeat (GEN_RESETS) @(negedge clk);
      peer_reset_valid = 1'b0;
      repeat (2 * VOQS) @(posedge clk);
      credit_one(gen_dev, 0, 0, 1);
      check_totals("first credit after eight resets", voq, CREDIT, 2 * CREDIT, 0, CREDIT, 1);
    end

    // Flow status resends. A VOQ that waits for credit with packets sends ON
    // again RESEND_RTT cycles after its wait began, twice in all, and any
    // credit, dequeue, flush or peer reset ends the wait. The waits that the
    // sections above left in the resend queue are checked first.
    cfg.rtt_interval = 16'(RESEND_RTT);
    cfg.sync_guard   = 16'(RESEND_RTT);
    repeat (4 * VOQS) @(posedge clk);
    for (int d = RESEND_DEV; d <= RESEND_RESET_DEV; d++) begin
      table_write(TBL_MAP, d * EGR_PORTS, 32'h8000 | 32'(d * TEST_PORTS));
      attr_write(d * TEST_PORTS, d, 0);
    end
    begin
      burst_t taken;
      int     packets;
      int     cost;
      int     start;
      int     waited;

      // Flushes that the peer-reset passes above asked for are reported first
      while (bursts.size() != 0) begin
        taken = bursts.pop_front();
        report_burst(taken, packets, cost);
      end

      // No credit: the first ON and three resends, each RESEND_RTT apart
      voq = voq_of(RESEND_DEV, 0, 0);
      enqueue_one(voq, 600);
      repeat ((RESENDS + 2) * RESEND_RTT) @(posedge clk);
      if (on_times[voq].size() != RESENDS + 1) begin
        errors++;
        $display("ERROR: VOQ %0d waiting for credit sent %0d ON, expected %0d", voq,
                 on_times[voq].size(), RESENDS + 1);
      end else begin
        for (int r = 1; r <= RESENDS; r++) begin
          if ((on_times[voq][r] - on_times[voq][r-1] < RESEND_RTT)
              || (on_times[voq][r] - on_times[voq][r-1] > RESEND_RTT + RESEND_SLACK)) begin
            errors++;
            $display("ERROR: VOQ %0d resent ON %0d cycles after the one before, interval %0d",
                     voq, on_times[voq][r] - on_times[voq][r-1], RESEND_RTT);
          end
        end
      end

      // A credit that leaves the VOQ eligible ends the wait
      voq = voq_of(RESEND_DEV, 0, 1);
      enqueue_one(voq, 600);
      repeat (RESEND_RTT / 2) @(posedge clk);
      credit_one(RESEND_DEV, 0, 1, 1);
      repeat (3 * RESEND_RTT) @(posedge clk);
      if (on_times[voq].size() != 1) begin
        errors++;
        $display("ERROR: VOQ %0d sent %0d ON with a credit taken, expected 1", voq,
                 on_times[voq].size());
      end
      request_burst(voq, taken);
      report_burst(taken, packets, cost);

      // A burst that leaves the VOQ waiting sends ON and starts a new wait:
      // no resend until RESEND_RTT after its report
      voq = voq_of(RESEND_DEV, 0, 2);
      repeat (3) enqueue_one(voq, 1500);
      repeat (RESEND_RTT / 2) @(posedge clk);
      credit_one(RESEND_DEV, 0, 2, 1);
      request_burst(voq, taken);
      report_burst(taken, packets, cost);
      start = cycle;
      repeat ((RESENDS + 2) * RESEND_RTT) @(posedge clk);
      if ((on_times[voq].size() != RESENDS + 2) || (ons_between(voq, 0, start + RESEND_RTT) != 2)) begin
        errors++;
        $display("ERROR: VOQ %0d sent %0d ON, %0d of them before %0d cycles after the report",
                 voq, on_times[voq].size(), ons_between(voq, 0, start + RESEND_RTT), RESEND_RTT);
      end

      // A wait that ends with the VOQ emptied by a burst sends no resend
      voq = voq_of(RESEND_DEV, 0, 3);
      repeat (2) enqueue_one(voq, 1500);
      credit_one(RESEND_DEV, 0, 3, 1);
      request_burst(voq, taken);
      report_burst(taken, packets, cost);
      start = cycle;
      enqueue_one(voq, 500);
      repeat (RESEND_RTT / 2) @(posedge clk);
      credit_one(RESEND_DEV, 0, 3, 2);
      request_burst(voq, taken);
      report_burst(taken, packets, cost);
      repeat (3 * RESEND_RTT) @(posedge clk);
      if (ons_between(voq, start, cycle) != 1) begin
        errors++;
        $display("ERROR: VOQ %0d sent %0d ON after its wait ended empty, expected 1", voq,
                 ons_between(voq, start, cycle));
      end

      // A flush ends the wait
      voq = voq_of(RESEND_DEV, 0, 4);
      enqueue_one(voq, 800);
      repeat (RESEND_RTT / 2) @(posedge clk);
      request_flush(voq, taken);
      report_burst(taken, packets, cost);
      repeat (3 * RESEND_RTT) @(posedge clk);
      if (on_times[voq].size() != 1) begin
        errors++;
        $display("ERROR: VOQ %0d sent %0d ON with a flush in its wait, expected 1", voq,
                 on_times[voq].size());
      end

      // A peer reset ends the wait. The pass renews the VOQ and flushes its
      // packet of the old session, so at most the renewal's ON leaves after
      // the reset and none after the flush.
      voq = voq_of(RESEND_RESET_DEV, 0, 0);
      enqueue_one(voq, 800);
      repeat (RESEND_RTT / 2) @(posedge clk);
      start = cycle;
      reset_device(RESEND_RESET_DEV);
      waited = 0;
      while (((bursts.size() == 0) || (int'(bursts[0].voq) != voq)) && (waited < 4 * VOQS)) begin
        @(posedge clk);
        waited++;
      end
      if (bursts.size() == 0) begin
        errors++;
        $display("ERROR: no flush of VOQ %0d after the reset of device %0d", voq, RESEND_RESET_DEV);
      end else begin
        taken = bursts.pop_front();
        report_burst(taken, packets, cost);
      end
      waited = cycle;
      repeat (3 * RESEND_RTT) @(posedge clk);
      if ((ons_between(voq, start, waited) > 1) || (ons_between(voq, waited, cycle) != 0)) begin
        errors++;
        $display("ERROR: VOQ %0d sent %0d ON between the reset and the flush report, %0d after",
                 voq, ons_between(voq, start, waited), ons_between(voq, waited, cycle));
      end

      // A wait of the new session gets its own resends
      start = cycle;
      enqueue_one(voq, 700);
      repeat ((RESENDS + 2) * RESEND_RTT) @(posedge clk);
      if (ons_between(voq, start, cycle) != RESENDS + 1) begin
        errors++;
        $display("ERROR: VOQ %0d sent %0d ON in a wait of the new session, expected %0d", voq,
                 ons_between(voq, start, cycle), RESENDS + 1);
      end

      // An enqueue to an empty VOQ at -7,308 bytes and a credit that leaves it
      // waiting, at every offset from the credit well ahead to well behind,
      // including the credit decided in the cycle of the enqueue. Either the
      // enqueue's wait or the credit's is resent, never both and never none.
      for (int p = 1; p < TEST_PORTS; p++) begin
        table_write(TBL_MAP, RESEND_DEV * EGR_PORTS + p, 32'h8000 | 32'(RESEND_DEV * TEST_PORTS + p));
        attr_write(RESEND_DEV * TEST_PORTS + p, RESEND_DEV, p);
      end
      for (int offset = -RACE_OFFSETS; offset <= RACE_OFFSETS; offset++) begin
        int race;
        int race_port;
        int race_tc;
        race      = offset + RACE_OFFSETS;
        race_port = 1 + race / CLASSES;
        race_tc   = race % CLASSES;
        voq       = voq_of(RESEND_DEV, race_port, race_tc);
        enqueue_one(voq, 100);
        enqueue_one(voq, MAX_PKT_BYTES);
        credit_one(RESEND_DEV, race_port, race_tc, 1);
        request_burst(voq, taken);
        report_burst(taken, packets, cost);
        repeat (20) @(posedge clk);
        start = cycle;
        fork
          begin
            repeat (RACE_OFFSETS + ((offset > 0) ? offset : 0)) @(posedge clk);
            enqueue_one(voq, 500);
          end
          begin
            repeat (RACE_OFFSETS - ((offset < 0) ? offset : 0)) @(posedge clk);
            credit_one(RESEND_DEV, race_port, race_tc, 2);
          end
        join
        repeat ((RESENDS + 2) * RESEND_RTT) @(posedge clk);
        if (ons_between(voq, start, cycle) != RESENDS + 1) begin
          errors++;
          $display("ERROR: VOQ %0d sent %0d ON with the credit %0d cycles after the enqueue, expected %0d",
                   voq, ons_between(voq, start, cycle), -offset, RESENDS + 1);
        end
      end
      if (race_hits == 0) begin
        errors++;
        $display("ERROR: no credit met an enqueue of its VOQ in one decision cycle");
      end
    end


    // VOQ port moves. VOQ port b serves port 3 of the new device up to
    // count 5 and moves away, and VOQ port a moves from port 0 of the move
    // device onto that pair. Credits of the old pair add nothing and get
    // OFF, its probes also a settle of their own count and a zero balance,
    // and the first credit of the new pair sets the count and adds one
    // credit.
    begin
      int          vp_a;
      int          vp_b;
      int          voq_a;
      int          voq_b;
      int          start;
      int          ons;
      logic [31:0] data;
      burst_t      taken;
      int          packets;
      int          cost;

      vp_a  = MOVE_DEV * TEST_PORTS;
      vp_b  = MOVE_DEV * TEST_PORTS + 1;
      voq_a = vp_a * CLASSES;
      voq_b = vp_b * CLASSES;
      table_write(TBL_MAP, MOVE_DEV * EGR_PORTS, 32'h8000 | 32'(vp_a));
      attr_write(vp_a, MOVE_DEV, 0);
      table_write(TBL_MAP, MOVE_NEW_DEV * EGR_PORTS + 3, 32'h8000 | 32'(vp_b));
      attr_write(vp_b, MOVE_NEW_DEV, 3);
      if (table_wait < CLASSES) begin
        errors++;
        $display("ERROR: VOQ_ATTR write answered after %0d cycles, before its %0d renewals", table_wait,
                 CLASSES);
      end
      for (int n = 1; n <= 5; n++) credit_one(MOVE_NEW_DEV, 3, 0, n);
      for (int n = 1; n <= 3; n++) credit_one(MOVE_DEV, 0, 0, n);
      check_totals("pair served before the moves", voq_b, CREDIT, 5 * CREDIT, 0, 4 * CREDIT, 5);
      check_totals("old pair before the moves", voq_a, CREDIT, 3 * CREDIT, 0, 2 * CREDIT, 3);

      // b leaves the pair by the procedure
      request_flush(voq_b, taken);
      report_burst(taken, packets, cost);
      attr_write(vp_b, MOVE_DEV, 6);
      table_write(TBL_MAP, MOVE_DEV * EGR_PORTS + 6, 32'h8000 | 32'(vp_b));
      table_write(TBL_MAP, MOVE_NEW_DEV * EGR_PORTS + 3, 32'h0);
      check_totals("VOQ port moved away", voq_b, 0, 5 * CREDIT, 0, 5 * CREDIT, 0);
      state_read(voq_b, 1, data);
      if (!data[29]) begin
        errors++;
        $display("ERROR: VOQ %0d count not marked unknown after its VOQ_ATTR write", voq_b);
      end

      // a moves onto it. A credit of the old pair through the old MAP entry
      // is not taken, and a probe of it gets a zero settle.
      request_flush(voq_a, taken);
      report_burst(taken, packets, cost);
      attr_write(vp_a, MOVE_NEW_DEV, 3);
      start = cycle;
      credit_one(MOVE_DEV, 0, 0, 4);
      expect_off("credit of the old pair", MOVE_DEV, 0, 0, start);
      check_totals("credit of the old pair after the write", voq_a, 0, 3 * CREDIT, 0, 3 * CREDIT, 0);
      start = cycle;
      credit_probe(MOVE_DEV, 0, 0, 4);
      expect_off("probe of the old pair", MOVE_DEV, 0, 0, start);
      expect_settle("probe of the old pair", MOVE_DEV, 0, 0, 4, start);
      table_write(TBL_MAP, MOVE_NEW_DEV * EGR_PORTS + 3, 32'h8000 | 32'(vp_a));
      table_write(TBL_MAP, MOVE_DEV * EGR_PORTS, 32'h0);

      // Through no MAP entry the same, and no VOQ changes
      start = cycle;
      credit_probe(MOVE_DEV, 0, 0, 5);
      expect_settle("probe of an unmapped pair", MOVE_DEV, 0, 0, 5, start);
      start = cycle;
      credit_one(MOVE_DEV, 0, 0, 6);
      expect_off("credit of an unmapped pair", MOVE_DEV, 0, 0, start);
      check_totals("credits of an unmapped pair", voq_a, 0, 3 * CREDIT, 0, 3 * CREDIT, 0);

      // The new pair's next credit sets the count and adds one credit
      credit_one(MOVE_NEW_DEV, 3, 0, 6);
      check_totals("first credit after the move", voq_a, CREDIT, 4 * CREDIT, 0, 3 * CREDIT, 6);
      credit_one(MOVE_NEW_DEV, 3, 0, 7);
      check_totals("second credit after the move", voq_a, CREDIT, 5 * CREDIT, 0, 4 * CREDIT, 7);
      state_read(voq_a, 1, data);
      if (data[29]) begin
        errors++;
        $display("ERROR: VOQ %0d count still unknown after a credit", voq_a);
      end

      // A probe first sets the count and adds nothing
      start = cycle;
      credit_probe(MOVE_NEW_DEV, 3, 1, 9);
      expect_settle("first probe after the move", MOVE_NEW_DEV, 3, 1, 9, start);
      credit_one(MOVE_NEW_DEV, 3, 1, 10);
      check_totals("credit after a first probe", voq_a + 1, CREDIT, CREDIT, 0, 0, 10);

      // The entry written again with its own value while a burst is out
      // renews nothing: the burst's report spends the balance, the count
      // stays known, and nothing is returned. The burst has the right, so it
      // takes three packets of 1,020 bytes from 2,048 and leaves -1,012 with
      // one packet queued, and that report alone sends ON.
      repeat (4) enqueue_one(voq_a + 2, MOVE_LENGTH);
      credit_one(MOVE_NEW_DEV, 3, 2, 1);
      request_burst(voq_a + 2, taken);
      check_burst("burst before the rewrite", taken, CREDIT);
      ons = move_ons(3, 2);
      start = cycle;
      attr_write(vp_a, MOVE_NEW_DEV, 3);
      report_burst(taken, packets, cost);
      repeat (20) @(posedge clk);
      if ((move_ons(3, 2) != ons + 1) || (packets != 3)) begin
        errors++;
        $display("ERROR: VOQ %0d sent %0d ON after a VOQ_ATTR write of its own value and took %0d packets",
                 voq_a + 2, move_ons(3, 2) - ons, packets);
      end
      expect_return("balance at a write of the same pair", MOVE_NEW_DEV, 3, 2, 0, start);
      check_totals("report after the rewrite", voq_a + 2, CREDIT - cost, CREDIT, cost, 0, 1);
      enqueue_one(voq_a + 2, MOVE_LENGTH);
      credit_one(MOVE_NEW_DEV, 3, 2, 2);
      request_burst(voq_a + 2, taken);
      check_burst("burst after the rewrite", taken, 2 * CREDIT - 3 * (MOVE_LENGTH + 20));
      report_burst(taken, packets, cost);
      if (packets != 2) begin
        errors++;
        $display("ERROR: VOQ %0d dequeued %0d packets after the rewrite, expected 2", voq_a + 2,
                 packets);
      end
    end

    // A debt goes back to the old pair at the move as a negative return.
    // VOQ port c takes one credit from port 1 of the move device and sends
    // a packet that costs more. The sink then stalls with messages queued,
    // and the write must wait for room rather than owe the return, which
    // would leave for the new pair. After a reset of the old device a debt
    // belongs to the ended session and nothing is returned.
    begin
      int     vp_c;
      int     vp_d;
      int     voq_c;
      int     voq_d;
      int     start;
      int     packets;
      int     cost;
      bit     answered;
      burst_t taken;

      vp_c  = MOVE_DEV * TEST_PORTS + 2;
      vp_d  = MOVE_DEV * TEST_PORTS + 3;
      voq_c = vp_c * CLASSES;
      voq_d = vp_d * CLASSES;
      table_write(TBL_MAP, MOVE_DEV * EGR_PORTS + 1, 32'h8000 | 32'(vp_c));
      attr_write(vp_c, MOVE_DEV, 1);
      credit_one(MOVE_DEV, 1, 0, 1);
      enqueue_one(voq_c, 3 * MOVE_LENGTH);
      request_burst(voq_c, taken);
      check_burst("burst into debt", taken, CREDIT);
      report_burst(taken, packets, cost);
      check_totals("debt before the move", voq_c, CREDIT - cost, CREDIT, cost, 0, 1);

      ready_percent = 0;
      for (int n = 1; n <= 4; n++) credit_one(MOVE_DEV, 7, 0, n);
      start    = cycle;
      answered = 1'b0;
      fork
        begin
          attr_write(vp_c, MOVE_NEW_DEV, 5);
          answered = 1'b1;
        end
      join_none
      repeat (200) @(posedge clk);
      if (answered) begin
        errors++;
        $display("ERROR: VOQ_ATTR write with a debt answered while the message queue was full");
      end
      ready_percent = 100;
      wait (answered);
      expect_return("debt at the move", MOVE_DEV, 1, 0, longint'(CREDIT - cost), start);
      check_totals("debt after the move", voq_c, 0, CREDIT, cost, longint'(CREDIT - cost), 0);

      table_write(TBL_MAP, MOVE_DEV * EGR_PORTS + 2, 32'h8000 | 32'(vp_d));
      attr_write(vp_d, MOVE_DEV, 2);
      credit_one(MOVE_DEV, 2, 0, 1);
      enqueue_one(voq_d, 3 * MOVE_LENGTH);
      request_burst(voq_d, taken);
      report_burst(taken, packets, cost);
      check_totals("debt before the reset", voq_d, CREDIT - cost, CREDIT, cost, 0, 1);
      start = cycle;
      reset_device(MOVE_DEV);
      attr_write(vp_d, MOVE_NEW_DEV, 6);
      expect_return("debt of an ended session", MOVE_DEV, 2, 0, 0, start);
      check_totals("move after a reset", voq_d, 0, CREDIT, cost, longint'(CREDIT - cost), 0);
    end

    // Overdraft right. Credits without the right let a packet go only when
    // it costs less than the balance. A burst that stops at a larger head
    // returns the whole balance and asks again, and a credit without the
    // right that leaves the VOQ short of credit asks again.
    begin
      int     vp_e;
      int     voq_e;
      int     start;
      int     packets;
      int     cost;
      burst_t taken;

      vp_e  = MOVE_DEV * TEST_PORTS + 4;
      voq_e = vp_e * CLASSES;
      table_write(TBL_MAP, MOVE_DEV * EGR_PORTS + 4, 32'h8000 | 32'(vp_e));
      attr_write(vp_e, MOVE_DEV, 4);
      credit_right = 1'b0;

      start = cycle;
      enqueue_one(voq_e, 1000);
      expect_on("enqueue of 1,000 bytes at balance zero", MOVE_DEV, 4, 0, 1, start);
      credit_one(MOVE_DEV, 4, 0, 1);
      request_burst(voq_e, taken);
      check_burst("credit without the right", taken, CREDIT);
      report_burst(taken, packets, cost);
      if (taken.right || (packets != 1)) begin
        errors++;
        $display("ERROR: burst with right %0d took %0d packets of 1,000 bytes at one credit", taken.right,
                 packets);
      end

      start = cycle;
      enqueue_one(voq_e, 3000);
      request_burst(voq_e, taken);
      check_burst("head larger than the balance", taken, CREDIT - cost);
      report_burst(taken, packets, cost);
      expect_return("unfit stop", MOVE_DEV, 4, 0, longint'(taken.balance), start);
      expect_on("unfit stop", MOVE_DEV, 4, 0, 0, start);
      check_totals("unfit stop", voq_e, 0, CREDIT, 1020, CREDIT - 1020, 1);

      credit_right = 1'b1;
      credit_one(MOVE_DEV, 4, 0, 2);
      request_burst(voq_e, taken);
      report_burst(taken, packets, cost);
      if (!taken.right || (packets != 1)) begin
        errors++;
        $display("ERROR: burst with right %0d took %0d packets of 3,000 bytes at one credit", taken.right,
                 packets);
      end
      check_totals("credit with the right", voq_e, CREDIT - 3020, 2 * CREDIT, 4040, CREDIT - 1020, 2);

      credit_right = 1'b0;
      enqueue_one(voq_e, 1500);
      enqueue_one(voq_e, 1500);
      start = cycle;
      credit_one(MOVE_DEV, 4, 0, 3);
      expect_on("credit without the right that leaves a lack", MOVE_DEV, 4, 0, 0, start);
      credit_right = 1'b1;
    end

    // Stops at the balance and the head, and the credit queue's flag. VOQ
    // port f starts empty at balance zero, and every packet costs its length
    // plus 20 bytes. An ON says one credit does when the backlog's length
    // plus 256 per packet, less the balance, is below 2,048.
    begin
      int     vp_f;
      int     voq_f;
      int     start;
      int     packets;
      int     cost;
      burst_t taken;

      vp_f  = MOVE_DEV * TEST_PORTS + 5;
      voq_f = vp_f * CLASSES;
      table_write(TBL_MAP, MOVE_DEV * EGR_PORTS + 5, 32'h8000 | 32'(vp_f));
      attr_write(vp_f, MOVE_DEV, 5);

      // 3,000 bytes at balance zero: ON saying one credit does not do, and
      // a credit with the right lets it go from 2,048 into a debt of 972
      credit_right = 1'b1;
      start = cycle;
      enqueue_one(voq_f, 3000);
      expect_on("enqueue of 3,000 bytes", MOVE_DEV, 5, 0, 0, start);
      credit_one(MOVE_DEV, 5, 0, 1);
      request_burst(voq_f, taken);
      report_burst(taken, packets, cost);
      check_totals("overdraft with the right", voq_f, CREDIT - 3020, CREDIT, 3020, 0, 1);

      // A burst that leaves the VOQ waiting asks again, whatever its right
      start = cycle;
      enqueue_one(voq_f, 1000);
      enqueue_one(voq_f, 2000);
      expect_on("enqueue of 1,000 bytes into a debt of 972", MOVE_DEV, 5, 0, 0, start);
      start = cycle;
      request_burst(voq_f, taken);
      check_burst("burst in debt", taken, 0);
      report_burst(taken, packets, cost);
      expect_on("burst in debt with the right", MOVE_DEV, 5, 0, 0, start);

      // A credit without the right: 1,076 bytes, lack 3,512 - 1,076, so ON
      // saying one credit does not do. The burst takes 1,020 and stops at
      // 2,020 with 56 left, which it returns with ON (lack 2,256).
      credit_right = 1'b0;
      start = cycle;
      credit_one(MOVE_DEV, 5, 0, 2);
      expect_on("credit without the right into a lack of 2,436", MOVE_DEV, 5, 0, 0, start);
      start = cycle;
      request_burst(voq_f, taken);
      check_burst("burst without the right", taken, 2 * CREDIT - 3020);
      report_burst(taken, packets, cost);
      if ((packets != 1) || taken.right) begin
        errors++;
        $display("ERROR: burst of 1,076 without the right took %0d packets, right %0d", packets, taken.right);
      end
      expect_return("unfit stop at 2,020", MOVE_DEV, 5, 0, 56, start);
      expect_on("unfit stop at 2,020", MOVE_DEV, 5, 0, 0, start);
      check_totals("unfit stop at 2,020", voq_f, 0, 2 * CREDIT, 4040, 56, 2);

      // A burst handed balance zero whose latest credit came without the
      // right asks again, because the scheduler cleared its bit
      start = cycle;
      request_burst(voq_f, taken);
      check_burst("burst at balance zero", taken, 0);
      report_burst(taken, packets, cost);
      expect_on("stop at balance zero without the right", MOVE_DEV, 5, 0, 0, start);

      // One credit without the right: 2,048 against a bound of 2,256, ON
      // saying one credit does, and the head of 2,020 goes
      start = cycle;
      credit_one(MOVE_DEV, 5, 0, 3);
      expect_on("credit without the right into a lack of 208", MOVE_DEV, 5, 0, 1, start);
      request_burst(voq_f, taken);
      report_burst(taken, packets, cost);
      check_totals("head of 2,020 at one credit", voq_f, 28, 3 * CREDIT, 6060, 56, 3);

      // Head of 3,020 at 28. A credit with the right taken during the burst
      // lets it go at the report, with no return.
      enqueue_one(voq_f, 3000);
      request_burst(voq_f, taken);
      credit_right = 1'b1;
      credit_one(MOVE_DEV, 5, 0, 4);
      start = cycle;
      report_burst(taken, packets, cost);
      expect_return("unfit stop after a credit with the right", MOVE_DEV, 5, 0, 0, start);
      expect_ons("unfit stop after a credit with the right", MOVE_DEV, 5, 0, 0, 0, start);
      request_burst(voq_f, taken);
      check_burst("burst after a credit with the right", taken, CREDIT + 28);
      report_burst(taken, packets, cost);
      if ((packets != 1) || !taken.right) begin
        errors++;
        $display("ERROR: burst after a credit with the right took %0d packets, right %0d", packets,
                 taken.right);
      end
      check_totals("head of 3,020 after a credit with the right", voq_f, CREDIT + 28 - 3020, 4 * CREDIT,
                   9080, 56, 4);

      // Head of 3,020 at 2,048 - 944 = 1,104 without the right: the enqueue
      // into the debt and the credit each send ON saying one credit does
      // not do. A credit without the right during the burst raises the
      // balance to 3,152, which covers the head, so the report neither
      // returns nor asks, and the credit's own ON says one credit does
      // (lack 3,256 - 3,152).
      credit_right = 1'b0;
      start = cycle;
      enqueue_one(voq_f, 3000);
      credit_one(MOVE_DEV, 5, 0, 5);
      expect_ons("enqueue into a debt and a credit into a lack of 2,152", MOVE_DEV, 5, 0, 2, 0, start);
      request_burst(voq_f, taken);
      check_burst("burst at 1,104 without the right", taken, 2 * CREDIT + 28 - 3020);
      start = cycle;
      credit_one(MOVE_DEV, 5, 0, 6);
      report_burst(taken, packets, cost);
      if (packets != 0) begin
        errors++;
        $display("ERROR: burst of 1,104 without the right took %0d packets of 3,020", packets);
      end
      expect_return("unfit stop after a credit that covers the head", MOVE_DEV, 5, 0, 0, start);
      expect_on("credit without the right into a lack of 104", MOVE_DEV, 5, 0, 1, start);
      check_totals("unfit stop after a credit that covers the head", voq_f, 3 * CREDIT + 28 - 3020,
                   6 * CREDIT, 9080, 56, 6);
      request_burst(voq_f, taken);
      report_burst(taken, packets, cost);
      check_totals("head of 3,020 at 3,152", voq_f, 3 * CREDIT + 28 - 6040, 6 * CREDIT, 12100, 56, 6);

      // Credit queue: of two messages of one VOQ, the flag of the further
      // count holds, whether they merge or not. The VOQ is empty at each
      // pair, so it keeps one credit and returns the rest, and each 100-byte
      // packet costs 120 of it: returns 2,180, then 1,928 + 2,048 twice.
      drive_credit(MOVE_DEV, 5, 0, 8, 1'b0);
      credit_right = 1'b1;
      drive_credit(MOVE_DEV, 5, 0, 7, 1'b0);
      send_idle();
      repeat (20) @(posedge clk);
      enqueue_one(voq_f, 100);
      request_burst(voq_f, taken);
      if (taken.right) begin
        errors++;
        $display("ERROR: right %0d after credits 8 without and 7 with the right", taken.right);
      end
      report_burst(taken, packets, cost);
      drive_credit(MOVE_DEV, 5, 0, 9, 1'b0);
      credit_right = 1'b0;
      drive_credit(MOVE_DEV, 5, 0, 10, 1'b0);
      send_idle();
      repeat (20) @(posedge clk);
      enqueue_one(voq_f, 100);
      request_burst(voq_f, taken);
      if (taken.right) begin
        errors++;
        $display("ERROR: right %0d after credits 9 with and 10 without the right", taken.right);
      end
      report_burst(taken, packets, cost);
      drive_credit(MOVE_DEV, 5, 0, 11, 1'b0);
      credit_right = 1'b1;
      drive_credit(MOVE_DEV, 5, 0, 12, 1'b0);
      send_idle();
      repeat (20) @(posedge clk);
      enqueue_one(voq_f, 100);
      request_burst(voq_f, taken);
      if (!taken.right) begin
        errors++;
        $display("ERROR: right %0d after credits 11 without and 12 with the right", taken.right);
      end
      report_burst(taken, packets, cost);

      // A VOQ_ATTR write of the pair already held keeps the balance and the
      // count, and returns nothing
      start = cycle;
      attr_write(vp_f, MOVE_DEV, 5);
      expect_return("VOQ_ATTR write of the same pair", MOVE_DEV, 5, 0, 0, start);
      check_totals("VOQ_ATTR write of the same pair", voq_f, CREDIT - 120, 12 * CREDIT, 12460,
                   56 + 2180 + 2 * (CREDIT - 120 + CREDIT), 12);
      credit_one(MOVE_DEV, 5, 0, 13);
      check_totals("credit after a write of the same pair", voq_f, CREDIT, 13 * CREDIT, 12460,
                   56 + 2180 + 3 * (CREDIT - 120) + 2 * CREDIT, 13);
    end

    // Flushed mark. A credit reaches the VOQ while its flush is on the way,
    // and a burst handed out behind the flush finds the VOQ empty. The
    // burst's report of no packet leaves the VOQ as the flush left it, so
    // VOQ_STATE word 1 still reads flushed and empty, and a credit of two
    // is returned whole. A packet that joins and leaves again ends the mark,
    // and the empty VOQ then keeps one credit of the next.
    begin
      int          voq_g;
      int          packets;
      int          cost;
      longint      returned;
      logic [31:0] data;
      burst_t      flush;
      burst_t      held;
      burst_t      taken;

      voq_g = voq_of(MARK_DEV, 0, 0);
      table_write(TBL_MAP, MARK_DEV * EGR_PORTS, 32'h8000 | 32'(MARK_DEV * TEST_PORTS));
      attr_write(MARK_DEV * TEST_PORTS, MARK_DEV, 0);
      repeat (3) enqueue_one(voq_g, MARK_LENGTH);
      request_flush(voq_g, flush);
      credit_one(MARK_DEV, 0, 0, 1);
      request_burst(voq_g, held);
      check_burst("burst behind a flush", held, 0);
      report_burst(flush, packets, cost);
      report_burst(held, packets, cost);
      if (packets != 0) begin
        errors++;
        $display("ERROR: burst behind a flush of VOQ %0d took %0d packets", voq_g, packets);
      end

      state_read(voq_g, 1, data);
      if (!data[31] || (data[15:0] != '0)) begin
        errors++;
        $display("ERROR: VOQ %0d word 1 reads %08x after a report of no packet, expected flushed and empty",
                 voq_g, data);
      end
      returned = returned_seen[voq_g];
      credit_one(MARK_DEV, 0, 0, 3);
      repeat (20) @(posedge clk);
      if (returned_seen[voq_g] - returned != 2 * CREDIT) begin
        errors++;
        $display("ERROR: VOQ %0d flushed and empty returned %0d bytes of a credit of %0d",
                 voq_g, returned_seen[voq_g] - returned, 2 * CREDIT);
      end
      check_totals("credit to a flushed empty VOQ", voq_g, 0, 3 * CREDIT, 0, 3 * CREDIT, 3);
      state_read(voq_g, 1, data);
      if (!data[31]) begin
        errors++;
        $display("ERROR: VOQ %0d word 1 reads %08x after a credit, expected flushed and empty", voq_g,
                 data);
      end

      enqueue_one(voq_g, MARK_LENGTH);
      credit_one(MARK_DEV, 0, 0, 4);
      request_burst(voq_g, taken);
      check_burst("burst after the flush", taken, CREDIT);
      report_burst(taken, packets, cost);
      state_read(voq_g, 1, data);
      if (data[31] || (packets != 1)) begin
        errors++;
        $display("ERROR: VOQ %0d word 1 reads %08x after a report of %0d packets joined after the flush",
                 voq_g, data, packets);
      end
      returned = returned_seen[voq_g];
      credit_one(MARK_DEV, 0, 0, 5);
      repeat (20) @(posedge clk);
      if (returned_seen[voq_g] - returned != CREDIT - cost) begin
        errors++;
        $display("ERROR: VOQ %0d no longer flushed returned %0d bytes of a credit, expected %0d",
                 voq_g, returned_seen[voq_g] - returned, CREDIT - cost);
      end
      check_totals("credit to an empty VOQ after the flushed mark", voq_g, CREDIT, 5 * CREDIT, cost,
                   longint'(4 * CREDIT - cost), 5);
    end

    // Reset values of VOQ_ATTR. Every entry reads device 0, port 0 until
    // written, and VOQ port 0, never written, takes the credits of that pair
    // through its MAP entry. The other VOQ ports still at reset are parked on
    // a spare pair first, because no two VOQ ports may name one pair.
    begin
      logic [31:0] data;
      bit          answered;
      int          waited;
      int          parked;
      int          voq_zero;

      table_read(TBL_VOQ_ATTR, 0, data, answered, waited);
      if (!answered || (waited > READ_CYCLES) || (data != '0)) begin
        errors++;
        $display("ERROR: VOQ_ATTR read of VOQ port 0 at reset: answered %0d after %0d cycles with %08x, expected 0",
                 answered, waited, data);
      end

      parked = -1;
      for (int p = 1; p < VOQ_PORTS; p++) begin
        if (!attr_written[p]) begin
          attr_write(p, SPARE_DEV, SPARE_PORT);
          parked = p;
        end
      end
      if (parked < 0) begin
        errors++;
        $display("ERROR: no VOQ port left at its reset value to park");
      end else begin
        table_read(TBL_VOQ_ATTR, parked, data, answered, waited);
        if (!answered || (waited > READ_CYCLES) || (data != {19'd0, 5'(SPARE_PORT), 1'b0, 7'(SPARE_DEV)})) begin
          errors++;
          $display("ERROR: VOQ_ATTR read of parked VOQ port %0d: answered %0d after %0d cycles with %08x",
                   parked, answered, waited, data);
        end
      end

      voq_zero = 0;
      table_write(TBL_MAP, 0, 32'h8000);
      credit_one(0, 0, 0, 1);
      check_totals("credit of the reset pair", voq_zero, CREDIT, CREDIT, 0, 0, 1);
      credit_one(0, 0, 0, 2);
      check_totals("second credit of the reset pair", voq_zero, CREDIT, 2 * CREDIT, 0, CREDIT, 2);
    end

    if (errors == 0) begin
      $display("PASS pk_voq seed %0d: %0d settles, %0d returns, %0d owed, %0d packets after wrap, %0d credits met an enqueue",
               seed, settles, returns, owed, wrap_packets, race_hits);
    end else begin
      $display("FAIL pk_voq seed %0d: %0d errors", seed, errors);
    end
    $finish;
  end

endmodule
