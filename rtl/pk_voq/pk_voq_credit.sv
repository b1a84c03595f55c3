// =============================================================================
// pk_voq_credit.sv : credit side, balance and flow status
// =============================================================================

module pk_voq_credit
  import pk_pkg::*;
#(
  parameter  build_t      BUILD     = BUILD_DEFAULT,
  parameter  int unsigned INIT_AW   = 14,
  parameter  int unsigned RPT_DEPTH = 16,
  localparam int unsigned SLOTS     = BUILD.rsv_flows,
  localparam int unsigned DEVICES   = BUILD.devices,
  localparam int unsigned VOQ_AW    = $clog2(BUILD.voqs),
  localparam int unsigned PKTS_W    = 16,
  localparam int unsigned TOT_W     = BAL_W,
  parameter  int unsigned GEN_W     = VOQ_GEN_W,
  parameter  int unsigned MOVE_W    = 3,
  localparam int unsigned COUNT_W   = CREDIT_COUNT_W,
  localparam int unsigned FLUSH_W   = $clog2(RPT_DEPTH) + 1
) (
  input logic i_clk,
  input logic i_rst_n,

  // Table clear and attribute writes
  input logic               i_init_valid,
  input logic [INIT_AW-1:0] i_init_addr,
  input logic               i_attr_wr,
  input logic               i_move_active,
  // Table words carry fields of other tables
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [       15:0] i_tbl_addr,
  input logic [       31:0] i_tbl_wdata,
  /* verilator lint_on UNUSEDSIGNAL */

  // Operation in C0
  input logic    i_op_valid,
  input voq_op_t i_op,

  // Enqueue writes in flight (E2 to E6); E3 is also the copy write
  // E6 is matched a cycle earlier as E5
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [4:0]             i_efwd_valid,
  input logic [4:0][VOQ_AW-1:0] i_efwd_voq,
  /* verilator lint_on UNUSEDSIGNAL */
  // E2 carries no totals yet
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [4:0][PKTS_W-1:0] i_efwd_pkts,
  input logic [4:0][ TOT_W-1:0] i_efwd_bytes,
  input logic [4:0][ GEN_W-1:0] i_efwd_gen,
  /* verilator lint_on UNUSEDSIGNAL */

  // Credit writes in flight (C3 to C6), and the copy write at C4
  output logic        [        3:0]              o_cfwd_valid,
  output logic        [        3:0][ VOQ_AW-1:0] o_cfwd_voq,
  output logic        [        3:0][ PKTS_W-1:0] o_cfwd_deq,
  output logic        [        3:0][  BAL_W-1:0] o_cfwd_bal,
  output logic        [        3:0][FLUSH_W-1:0] o_cfwd_done,
  output logic        [        3:0][  GEN_W-1:0] o_cfwd_gen,
  output logic        [        3:0][ MOVE_W-1:0] o_cfwd_moves,
  output logic        [        3:0]              o_cfwd_right,
  output logic                                   o_cred_wr_en,
  output logic        [ VOQ_AW-1:0]              o_cred_wr_addr,
  output logic        [ PKTS_W-1:0]              o_cred_wr_deq,
  output logic signed [  BAL_W-1:0]              o_cred_wr_bal,
  output logic        [FLUSH_W-1:0]              o_cred_wr_done,
  output logic        [  GEN_W-1:0]              o_cred_wr_gen,
  output logic        [ MOVE_W-1:0]              o_cred_wr_moves,
  output logic                                   o_cred_wr_right,

  // Reserved VOQs and peers
  input logic [  SLOTS-1:0]            i_rsv_valid,
  input logic [  SLOTS-1:0][VOQ_W-1:0] i_rsv_voq,
  input logic [DEVICES-1:0]            i_peer_synced,
  input logic [DEVICES-1:0][GEN_W-1:0] i_peer_gen,

  // Flushes of VOQs that hold only packets of a restarted peer's old session
  output logic              o_flush_req_valid,
  output logic [VOQ_AW-1:0] o_flush_req_voq,

  // VOQs left empty with credit
  output logic              o_idle_push,
  output logic [VOQ_AW-1:0] o_idle_voq,
  output logic [PKTS_W-1:0] o_idle_snap,

  // Waits for credit, new or resent once, for the resend queue
  output logic              o_arm_valid,
  output logic [VOQ_AW-1:0] o_arm_voq,
  output logic [ BAL_W-1:0] o_arm_amount,
  output logic [PKTS_W-1:0] o_arm_snap,

  // Events
  output logic      o_evt_valid,
  input  logic      i_evt_pop,
  output elig_evt_t o_evt,

  // Messages: a flow status, a credit return, or both for one VOQ
  output logic              o_msg_valid,
  input  logic              i_msg_pop,
  output logic [ DEV_W-1:0] o_msg_peer,
  output logic [PORT_W-1:0] o_msg_port,
  output logic [  TC_W-1:0] o_msg_tc,
  output logic              o_msg_status,
  output logic              o_msg_on,
  output logic              o_msg_single,
  output logic              o_msg_ret,
  output logic [ BAL_W-1:0] o_msg_arg,
  output logic              o_msg_settle,
  output logic [      31:0] o_msg_settle_arg,
  output logic [ GEN_W-1:0] o_msg_gen,
  output logic              o_msg_room,
  output logic              o_move_room,

  // Messages deferred for lack of room
  output logic              o_pend_valid,
  output logic [VOQ_AW-1:0] o_pend_voq,

  // State reads, the end of the renewals of a VOQ_ATTR write, counts
  output tbl_rsp_t o_tbl_rsp,
  output logic     o_move_done,
  output logic     o_credit_in,
  output logic     o_flush_done
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned VOQS = BUILD.voqs;
  localparam int unsigned VOQ_PORTS = BUILD.voq_ports;
  localparam int unsigned VP_AW = $clog2(VOQ_PORTS);
  localparam int unsigned DEV_AW = $clog2(DEVICES);
  localparam int unsigned ATTR_W = DEV_W + PORT_W;
  localparam int unsigned COPY_W = PKTS_W + TOT_W + GEN_W;
  localparam int unsigned EVT_DEPTH = 4;
  localparam int unsigned MSG_DEPTH = 8;
  localparam int unsigned MSG_CNT_W = $clog2(MSG_DEPTH + 1);

  // A deferred message is sent from C0 only while C0 to C4 cannot fill the
  // queue before it
  localparam int unsigned MSG_AHEAD = 5;

  localparam logic signed [BAL_W-1:0] ONE_CREDIT = BAL_W'(CREDIT_BYTES);
  localparam int unsigned CREDIT_SHIFT = $clog2(CREDIT_BYTES);

  // A settle states the balance in 20 bits, two's complement
  localparam int unsigned SETTLE_BAL_W = 32 - COUNT_W;
  localparam logic signed [BAL_W-1:0] ON_LIMIT = BAL_W'(2 * CREDIT_BYTES);
  localparam int unsigned LACK_W = TOT_W + 3;

  // Resend checks arrive as walker operations with a snapshot of the wait:
  // the dequeued count in snap, and in amount a check flag, the entry type,
  // whether it has resent once, the device generation and the credit count
  localparam int unsigned CHECK_BIT = BAL_W - 1;
  localparam int unsigned ENQ_BIT = BAL_W - 2;
  localparam int unsigned SENT_BIT = BAL_W - 3;
  localparam int unsigned GEN_LSB = SENT_BIT - GEN_W;
  localparam int unsigned MOVES_LSB = COUNT_W;

  typedef struct packed {
    logic [PKTS_W-1:0]       deq;
    logic [TOT_W-1:0]        deq_bytes;
    logic [BAL_W-1:0]        credited;
    logic [BAL_W-1:0]        consumed;
    logic [BAL_W-1:0]        returned;
    logic signed [BAL_W-1:0] bal;
    logic [BAL_W-1:0]        owed;
    logic [COUNT_W-1:0]      count;
    logic                    unknown;
    logic [MOVE_W-1:0]       moves;
    logic [GEN_W-1:0]        gen;
    logic                    flushed;
    logic                    mark;
    logic                    took;
    logic                    right;
    logic [FLUSH_W-1:0]      done;
  } word_t;

  typedef enum logic [1:0] {
    RET_NONE,
    RET_KEEP,
    RET_ALL
  } ret_e;

  typedef struct packed {
    logic wr;
    ret_e ret;
    logic st_valid;
    logic st_on;
    logic ev_valid;
    logic ev_elig;
    logic ev_done;
    logic flushed;
    logic mark;
    logic idle;
    logic held;
    logic took;
    logic arm;
    logic resend;
  } decision_t;

  typedef struct packed {
    logic [DEV_W-1:0]  peer;
    logic [PORT_W-1:0] port;
    logic [TC_W-1:0]   tc;
    logic              status;
    logic              on;
    logic              single;
    logic              ret;
    logic [BAL_W-1:0]  arg;
    logic              settle;
    logic [31:0]       settle_arg;
    logic [GEN_W-1:0]  gen;
  } bundle_t;

  function automatic logic [VOQ_W-1:0] full_voq(logic [VOQ_AW-1:0] voq);
    full_voq             = '0;
    full_voq[VOQ_AW-1:0] = voq;
  endfunction

  // ---------------------------------------------------------------------------
  // Decision rules
  // ---------------------------------------------------------------------------

  // e: the VOQ is empty after the operation. An empty VOQ keeps at most one
  // credit, and returns all of it after a flush or once it has been idle.
  // A VOQ waits for credit while it holds packets at a balance at or below
  // zero toward a synced peer. A wait starts when a VOQ begins to wait, or
  // waits on after a change of its dequeued count, credit count or session.
  function automatic decision_t decide(voq_op_e kind, logic e, logic ne_before, logic flushed,
                                       logic mark, logic pos_mid, logic over_one, logic low_mid,
                                       logic old_le0, logic low_old, logic snap_ok, logic synced,
                                       logic check, logic current, logic changed,
                                       logic took_now, logic unfit, logic dequeued);
    decision_t d;
    logic      stop;
    logic      ask;
    d         = '0;
    d.wr      = (kind != VOQ_OP_READ);
    d.ret     = RET_NONE;
    d.flushed = e && flushed;
    d.mark    = e && mark;
    stop      = 1'b0;
    ask       = 1'b0;

    case (kind)
      // A burst that stopped at a head which neither the balance nor a right
      // lets go returns the whole balance and asks for credit again, so that
      // a waiting VOQ holds no credit. A burst that leaves the VOQ waiting
      // asks too, because the scheduler may have cleared its bit after a
      // credit without the right, or taken an OFF sent while it was empty.
      // Only a report that dequeued packets clears the flushed mark, because
      // a report of none leaves the VOQ as the flush left it.
      VOQ_OP_REPORT: begin
        stop = unfit && !e && pos_mid && synced;
        ask  = !e && !pos_mid;
        if (e && over_one && synced) begin
          d.ret = RET_KEEP;
        end else if (stop) begin
          d.ret = RET_ALL;
        end
        d.st_valid = synced && (((!e && low_mid) != (ne_before && low_old)) || stop || ask);
        d.st_on    = !e && (low_mid || stop);
        d.ev_valid = 1'b1;
        d.ev_elig  = !e && pos_mid && !stop;
        d.ev_done  = 1'b1;
        d.flushed  = e && flushed && !dequeued;
        d.idle     = e && pos_mid;
      end

      VOQ_OP_FLUSH: begin
        if (pos_mid && synced) begin
          d.ret = RET_ALL;
        end
        d.st_valid = synced;
        d.st_on    = !e && ((d.ret == RET_ALL) || low_mid);
        d.ev_valid = 1'b1;
        d.ev_elig  = !e && (d.ret != RET_ALL) && pos_mid;
        d.flushed  = e;
        d.idle     = e && (d.ret != RET_ALL) && pos_mid;
      end

      VOQ_OP_CREDIT: begin
        if (e && synced) begin
          if (flushed && pos_mid) begin
            d.ret = RET_ALL;
          end else if (over_one) begin
            d.ret = RET_KEEP;
          end
        end
        d.st_valid = synced && !(!e && low_mid);
        d.st_on    = 1'b0;
        d.ev_valid = !e && old_le0 && pos_mid;
        d.ev_elig  = 1'b1;
        d.idle     = e && (d.ret != RET_ALL) && pos_mid;
      end

      VOQ_OP_WALK: begin
        if (check) begin
          d.resend   = current && synced && !e && !pos_mid;
          d.st_valid = d.resend;
        end else begin
          if (e && pos_mid) begin
            if (mark && synced) begin
              d.ret  = RET_ALL;
              d.mark = 1'b0;
            end else begin
              d.mark = 1'b1;
            end
          end
          d.st_valid = synced && !e && low_mid;
        end
        d.st_on = 1'b1;
      end

      VOQ_OP_IDLE: begin
        if (e && snap_ok && pos_mid && synced) begin
          d.ret  = RET_ALL;
          d.mark = 1'b0;
        end
      end

      // A deferred message: the flow status as it stands now, and what is owed
      VOQ_OP_SEND: begin
        d.st_valid = synced;
        d.st_on    = !e && low_mid;
      end

      VOQ_OP_READ: begin
      end

      // The peer-reset pass only renews the word
      VOQ_OP_PASS: begin
      end

      default: begin
      end
    endcase

    // Waits for credit
    if (d.wr) begin
      d.held = !e;
      d.took = !e && took_now;
      d.arm  = synced && !e && (!pos_mid || (d.ret == RET_ALL))
            && (!(ne_before && old_le0) || changed);
    end
    return d;
  endfunction

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------

  logic               own_wr_en;
  logic  [VOQ_AW-1:0] own_wr_addr;
  word_t              own_wr_data;
  word_t              own_rd_data;

  logic               ecopy_wr_en;
  logic  [VOQ_AW-1:0] ecopy_wr_addr;
  logic  [COPY_W-1:0] ecopy_wr_data;
  logic  [COPY_W-1:0] ecopy_rd_data;

  logic               attr_wr_en;
  logic  [ VP_AW-1:0] attr_wr_addr;
  logic  [ATTR_W-1:0] attr_wr_data;
  logic  [ATTR_W-1:0] attr_rd_data;

  logic               c4_wr;
  logic  [VOQ_AW-1:0] c4_voq;
  word_t              c4_word;
  logic  [VOQ_AW-1:0] c0_voq;

  assign c0_voq = i_op.voq[VOQ_AW-1:0];

  always_comb begin
    own_wr_en     = c4_wr;
    own_wr_addr   = c4_voq;
    own_wr_data   = c4_word;
    ecopy_wr_en   = i_efwd_valid[1];
    ecopy_wr_addr = i_efwd_voq[1];
    ecopy_wr_data = {i_efwd_pkts[1], i_efwd_bytes[1], i_efwd_gen[1]};
    attr_wr_en    = i_attr_wr;
    attr_wr_addr  = i_tbl_addr[VP_AW-1:0];
    attr_wr_data  = {i_tbl_wdata[8+:PORT_W], i_tbl_wdata[DEV_W-1:0]};
    if (i_init_valid) begin
      own_wr_en     = ({1'b0, i_init_addr} < (INIT_AW + 1)'(VOQS));
      own_wr_addr   = i_init_addr[VOQ_AW-1:0];
      own_wr_data   = '0;
      ecopy_wr_en   = own_wr_en;
      ecopy_wr_addr = i_init_addr[VOQ_AW-1:0];
      ecopy_wr_data = '0;
      attr_wr_en    = ({1'b0, i_init_addr} < (INIT_AW + 1)'(VOQ_PORTS));
      attr_wr_addr  = i_init_addr[VP_AW-1:0];
      attr_wr_data  = '0;
    end
  end

  pk_ram_1r1w #(
    .WIDTH($bits(word_t)),
    .DEPTH(VOQS)
  ) u_credit (
    .i_clk    (i_clk),
    .i_wr_en  (own_wr_en),
    .i_wr_addr(own_wr_addr),
    .i_wr_data(own_wr_data),
    .i_rd_en  (i_op_valid),
    .i_rd_addr(c0_voq),
    .o_rd_data(own_rd_data)
  );

  pk_ram_1r1w #(
    .WIDTH(COPY_W),
    .DEPTH(VOQS)
  ) u_enq_copy (
    .i_clk    (i_clk),
    .i_wr_en  (ecopy_wr_en),
    .i_wr_addr(ecopy_wr_addr),
    .i_wr_data(ecopy_wr_data),
    .i_rd_en  (i_op_valid),
    .i_rd_addr(c0_voq),
    .o_rd_data(ecopy_rd_data)
  );

  // Three copies of a small table cost less on macros than in flops
  pk_ram_1r1w #(
    .WIDTH       (ATTR_W),
    .DEPTH       (VOQ_PORTS),
    .FORCE_MACROS(1'b1)
  ) u_attr (
    .i_clk    (i_clk),
    .i_wr_en  (attr_wr_en),
    .i_wr_addr(attr_wr_addr),
    .i_wr_data(attr_wr_data),
    .i_rd_en  (i_op_valid),
    .i_rd_addr(c0_voq[VOQ_AW-1:TC_W]),
    .o_rd_data(attr_rd_data)
  );

  // ---------------------------------------------------------------------------
  // C1 and C2: totals
  // ---------------------------------------------------------------------------

  logic                     c1_valid;
  voq_op_t                  c1_op;
  logic                     c2_valid;
  voq_op_t                  c2_op;
  logic signed [ BAL_W-1:0] c2_delta;
  logic        [       2:0] c2_fwd;
  logic                     c2_rsv;
  word_t                    c2_word;
  logic        [ GEN_W-1:0] c2_gen;
  logic        [ATTR_W-1:0] c2_pair;
  logic        [ BAL_W-1:0] c2_learn_bytes;
  logic                     c2_learn_gain;
  logic                     c2_unmapped;
  logic                     c2_credit;
  logic        [ DEV_W-1:0] c2_dev;
  logic        [PORT_W-1:0] c2_port;
  logic                     c2_named;
  logic                     c2_move;

  logic                     c3_valid;
  voq_op_e                  c3_kind;
  logic        [      15:0] c3_snap;
  logic                     c3_wr;
  logic                     c5_wr;
  logic                     c6_wr;
  logic        [VOQ_AW-1:0] c3_voq;
  logic        [VOQ_AW-1:0] c5_voq;
  logic        [VOQ_AW-1:0] c6_voq;
  word_t                    c5_word;
  word_t                    c6_word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c1_valid <= 1'b0;
      c2_valid <= 1'b0;
    end else begin
      c1_valid <= i_op_valid;
      c2_valid <= c1_valid;
    end
  end

  // A credit carries its pair in the packet fields and, in the byte field,
  // the count before its first message, both of which the dequeued sums
  // must not see. A word whose count is unknown takes the step from there
  // to the arrived count, so it takes every credit merged into the
  // operation after the first message.
  logic [COUNT_W-1:0] c1_learn_step;

  assign c1_learn_step = c1_op.snap[COUNT_W-1:0] - c1_op.bytes[1+:COUNT_W];

  always_ff @(posedge i_clk) begin
    c1_op <= i_op;
    c2_op <= c1_op;
    c2_pair <= c1_op.pkts[ATTR_W-1:0];
    c2_learn_bytes <= '0;
    c2_learn_gain <= 1'b0;
    if (!c1_learn_step[COUNT_W-1]) begin
      c2_learn_bytes <= BAL_W'({c1_learn_step, CREDIT_SHIFT'(0)});
      c2_learn_gain <= (c1_learn_step != '0);
    end
    c2_unmapped <= c1_op.bytes[0];
    // A renewal carries the old pair the same way
    if ((c1_op.kind == VOQ_OP_CREDIT) || ((c1_op.kind == VOQ_OP_PASS) && c1_op.snap[0])) begin
      c2_op.pkts  <= '0;
      c2_op.bytes <= '0;
    end

    // The sign is applied a stage after the issue, whose choice among seven
    // sources would otherwise lead into the negation
    c2_delta <= (c1_op.kind == VOQ_OP_CREDIT) ? $signed(
      c1_op.amount
    ) : (c1_op.kind == VOQ_OP_REPORT) ? -$signed(
      c1_op.amount
    ) : $signed(
      BAL_W'(0)
    );
    c2_fwd <= {
      c5_wr && (c5_voq == c1_op.voq[VOQ_AW-1:0]),
      c4_wr && (c4_voq == c1_op.voq[VOQ_AW-1:0]),
      c3_wr && (c3_voq == c1_op.voq[VOQ_AW-1:0])
    };
    c2_rsv <= 1'b0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (i_rsv_valid[s] && (i_rsv_voq[s][VOQ_AW-1:0] == c1_op.voq[VOQ_AW-1:0])) begin
        c2_rsv <= 1'b1;
      end
    end
  end

  // Writes the read missed, newest first: C4 now, then C5, C6. The issue
  // rule keeps the same VOQ out of C3.
  always_comb begin
    c2_word = own_rd_data;
    if (c2_fwd[2]) begin
      c2_word = c6_word;
    end
    if (c2_fwd[1]) begin
      c2_word = c5_word;
    end
    if (c2_fwd[0]) begin
      c2_word = c4_word;
    end
  end

  // A credit message is taken only by the VOQ whose VOQ port names the
  // pair it came from. Any other credit writes nothing, and a probe of it
  // is answered toward its own pair, so a credit operation takes the
  // device and port from the message.
  assign c2_credit = (c2_op.kind == VOQ_OP_CREDIT);
  assign c2_named  = !c2_credit || (!c2_unmapped && (attr_rd_data == c2_pair));
  assign c2_dev    = c2_credit ? c2_pair[DEV_W-1:0] : attr_rd_data[DEV_W-1:0];
  assign c2_port   = c2_credit ? c2_pair[ATTR_W-1:DEV_W] : attr_rd_data[ATTR_W-1:DEV_W];
  assign c2_move   = (c2_op.kind == VOQ_OP_PASS) && c2_op.snap[0];

  // Generation of the destination device now. Every word and every burst
  // report of an older generation belongs to a session that the peer has
  // since restarted.
  assign c2_gen = i_peer_gen[c2_dev[DEV_AW-1:0]];

  // A credit taken before the last reset of its device was issued in the
  // session that the reset ended. It counts as a repeated credit, so that
  // its count never reaches the renewed word, and a probe of it gets no
  // settle.
  logic c2_credit_old;

  assign c2_credit_old = (c2_op.snap[COUNT_W+1+:VOQ_GEN_W] != c2_gen[VOQ_GEN_W-1:0]);

  // A credit carries the VOQ's cumulative count, so it adds the credits past
  // the count held: bal + 2,048 x ((arrived - held) mod 4,096). The amount is
  // the arrived count in bytes, and the held count is subtracted as
  // held - 4,096 when the arrived count has wrapped past it, because the
  // 24-bit sums would otherwise be 2^23 bytes off at every wrap. The borrow
  // comes from the 12-bit step, so the sums keep their three operands. C3
  // keeps the old totals when the step is out of range.
  logic               c2_wrapped;
  logic [COUNT_W-1:0] c2_step;
  logic [  BAL_W-1:0] c2_count_bytes;

  assign {c2_wrapped, c2_step} = {1'b0, c2_op.snap[COUNT_W-1:0]} - {1'b0, c2_word.count};
  assign c2_count_bytes = (c2_op.kind == VOQ_OP_CREDIT) ?
      {{(BAL_W - COUNT_W - CREDIT_SHIFT) {c2_wrapped}}, c2_word.count, CREDIT_SHIFT'(0)} : '0;

  // ---------------------------------------------------------------------------
  // C3: decisions
  // ---------------------------------------------------------------------------

  logic        [ PKTS_W-1:0] c3_deq_old;
  logic        [ PKTS_W-1:0] c3_deq;
  logic                      c3_dequeued;
  logic        [  TOT_W-1:0] c3_deq_bytes;
  logic        [  BAL_W-1:0] c3_credited_in;
  logic        [  BAL_W-1:0] c3_credited_add;
  logic        [  BAL_W-1:0] c3_credited_fresh;
  logic        [COUNT_W-1:0] c3_count_in;
  logic        [COUNT_W-1:0] c3_count_arg;
  logic        [  BAL_W-1:0] c3_chk;
  logic                      c3_took_in;
  logic                      c3_check;
  logic                      c3_current;
  logic                      c3_changed;
  logic                      c3_took_now;
  logic        [COUNT_W-1:0] c3_step;
  logic                      c3_probe;
  logic                      c3_credit_old;
  logic                      c3_take;
  logic        [COUNT_W-1:0] c3_count;
  logic        [  BAL_W-1:0] c3_consumed;
  logic        [  BAL_W-1:0] c3_returned_in;
  logic signed [  BAL_W-1:0] c3_bal_in;
  logic signed [  BAL_W-1:0] c3_bal_sum;
  logic signed [  BAL_W-1:0] c3_delta;
  logic        [  BAL_W-1:0] c3_owed_in;
  logic        [  GEN_W-1:0] c3_word_gen;
  logic        [  GEN_W-1:0] c3_rpt_gen;
  logic        [  GEN_W-1:0] c3_gen;
  logic                      c3_flushed_in;
  logic                      c3_mark_in;
  logic        [FLUSH_W-1:0] c3_done;
  logic                      c3_rsv;
  logic        [  DEV_W-1:0] c3_dev;
  logic        [ PORT_W-1:0] c3_port;
  logic                      c3_synced;
  logic        [        3:0] c3_efwd;
  logic        [ COPY_W-1:0] c3_ecopy;
  logic        [ PKTS_W-1:0] c3_enq;
  logic        [  TOT_W-1:0] c3_enq_bytes;
  logic        [  GEN_W-1:0] c3_enq_gen;
  logic                      c3_stale;
  logic                      c3_old_rpt;
  logic signed [  BAL_W-1:0] c3_bal_old;
  logic signed [  BAL_W-1:0] c3_bal;
  logic        [  BAL_W-1:0] c3_credited;
  logic        [  BAL_W-1:0] c3_returned;
  logic        [  BAL_W-1:0] c3_owed;
  logic                      c3_flushed;
  logic                      c3_mark;
  logic                      c3_empty;
  logic                      c3_ne_before;
  decision_t                 c3_seen;
  decision_t                 c3_busy;
  logic                      c3_fixup;
  logic                      c3_named;
  logic                      c3_move;
  logic                      c3_last;
  logic                      c3_renew;
  logic                      c3_unknown_in;
  logic                      c3_learn;
  logic                      c3_learn_any;
  logic                      c3_learn_gain;
  logic        [ MOVE_W-1:0] c3_moves_in;
  logic        [ MOVE_W-1:0] c3_rpt_moves;
  logic        [  DEV_W-1:0] c3_old_dev;
  logic        [ PORT_W-1:0] c3_old_port;
  logic        [  GEN_W-1:0] c3_old_gen;
  logic                      c3_old_synced;
  logic signed [  BAL_W-1:0] c3_move_ret;
  logic        [  BAL_W-1:0] c3_credited_learn;
  logic signed [  BAL_W-1:0] c3_bal_learn;
  logic                      c3_flag;
  logic                      c3_right_in;
  logic                      c3_right;
  logic                      c3_unfit;
  logic signed [  BAL_W-1:0] c3_head_margin;
  logic        [  TOT_W-1:0] c3_backlog_bytes;
  logic        [ PKTS_W-1:0] c3_backlog_pkts;
  logic signed [ LACK_W-1:0] c3_bound;
  logic signed [ LACK_W-1:0] c3_lack;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c3_valid <= 1'b0;
    end else begin
      c3_valid <= c2_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    c3_kind <= c2_op.kind;
    c3_snap <= c2_op.snap;
    c3_voq <= c2_op.voq[VOQ_AW-1:0];
    c3_deq_old <= c2_word.deq;
    c3_deq <= c2_word.deq + c2_op.pkts;
    c3_dequeued <= (c2_op.pkts != '0);
    c3_deq_bytes <= c2_word.deq_bytes + c2_op.bytes;
    c3_credited_in <= c2_word.credited;
    c3_credited_add <= c2_word.credited + c2_op.amount - c2_count_bytes;
    c3_credited_fresh <= c2_word.credited + c2_op.amount;
    c3_consumed <= c2_word.consumed + ((c2_op.kind == VOQ_OP_REPORT) ? c2_op.amount : '0);
    c3_returned_in <= c2_word.returned;
    c3_bal_in <= c2_word.bal;
    c3_bal_sum <= c2_word.bal + c2_delta - $signed(c2_count_bytes);
    c3_head_margin <= c2_word.bal + c2_delta - $signed(BAL_W'(c2_op.head));
    c3_count_in <= c2_word.count;
    c3_count_arg <= c2_op.snap[COUNT_W-1:0];
    c3_step <= c2_step;
    c3_credit_old <= (c2_op.kind == VOQ_OP_CREDIT) && c2_credit_old;
    c3_probe <= (c2_op.kind == VOQ_OP_CREDIT) && c2_op.snap[COUNT_W] && !c2_credit_old;
    c3_delta <= c2_delta;
    c3_credited_learn <= c2_word.credited + c2_learn_bytes;
    c3_bal_learn <= c2_word.bal + $signed(c2_learn_bytes);
    c3_named <= c2_named;
    c3_move <= c2_move;
    c3_last <= c2_op.snap[1];
    c3_unknown_in <= c2_word.unknown;
    c3_moves_in <= c2_word.moves;
    c3_rpt_moves <= c2_op.snap[GEN_W+:MOVE_W];
    c3_learn_gain <= c2_learn_gain;
    c3_old_dev <= c2_pair[DEV_W-1:0];
    c3_old_port <= c2_pair[ATTR_W-1:DEV_W];
    c3_old_gen <= i_peer_gen[c2_pair[DEV_AW-1:0]];
    c3_old_synced <= i_peer_synced[c2_pair[DEV_AW-1:0]]
                  && ({1'b0, c2_pair[DEV_W-1:0]} < (DEV_W + 1)'(DEVICES));
    // A renewal returns a negative balance and the owed bytes to the old
    // pair. A positive balance is written off without a message, because a
    // burst still on the way may spend it, and the old destination's next
    // probe retires what is left.
    c3_move_ret <= ((c2_word.bal < 0) ? c2_word.bal : $signed(BAL_W'(0))) + $signed(c2_word.owed);
    c3_owed_in <= c2_word.owed;
    c3_word_gen <= c2_word.gen;
    c3_rpt_gen <= c2_op.snap[GEN_W-1:0];
    c3_gen <= c2_gen;
    c3_flushed_in <= c2_word.flushed;
    c3_mark_in <= c2_word.mark;
    c3_took_in <= c2_word.took;
    c3_right_in <= c2_word.right;
    c3_flag <= c2_op.flag;
    c3_chk <= c2_op.amount;
    c3_done <= c2_word.done;
    c3_rsv <= c2_rsv;
    c3_dev <= c2_dev;
    c3_port <= c2_port;
    c3_synced <= i_peer_synced[c2_dev[DEV_AW-1:0]] && ({1'b0, c2_dev} < (DEV_W + 1)'(DEVICES));
    c3_ecopy <= ecopy_rd_data;
    c3_efwd <= {
      i_efwd_valid[3] && (i_efwd_voq[3] == c2_op.voq[VOQ_AW-1:0]),
      i_efwd_valid[2] && (i_efwd_voq[2] == c2_op.voq[VOQ_AW-1:0]),
      i_efwd_valid[1] && (i_efwd_voq[1] == c2_op.voq[VOQ_AW-1:0]),
      i_efwd_valid[0] && (i_efwd_voq[0] == c2_op.voq[VOQ_AW-1:0])
    };
  end

  assign c3_wr = c3_valid && (c3_kind != VOQ_OP_READ) && c3_named;

  // A word of an older generation is renewed first: its balance is written
  // off into the returned total without a message, and nothing stays owed.
  // A VOQ_ATTR write renews the words of its VOQ port the same way, and
  // leaves their count unknown. A report of a burst handed out in an older
  // generation, or before the last VOQ_ATTR write, leaves the balance alone,
  // and its cost is written off into the credited total.
  always_comb begin
    c3_stale    = (c3_word_gen != c3_gen);
    c3_renew    = c3_stale || c3_move;
    c3_old_rpt  = (c3_kind == VOQ_OP_REPORT) && ((c3_rpt_gen != c3_gen) || (c3_rpt_moves != c3_moves_in));

    c3_bal_old  = c3_renew ? $signed(BAL_W'(0)) : c3_bal_in;
    c3_flushed  = c3_flushed_in && !c3_renew;
    c3_mark     = c3_mark_in && !c3_renew;
    c3_owed     = c3_renew ? '0 : c3_owed_in;
    c3_returned = c3_renew ? (c3_returned_in + $unsigned(c3_bal_in)) : c3_returned_in;

    // The first credit message of the pair after a VOQ_ATTR write sets the
    // count, and adds one credit when it is a credit rather than a probe. A
    // peer reset since then makes the count zero again.
    c3_learn     = (c3_kind == VOQ_OP_CREDIT) && c3_named && c3_unknown_in && !c3_stale && !c3_credit_old;
    c3_learn_any = c3_learn && c3_learn_gain;

    // A credit takes the step from the held count to its own when that step
    // is 1 to 2,047; a renewed VOQ holds count zero
    if (c3_stale) begin
      c3_take = (c3_count_arg != '0) && !c3_count_arg[COUNT_W-1];
    end else begin
      c3_take = (c3_step != '0) && !c3_step[COUNT_W-1];
    end
    c3_take  = c3_take && (c3_kind == VOQ_OP_CREDIT) && !c3_credit_old && c3_named && !c3_learn;
    c3_count = (c3_take || c3_learn || !c3_named) ? c3_count_arg : (c3_renew ? '0 : c3_count_in);

    if (c3_kind == VOQ_OP_CREDIT) begin
      if (c3_learn_any) begin
        c3_credited = c3_credited_learn;
        c3_bal      = c3_bal_learn;
      end else if (!c3_take) begin
        c3_credited = c3_credited_in;
        c3_bal      = c3_bal_old;
      end else if (c3_stale) begin
        c3_credited = c3_credited_fresh;
        c3_bal      = c3_delta;
      end else begin
        c3_credited = c3_credited_add;
        c3_bal      = c3_bal_sum;
      end
    end else begin
      c3_credited = c3_old_rpt ? c3_credited_fresh : c3_credited_in;
      if (c3_old_rpt) begin
        c3_bal = c3_bal_old;
      end else if (c3_renew) begin
        c3_bal = c3_delta;
      end else begin
        c3_bal = c3_bal_sum;
      end
    end
  end

  // Enqueued totals: the copy read at C0, then E6 to E3, newest last
  always_comb begin
    {c3_enq, c3_enq_bytes, c3_enq_gen} = c3_ecopy;
    for (int k = 3; k >= 0; k--) begin
      if (c3_efwd[k]) begin
        c3_enq       = i_efwd_pkts[k+1];
        c3_enq_bytes = i_efwd_bytes[k+1];
        c3_enq_gen   = i_efwd_gen[k+1];
      end
    end
  end

  assign c3_empty     = (c3_enq == c3_deq);
  assign c3_ne_before = (c3_enq != c3_deq_old);

  // Credit the VOQ lacks after the operation, before any return. The cost of
  // the backlog is bounded by its bytes plus 256 per packet, because the
  // overhead register is eight bits, so a lack is never understated. The
  // sum is registered, so C4 decides its messages from flops.
  assign c3_backlog_bytes = c3_enq_bytes - c3_deq_bytes;
  assign c3_backlog_pkts  = c3_enq - c3_deq;
  assign c3_bound = $signed({3'b000, c3_backlog_bytes}) + $signed({3'b000, c3_backlog_pkts, 8'd0});
  assign c3_lack  = c3_bound - LACK_W'(c3_bal);

  // A resend check is current while nothing has changed since its wait
  // began: the session, the dequeued count, and the credit count or, for a
  // wait that an enqueue started, no credit taken since
  assign c3_check = (c3_kind == VOQ_OP_WALK) && c3_chk[CHECK_BIT];
  assign c3_current = (c3_chk[GEN_LSB+:GEN_W] == c3_gen) && !c3_stale && (c3_snap == c3_deq_old)
                   && (c3_chk[ENQ_BIT] ? !c3_took_in
                                       : ((c3_chk[COUNT_W-1:0] == c3_count_in)
                                          && (c3_chk[MOVES_LSB+:MOVE_W] == c3_moves_in)));
  assign c3_changed = (c3_deq != c3_deq_old) || c3_take || c3_renew || c3_learn;
  assign c3_took_now = (c3_took_in && !c3_stale) || c3_take || c3_learn_any || c3_move;

  // The overdraft right is that of the latest credit taken. An unfit stop
  // counts only for a report of the current session whose head still does
  // not go, because a credit taken during the burst may carry the right or
  // raise the balance above the head's cost.
  assign c3_right = (c3_take || c3_learn_any) ? c3_flag : (c3_right_in && !c3_renew);
  assign c3_unfit = (c3_kind == VOQ_OP_REPORT) && c3_flag && !c3_old_rpt && !c3_renew && !c3_right
                 && (c3_head_margin <= 0);

  // An enqueue deciding in this same cycle counts as earlier, so C4 switches
  // to the busy variant when it hits the same VOQ
  always_comb begin
    logic pos_mid;
    logic over_one;
    logic low_mid;
    logic old_le0;
    logic low_old;
    logic snap_ok;
    pos_mid = (c3_bal > 0);
    over_one = (c3_bal > ONE_CREDIT);
    low_mid = (c3_bal < ON_LIMIT);
    old_le0 = (c3_bal_old <= 0);
    low_old = (c3_bal_old < ON_LIMIT);
    snap_ok = (c3_enq == c3_snap);
    c3_seen = decide(
      c3_kind,
      c3_empty,
      c3_ne_before,
      c3_flushed,
      c3_mark,
      pos_mid,
      over_one,
      low_mid,
      old_le0,
      low_old,
      snap_ok,
      c3_synced,
      c3_check,
      c3_current,
      c3_changed,
      c3_took_now,
      c3_unfit,
      c3_dequeued
    );
    c3_busy = decide(
      c3_kind,
      1'b0,
      1'b1,
      c3_flushed,
      c3_mark,
      pos_mid,
      over_one,
      low_mid,
      old_le0,
      low_old,
      1'b0,
      c3_synced,
      c3_check,
      c3_current,
      c3_changed,
      c3_took_now,
      c3_unfit,
      c3_dequeued
    );

    // The restarted peer knows nothing of the VOQ, so a renewal sends the
    // flow status as it stands. After a VOQ_ATTR write only a VOQ with
    // packets tells its new pair, because an empty one sends ON at its next
    // enqueue. That status is owed and leaves with a later operation,
    // because the renewal's own message is its return to the old pair.
    if (c3_stale && (c3_kind != VOQ_OP_READ)) begin
      c3_seen.st_valid = c3_synced;
      c3_seen.st_on    = !c3_empty && low_mid;
      c3_busy.st_valid = c3_synced;
      c3_busy.st_on    = low_mid;
    end
    if (c3_move) begin
      c3_seen.st_valid = 1'b0;
      c3_busy.st_valid = 1'b0;
    end

    // A credit of a pair that the VOQ port does not name changes nothing. It
    // sends OFF to that pair, so that a destination which still holds the
    // pair as ON stops issuing to it.
    if (!c3_named) begin
      c3_seen          = '0;
      c3_seen.st_valid = c3_synced && !c3_credit_old;
      c3_busy          = c3_seen;
    end
  end

  assign c3_fixup = i_efwd_valid[0] && (i_efwd_voq[0] == c3_voq);

  // A renewed VOQ that still holds packets, none of them enqueued since the
  // peer's reset, is flushed. A VOQ that took an enqueue of the new session
  // keeps its older packets, and they are sent in the new session. While a
  // VOQ_ATTR write of its VOQ port is in progress a word can look stale only
  // because it names another device now, so nothing is flushed then.
  logic c3_flush_req;
  logic c3_moving;

  assign c3_moving = i_move_active && (c3_voq[VOQ_AW-1:TC_W] == i_tbl_addr[VP_AW-1:0]);
  assign c3_flush_req = c3_valid && c3_stale && (c3_enq_gen != c3_gen) && !c3_empty
                     && (c3_kind != VOQ_OP_READ) && !c3_fixup && c3_named && !c3_move && !c3_moving;

  // ---------------------------------------------------------------------------
  // C4: select, write and report
  // ---------------------------------------------------------------------------

  logic                     c4_valid;
  voq_op_e                  c4_kind;
  logic        [       2:0] c4_sel;
  logic                     c4_fixup;
  decision_t                c4_seen;
  decision_t                c4_busy;
  decision_t                c4_dec;
  word_t                    c4_base;
  logic signed [ BAL_W-1:0] c4_keep;
  logic        [ BAL_W-1:0] c4_ret;
  logic        [ BAL_W-1:0] c4_owed_sum;
  logic                     c4_rsv;
  logic                     c4_synced;
  logic                     c4_flush_req;
  logic                     c4_probe;
  logic                     c4_settle;
  logic                     c4_settle_fits;
  logic signed [ BAL_W-1:0] c4_bal;
  logic        [ DEV_W-1:0] c4_dev;
  logic        [PORT_W-1:0] c4_port;
  logic        [PKTS_W-1:0] c4_enq;
  logic        [ TOT_W-1:0] c4_enq_bytes;
  logic        [ BAL_W-1:0] c4_chk;
  logic        [PKTS_W-1:0] c4_chk_deq;
  logic                     c4_named;
  logic                     c4_move;
  logic        [ BAL_W-1:0] c4_move_ret;
  logic                     c4_move_send;
  logic                     c4_move_status;
  logic                     c4_move_status_busy;
  logic        [ DEV_W-1:0] c4_old_dev;
  logic        [PORT_W-1:0] c4_old_port;
  logic        [ GEN_W-1:0] c4_old_gen;
  logic                     c4_last;
  logic                     c4_send_status;
  logic                     c4_send_ret;
  logic                     c4_want;
  logic                     c4_push;
  logic                     c4_defer;
  logic                     c4_reon_cand;
  logic                     c4_reon;
  logic                     c4_low;
  logic                     c4_held;
  logic                     c4_lacks;
  logic                     c4_lack_one;
  logic                     c4_bound_one;
  logic                     c4_single;
  logic                     msg_in_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c4_valid <= 1'b0;
    end else begin
      c4_valid <= c3_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    c4_kind           <= c3_kind;
    c4_sel            <= c3_snap[2:0];
    c4_voq            <= c3_voq;
    c4_fixup          <= c3_fixup;
    c4_seen           <= c3_seen;
    c4_busy           <= c3_busy;
    c4_base.deq       <= c3_deq;
    c4_base.deq_bytes <= c3_deq_bytes;
    c4_base.credited  <= c3_credited;
    c4_base.consumed  <= c3_consumed;
    c4_base.returned  <= c3_returned;
    c4_base.bal       <= c3_bal;
    c4_base.owed      <= c3_owed;
    c4_base.gen       <= c3_gen;
    c4_base.flushed   <= c3_flushed;
    c4_base.mark      <= c3_mark;
    c4_base.took      <= c3_took_in && !c3_stale;
    c4_base.right     <= c3_right;
    c4_reon_cand      <= (c3_kind == VOQ_OP_CREDIT) && c3_named && (c3_take || c3_learn_any) && !c3_flag
                      && c3_synced && !c3_stale;
    c4_low            <= (c3_bal < ON_LIMIT);
    c4_held           <= !c3_empty;
    c4_lacks          <= !c3_lack[LACK_W-1];
    c4_lack_one       <= (c3_lack < $signed(LACK_W'(CREDIT_BYTES)));
    c4_bound_one      <= (c3_bound < $signed(LACK_W'(CREDIT_BYTES)));
    c4_base.done      <= c3_done + FLUSH_W'(c3_kind == VOQ_OP_FLUSH);
    c4_keep           <= c3_bal - ONE_CREDIT;
    c4_synced         <= c3_synced;
    c4_flush_req      <= c3_flush_req;
    c4_probe          <= c3_probe;
    c4_base.count     <= c3_count;
    c4_base.unknown   <= c3_move || (c3_unknown_in && !c3_stale && !c3_learn);
    c4_base.moves     <= c3_moves_in + MOVE_W'(c3_move);
    c4_named          <= c3_named;
    c4_move           <= c3_move;
    // A balance of an ended session of the old device was written off there
    c4_move_ret       <= $unsigned(c3_move_ret);
    c4_move_send      <= c3_move && c3_old_synced && (c3_word_gen == c3_old_gen)
                      && (c3_move_ret != '0);
    c4_move_status    <= c3_move && c3_synced && !c3_empty;
    c4_move_status_busy <= c3_move && c3_synced;
    c4_old_dev        <= c3_old_dev;
    c4_old_port       <= c3_old_port;
    c4_old_gen        <= c3_old_gen;
    c4_last           <= c3_last;
    c4_rsv            <= c3_rsv;
    c4_dev            <= c3_dev;
    c4_port           <= c3_port;
    c4_enq            <= c3_enq;
    c4_enq_bytes      <= c3_enq_bytes;
    c4_chk            <= c3_chk;
    c4_chk_deq        <= c3_snap;
  end

  assign c4_dec = c4_fixup ? c4_busy : c4_seen;
  assign c4_wr  = c4_valid && c4_dec.wr;

  always_comb begin
    c4_bal = c4_base.bal;
    if (c4_dec.ret == RET_KEEP) begin
      c4_bal = ONE_CREDIT;
    end else if (c4_dec.ret == RET_ALL) begin
      c4_bal = '0;
    end
  end

  always_comb begin
    c4_ret = '0;
    if (c4_dec.ret == RET_KEEP) begin
      c4_ret = $unsigned(c4_keep);
    end else if (c4_dec.ret == RET_ALL) begin
      c4_ret = $unsigned(c4_base.bal);
    end
  end

  // One credit covers the lack after the operation's own return. Only a
  // return of the whole balance changes it, and an empty VOQ sends no ON.
  assign c4_single = !c4_fixup && ((c4_dec.ret == RET_ALL) ? c4_bound_one : c4_lack_one);

  // The scheduler stops issuing after a credit that it sent without the
  // overdraft right, so a VOQ that still lacks credit after taking one asks
  // again. A VOQ at two credits or more sends OFF as before.
  assign c4_reon = c4_reon_cand && c4_low && (c4_held || c4_fixup) && c4_lacks;

  // A message goes out when the queue has room, and is otherwise owed: the
  // return bytes add up in the word and the VOQ's pending bit is set

  assign c4_owed_sum    = c4_base.owed + c4_ret;
  assign c4_send_status = c4_dec.st_valid || c4_reon;
  assign c4_send_ret    = (c4_dec.ret != RET_NONE) || (c4_named && c4_synced && (c4_base.owed != '0));
  assign c4_want        = (c4_wr && (c4_send_status || c4_send_ret))
                       || (c4_valid && !c4_named && c4_send_status) || (c4_valid && c4_settle)
                       || (c4_valid && c4_move_send);
  assign c4_push        = c4_want && msg_in_ready;
  assign c4_defer       = c4_wr && (c4_send_status || c4_send_ret) && !msg_in_ready;

  // A probe is answered with a settle of the count and the balance after the
  // operation. It goes out only with room now and a balance that fits 20
  // bits; the destination probes again otherwise. A probe of a pair that no
  // VOQ port names is answered with its own count and a zero balance.
  always_comb begin
    logic [BAL_W-SETTLE_BAL_W:0] upper;
    upper          = c4_bal[BAL_W-1:SETTLE_BAL_W-1];
    c4_settle_fits = (upper == '0) || (upper == '1);
  end

  assign c4_settle = c4_probe && c4_synced && (c4_settle_fits || !c4_named);

  always_comb begin
    c4_word          = c4_base;
    c4_word.flushed  = c4_dec.flushed;
    c4_word.mark     = c4_dec.mark;
    c4_word.took     = c4_dec.took;
    c4_word.bal      = c4_bal;
    c4_word.returned = c4_base.returned + c4_ret;
    c4_word.owed     = c4_push ? '0 : c4_owed_sum;
  end

  // Copies and forwarding for the enqueue side and the burst path
  assign o_cred_wr_en = c4_wr;
  assign o_cred_wr_addr = c4_voq;
  assign o_cred_wr_deq = c4_word.deq;
  assign o_cred_wr_bal = c4_word.bal;
  assign o_cred_wr_done = c4_word.done;
  assign o_cred_wr_gen = c4_word.gen;
  assign o_cred_wr_moves = c4_word.moves;
  assign o_cred_wr_right = c4_word.right;

  assign o_cfwd_valid = {c6_wr, c5_wr, c4_wr, c3_wr};
  assign o_cfwd_voq = {c6_voq, c5_voq, c4_voq, c3_voq};
  assign o_cfwd_deq = {c6_word.deq, c5_word.deq, c4_word.deq, PKTS_W'(0)};
  assign o_cfwd_bal = {c6_word.bal, c5_word.bal, c4_word.bal, BAL_W'(0)};
  assign o_cfwd_done = {c6_word.done, c5_word.done, c4_word.done, FLUSH_W'(0)};
  assign o_cfwd_gen = {c6_word.gen, c5_word.gen, c4_word.gen, GEN_W'(0)};
  assign o_cfwd_moves = {c6_word.moves, c5_word.moves, c4_word.moves, MOVE_W'(0)};
  assign o_cfwd_right = {c6_word.right, c5_word.right, c4_word.right, 1'b0};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c5_wr <= 1'b0;
      c6_wr <= 1'b0;
    end else begin
      c5_wr <= c4_wr;
      c6_wr <= c5_wr;
    end
  end

  always_ff @(posedge i_clk) begin
    c5_voq  <= c4_voq;
    c5_word <= c4_word;
    c6_voq  <= c5_voq;
    c6_word <= c5_word;
  end

  // ---------------------------------------------------------------------------
  // Events, messages, idle candidates
  // ---------------------------------------------------------------------------

  elig_evt_t                             evt_in;
  logic                                  evt_push;
  logic                                  evt_in_ready;
  // Events leave first at the output, so this queue stays short
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [$clog2(EVT_DEPTH + 1)-1:0] evt_count;
  /* verilator lint_on UNUSEDSIGNAL */
  bundle_t                               msg_in;
  bundle_t                               msg_head;
  logic      [            MSG_CNT_W-1:0] msg_count;
  logic                                  msg_room_r;
  logic                                  move_room_r;

  always_comb begin
    evt_in            = '0;
    evt_in.voq        = full_voq(c4_voq);
    evt_in.dst_dev    = c4_dev;
    evt_in.eligible   = c4_dec.ev_elig;
    evt_in.reserved   = c4_rsv;
    evt_in.burst_done = c4_dec.ev_done;

    msg_in            = '0;
    msg_in.peer       = c4_dev;
    msg_in.port       = c4_port;
    msg_in.tc         = c4_voq[TC_W-1:0];
    msg_in.status     = c4_send_status;
    msg_in.on         = c4_dec.st_on || c4_reon;
    msg_in.single     = c4_single;
    msg_in.ret        = c4_send_ret;
    msg_in.arg        = c4_owed_sum;
    msg_in.settle     = c4_settle;
    msg_in.settle_arg = {c4_base.count, c4_named ? c4_bal[SETTLE_BAL_W-1:0] : SETTLE_BAL_W'(0)};
    msg_in.gen        = c4_base.gen;
    if (c4_move) begin
      msg_in.peer = c4_old_dev;
      msg_in.port = c4_old_port;
      msg_in.ret  = c4_move_send;
      msg_in.arg  = c4_move_ret;
      msg_in.gen  = c4_old_gen;
    end
  end

  assign evt_push = c4_valid && c4_dec.ev_valid;

  pk_fifo #(
    .WIDTH($bits(elig_evt_t)),
    .DEPTH(EVT_DEPTH)
  ) u_evt_q (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(evt_push),
    .o_ready(evt_in_ready),
    .i_data (evt_in),
    .o_valid(o_evt_valid),
    .i_ready(i_evt_pop),
    .o_data (o_evt),
    .o_count(evt_count)
  );

  pk_fifo #(
    .WIDTH($bits(bundle_t)),
    .DEPTH(MSG_DEPTH)
  ) u_msg_q (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(c4_push),
    .o_ready(msg_in_ready),
    .i_data (msg_in),
    .o_valid(o_msg_valid),
    .i_ready(i_msg_pop),
    .o_data (msg_head),
    .o_count(msg_count)
  );

  assign o_msg_peer       = msg_head.peer;
  assign o_msg_port       = msg_head.port;
  assign o_msg_tc         = msg_head.tc;
  assign o_msg_status     = msg_head.status;
  assign o_msg_on         = msg_head.on;
  assign o_msg_single     = msg_head.single;
  assign o_msg_ret        = msg_head.ret;
  assign o_msg_arg        = msg_head.arg;
  assign o_msg_settle     = msg_head.settle;
  assign o_msg_settle_arg = msg_head.settle_arg;
  assign o_msg_gen        = msg_head.gen;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      msg_room_r  <= 1'b0;
      move_room_r <= 1'b0;
    end else begin
      msg_room_r  <= (msg_count + MSG_CNT_W'(MSG_AHEAD)) < MSG_CNT_W'(MSG_DEPTH);
      move_room_r <= (msg_count + MSG_CNT_W'(MSG_AHEAD + 1)) < MSG_CNT_W'(MSG_DEPTH);
    end
  end

  // A renewal's return to the old pair is never owed, because an owed
  // message leaves for the pair named when it is sent. The renewal is
  // issued only while the operations ahead of it cannot fill the queue,
  // counting the one in C4 in the cycle the room was sampled.
  assign o_msg_room = msg_room_r;
  assign o_move_room = move_room_r;
  assign o_pend_valid = c4_defer || (c4_valid && (c4_fixup ? c4_move_status_busy : c4_move_status));
  assign o_pend_voq = c4_voq;

  assign o_flush_req_valid = c4_valid && c4_flush_req;
  assign o_flush_req_voq = c4_voq;

  assign o_idle_push = c4_valid && c4_dec.idle;
  assign o_idle_voq = c4_voq;
  assign o_idle_snap = c4_enq;

  assign o_move_done = c4_valid && c4_move && c4_last;

  // A new wait records the state after the operation. A check that resent
  // for the first time goes back with its own snapshot for the second.
  always_comb begin
    o_arm_valid  = c4_valid && (c4_dec.arm || (c4_dec.resend && !c4_chk[SENT_BIT]));
    o_arm_voq    = c4_voq;
    o_arm_amount = '0;
    o_arm_snap   = c4_base.deq;
    if (c4_dec.arm) begin
      o_arm_amount[GEN_LSB+:GEN_W]     = c4_base.gen;
      o_arm_amount[MOVES_LSB+:MOVE_W] = c4_base.moves;
      o_arm_amount[COUNT_W-1:0]        = c4_base.count;
    end else begin
      o_arm_amount                 = c4_chk;
      o_arm_amount[CHECK_BIT]      = 1'b0;
      o_arm_amount[SENT_BIT]       = 1'b1;
      o_arm_snap                   = c4_chk_deq;
    end
  end

  // ---------------------------------------------------------------------------
  // State reads and counts
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tbl_rsp    <= '0;
      o_credit_in  <= 1'b0;
      o_flush_done <= 1'b0;
    end else begin
      o_credit_in  <= c4_valid && (c4_kind == VOQ_OP_CREDIT);
      o_flush_done <= c4_valid && (c4_kind == VOQ_OP_FLUSH);
      o_tbl_rsp    <= '0;
      if (c4_valid && (c4_kind == VOQ_OP_READ)) begin
        o_tbl_rsp.valid <= 1'b1;
        case (c4_sel)
          3'd0:    o_tbl_rsp.rdata <= 32'(c4_enq_bytes - c4_base.deq_bytes);
          3'd1:    o_tbl_rsp.rdata <= {c4_base.flushed, c4_base.mark, c4_base.unknown, 13'd0, c4_enq - c4_base.deq};
          3'd2:    o_tbl_rsp.rdata <= $unsigned(32'(c4_base.bal));
          3'd3:    o_tbl_rsp.rdata <= 32'(c4_base.credited);
          3'd4:    o_tbl_rsp.rdata <= 32'(c4_base.consumed);
          3'd5:    o_tbl_rsp.rdata <= 32'(c4_base.returned);
          3'd6:    o_tbl_rsp.rdata <= 32'(c4_base.owed);
          default: o_tbl_rsp.rdata <= 32'(c4_base.count);
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Credits in equal consumed plus returned plus held
  a_credit_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    c4_wr |-> (c4_word.credited - c4_word.consumed - c4_word.returned == $unsigned(
    c4_word.bal
  )));

  // The dequeue takes the balance below zero by one packet at most
  a_balance_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c4_wr |-> (c4_word.bal >= -$signed(
    BAL_W'(MAX_PKT_BYTES + 255)
  )));

  a_empty_keeps_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (c4_wr && (c4_dec.ret != RET_NONE)) |-> (c4_word.bal <= ONE_CREDIT));

  a_no_deq_beyond_enq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (c4_valid && !c4_fixup) |-> ((c4_enq - c4_base.deq) < PKTS_W'(BUILD.descriptors + 1)));

  // A credit of an ended session changes neither the credited total nor
  // the count of the word
  a_old_credit_ignored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (c3_valid && c3_credit_old && c3_named) |->
      ((c3_credited == c3_credited_in) && (c3_count == (c3_stale ? '0 : c3_count_in)) && !c3_probe));

  a_evt_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) evt_push |-> evt_in_ready);

  a_return_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (c4_push && msg_in.ret) |-> (msg_in.arg != '0));

  // A renewal's return is never owed, and its debt is at most one packet
  a_move_return_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (c4_valid && c4_move_send) |-> c4_push);

  a_move_return_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (c4_valid && c4_move_send) |-> ($signed(c4_move_ret) >= -$signed(BAL_W'(MAX_PKT_BYTES + 255))));

  // A credit taken is remembered only while the VOQ holds packets
  a_took_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (c4_wr && !c4_fixup && c4_word.took) |-> (c4_enq != c4_base.deq));

  // Waits and resends only for a VOQ that waits toward a synced peer in the
  // current session, and never both from one operation
  a_wait_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (c4_valid && (c4_dec.arm || c4_dec.resend)) |->
      (c4_synced && c4_dec.held && (c4_word.bal <= 0) && !(c4_dec.arm && c4_dec.resend)));

  // A word whose count is unknown has taken no credit since its renewal
  a_unknown_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (c4_wr && c4_word.unknown) |-> ((c4_word.bal == 0) && (c4_word.count == '0)));

  // A credit of a pair that the VOQ port does not name touches no state and
  // sends nothing but OFF and a settle, neither of them owed
  a_unnamed_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (c4_valid && !c4_named) |->
      (!c4_wr && !evt_push && !o_idle_push && !o_arm_valid && !o_flush_req_valid && !c4_defer
       && !c4_dec.st_on && !c4_send_ret));

  // The renewals of a VOQ_ATTR write never flush
  a_move_no_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (c3_valid && c3_move) |-> !c3_flush_req);

  // An unfit stop returns the whole balance and asks for credit
  a_unfit_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (c4_wr && (c4_kind == VOQ_OP_REPORT) && (c4_dec.ret == RET_ALL)) |->
      ((c4_word.bal == 0) && c4_send_status && msg_in.on));

  // A burst that leaves its VOQ waiting asks for credit
  a_report_wait_asks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (c4_wr && (c4_kind == VOQ_OP_REPORT) && c4_synced && (c4_held || c4_fixup) && (c4_word.bal <= 0)) |->
      (c4_send_status && msg_in.on));

  // The overdraft right changes only with a credit taken or a renewal
  a_right_from_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (c3_wr && (c3_right != (c3_right_in && !c3_stale))) |->
      ((c3_kind == VOQ_OP_CREDIT) || c3_renew));

  a_resend_on :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (c4_valid && c4_dec.resend) |-> (c4_send_status && c4_dec.st_on && (c4_kind == VOQ_OP_WALK)));
`endif

endmodule
