// =============================================================================
// pk_voq_cin.sv : credit-side operation sources and issue
// =============================================================================

module pk_voq_cin
  import pk_pkg::*;
#(
  parameter  build_t      BUILD     = BUILD_DEFAULT,
  parameter  int unsigned INIT_AW   = 14,
  parameter  int unsigned RPT_DEPTH = 16,
  parameter  int unsigned GEN_W     = VOQ_GEN_W,
  parameter  int unsigned MOVE_W    = 3,
  localparam int unsigned DEVICES   = BUILD.devices,
  localparam int unsigned VOQ_AW    = $clog2(BUILD.voqs),
  localparam int unsigned RPT_CNT_W = $clog2(RPT_DEPTH + 1)
) (
  input logic      i_clk,
  input logic      i_rst_n,
  // Only the walker interval, the idle time and the guard time are read here
  /* verilator lint_off UNUSEDSIGNAL */
  input regs_cfg_t i_cfg,
  /* verilator lint_on UNUSEDSIGNAL */

  // Table clear and table access
  input logic               i_init_valid,
  input logic [INIT_AW-1:0] i_init_addr,
  input logic               i_map_wr,
  input logic               i_attr_wr,
  input logic               i_move_active,
  input logic [DEV_W+PORT_W-1:0] i_attr_old,
  input logic               i_state_rd,
  // Table words carry fields of other tables
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [       15:0] i_tbl_addr,
  input logic [       31:0] i_tbl_wdata,
  /* verilator lint_on UNUSEDSIGNAL */

  // Burst reports from pk_buf
  input logic       i_rpt_valid,
  // Byte counts above the total width wrap with it, and emptiness comes
  // from the totals rather than the report's flag
  /* verilator lint_off UNUSEDSIGNAL */
  input burst_rpt_t i_rpt,
  /* verilator lint_on UNUSEDSIGNAL */

  // Messages from pk_ctl, and the generation of each device that a credit
  // is taken in
  input  logic                                  i_ctl_msg_valid,
  output logic                                  o_ctl_msg_ready,
  output logic                                  o_credit_taken,
  // Only credits are taken; tag and flow bits are unused
  /* verilator lint_off UNUSEDSIGNAL */
  input  peer_msg_t                             i_ctl_msg,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic      [DEVICES-1:0][    GEN_W-1:0] i_peer_gen,

  // VOQs left empty with credit
  input logic              i_idle_push,
  input logic [VOQ_AW-1:0] i_idle_voq,
  input logic [      15:0] i_idle_snap,

  // Waits for credit from the credit side (new or resent once) and from the
  // enqueue side (an ON at or below zero balance)
  input logic              i_arm_cr_valid,
  input logic [VOQ_AW-1:0] i_arm_cr_voq,
  input logic [ BAL_W-1:0] i_arm_cr_amount,
  input logic [      15:0] i_arm_cr_snap,
  input logic              i_arm_enq_valid,
  input logic [VOQ_AW-1:0] i_arm_enq_voq,
  input logic [      15:0] i_arm_enq_deq,
  input logic [ GEN_W-1:0] i_arm_enq_gen,

  // Generation and move count of each burst handed to pk_buf, in burst
  // order
  input  logic                 i_tag_valid,
  input  logic [    GEN_W-1:0] i_tag_gen,
  input  logic [   MOVE_W-1:0] i_tag_moves,
  output logic [RPT_CNT_W-1:0] o_rpt_outstanding,

  // Deferred messages, and room for them in the message queue
  input logic              i_pend_cr_valid,
  input logic [VOQ_AW-1:0] i_pend_cr_voq,
  input logic              i_pend_enq_valid,
  input logic [VOQ_AW-1:0] i_pend_enq_voq,
  input logic              i_msg_room,
  input logic              i_move_room,

  // Peer resets start a pass over the VOQs, which needs room for flushes
  input logic i_peer_reset,
  input logic i_flush_room,

  // Operation into C0
  output logic    o_op_valid,
  output voq_op_t o_op
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned VOQS = BUILD.voqs;
  localparam int unsigned VOQ_PORTS = BUILD.voq_ports;
  localparam int unsigned SYSPORTS = DEVICES * EGR_PORTS;
  localparam int unsigned SYS_AW = $clog2(SYSPORTS);
  localparam int unsigned DEV_AW = $clog2(DEVICES);
  localparam int unsigned VP_AW = $clog2(VOQ_PORTS);
  localparam int unsigned MAP_W = 1 + VOQ_PORT_W;
  localparam int unsigned PAIR_W = DEV_W + PORT_W;
  localparam int unsigned CQ_DEPTH = 4;

  // While other sources have work, the peer-reset pass takes one issue slot
  // in this many cycles
  localparam int unsigned PASS_SHARE = 8;
  localparam int unsigned SHARE_W = $clog2(PASS_SHARE);
  localparam int unsigned CQ_AW = $clog2(CQ_DEPTH);
  localparam int unsigned CQ_CNT_W = $clog2(CQ_DEPTH + 1);

  // Emptied VOQs wait here for the idle time. When it is full the walker
  // returns the credit instead.
  localparam int unsigned IDLE_DEPTH = (VOQS < 2048) ? VOQS : 2048;

  // The resend queue is as deep, and the walker also covers a full one.
  // Waits from the enqueue side pass a small queue first.
  localparam int unsigned RESEND_DEPTH = IDLE_DEPTH;
  localparam int unsigned ARM_DEPTH = 4;

  // Fields of a wait, as the credit side reads them from a walker operation
  localparam int unsigned CHECK_BIT = BAL_W - 1;
  localparam int unsigned ENQ_BIT = BAL_W - 2;
  localparam int unsigned SENT_BIT = BAL_W - 3;
  localparam int unsigned GEN_LSB = SENT_BIT - GEN_W;

  localparam int unsigned CREDIT_SHIFT = $clog2(CREDIT_BYTES);
  localparam int unsigned COUNT_W = CREDIT_COUNT_W;

  // A credit of a pair that no MAP entry names has no VOQ. It is queued on
  // the index of VOQ port 0 in its class with the unmapped flag, and is
  // answered without touching any word. An entry also keeps the
  // count before its first message: that count for a probe, one less for a
  // credit. A VOQ whose count is unknown takes the credits from there.
  typedef struct packed {
    logic [VOQ_AW-1:0]    voq;
    logic [PAIR_W-1:0]    pair;
    logic                 unmapped;
    logic [COUNT_W-1:0]   count;
    logic                 probe;
    logic [COUNT_W-1:0]   base;
    logic [VOQ_GEN_W-1:0] gen;
    logic                 right;
  } credit_t;

  // The count that is further on, modulo 2^12 within half the range
  function automatic logic [COUNT_W-1:0] newer(logic [COUNT_W-1:0] held,
                                               logic [COUNT_W-1:0] arrived);
    logic [COUNT_W-1:0] step;
    step = arrived - held;
    return ((step != '0) && !step[COUNT_W-1]) ? arrived : held;
  endfunction

  typedef struct packed {
    logic [VOQ_AW-1:0] voq;
    logic [15:0]       snap;
    logic [15:0]       stamp;
  } idle_t;

  typedef struct packed {
    logic [VOQ_AW-1:0] voq;
    logic [BAL_W-1:0]  amount;
    logic [15:0]       snap;
  } wait_t;

  typedef struct packed {
    wait_t       entry;
    logic [15:0] stamp;
  } resend_t;

  typedef struct packed {
    logic [VOQ_AW-1:0]    voq;
    logic [15:0]          packets;
    logic [BAL_W-1:0]     bytes;
    logic [BAL_W-1:0]     cost;
    logic                 flush;
    logic [GEN_W-1:0]     gen;
    logic [MOVE_W-1:0]    moves;
    logic                 unfit;
    logic [PKT_COST_W-1:0] head;
  } rpt_t;

  function automatic logic [VOQ_W-1:0] full_voq(logic [VOQ_AW-1:0] voq);
    full_voq             = '0;
    full_voq[VOQ_AW-1:0] = voq;
  endfunction

  // ---------------------------------------------------------------------------
  // Credit translation through the mapping copy
  // ---------------------------------------------------------------------------

  logic                  map_wr_en;
  logic    [ SYS_AW-1:0] map_wr_addr;
  logic    [  MAP_W-1:0] map_wr_data;
  logic    [  MAP_W-1:0] map_rd_data;

  logic                  m0_valid;
  logic                  m1_valid;
  logic                  m2_valid;
  logic    [ SYS_AW-1:0] m0_addr;
  logic    [ PAIR_W-1:0] m0_pair;
  logic    [ PAIR_W-1:0] m1_pair;
  logic    [ PAIR_W-1:0] m2_pair;
  logic                  m2_mapped;
  logic    [   TC_W-1:0] m0_tc;
  logic    [   TC_W-1:0] m1_tc;
  logic    [   TC_W-1:0] m2_tc;
  logic    [COUNT_W-1:0] m0_count;
  logic    [COUNT_W-1:0] m1_count;
  logic    [COUNT_W-1:0] m2_count;
  logic                  m0_probe;
  logic                  m1_probe;
  logic                  m2_probe;
  logic  [VOQ_GEN_W-1:0] m0_gen;
  logic  [VOQ_GEN_W-1:0] m1_gen;
  logic  [VOQ_GEN_W-1:0] m2_gen;
  logic                  m0_right;
  logic                  m1_right;
  logic                  m2_right;
  logic                  m2_push;
  credit_t               cq_in;
  logic                  cq_valid;
  logic                  cq_pop;
  credit_t               cq_head;
  logic                  ready_r;
  logic                  msg_take;
  logic                  msg_is_credit;

  always_comb begin
    map_wr_en   = i_map_wr;
    map_wr_addr = i_tbl_addr[SYS_AW-1:0];
    map_wr_data = {i_tbl_wdata[15], i_tbl_wdata[VOQ_PORT_W-1:0]};
    if (i_init_valid) begin
      map_wr_en   = ({1'b0, i_init_addr} < (INIT_AW + 1)'(SYSPORTS));
      map_wr_addr = i_init_addr[SYS_AW-1:0];
      map_wr_data = '0;
    end
  end

  pk_ram_1r1w #(
    .WIDTH(MAP_W),
    .DEPTH(SYSPORTS)
  ) u_map (
    .i_clk    (i_clk),
    .i_wr_en  (map_wr_en),
    .i_wr_addr(map_wr_addr),
    .i_wr_data(map_wr_data),
    .i_rd_en  (m0_valid),
    .i_rd_addr(m0_addr),
    .o_rd_data(map_rd_data)
  );

  // Every message is taken in the cycle it arrives. Other messages and
  // credits from unknown devices are consumed and dropped. The ready rises
  // one cycle after the clear ends, so that it leaves from a flop.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= !i_init_valid;
    end
  end

  assign o_ctl_msg_ready = ready_r;
  assign msg_take = i_ctl_msg_valid && ready_r;
  assign msg_is_credit   = (i_ctl_msg.msg.msg_type == MSG_CREDIT)
                        && ({1'b0, i_ctl_msg.peer} < (DEV_W + 1)'(DEVICES));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m0_valid <= 1'b0;
      m1_valid <= 1'b0;
      m2_valid <= 1'b0;
    end else begin
      m0_valid <= msg_take && msg_is_credit;
      m1_valid <= m0_valid;
      m2_valid <= m1_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    m0_addr  <= {i_ctl_msg.peer[DEV_AW-1:0], i_ctl_msg.msg.port};
    m0_pair  <= {i_ctl_msg.msg.port, i_ctl_msg.peer};
    m1_pair  <= m0_pair;
    m2_pair  <= m1_pair;
    m0_tc    <= i_ctl_msg.msg.tc;
    m0_count <= {i_ctl_msg.msg.reserved_tc, i_ctl_msg.msg.tag};
    m0_probe <= (i_ctl_msg.msg.arg == '0);
    m0_right <= i_ctl_msg.msg.on && (i_ctl_msg.msg.arg != '0);
    m0_gen   <= i_peer_gen[i_ctl_msg.peer[DEV_AW-1:0]][VOQ_GEN_W-1:0];
    m1_tc    <= m0_tc;
    m1_count <= m0_count;
    m1_probe <= m0_probe;
    m1_gen   <= m0_gen;
    m1_right <= m0_right;
    m2_tc    <= m1_tc;
    m2_count <= m1_count;
    m2_probe <= m1_probe;
    m2_gen   <= m1_gen;
    m2_right <= m1_right;
  end

  // A credit of an unmapped pair goes on too, for its flow status OFF and,
  // if a probe, its settle
  assign m2_mapped = map_rd_data[MAP_W-1]
                  && ({1'b0, map_rd_data[VOQ_PORT_W-1:0]} < (VOQ_PORT_W + 1)'(VOQ_PORTS));
  assign m2_push = m2_valid;

  // Count every credit message here, ahead of the queue, because merged and
  // replaced entries leave fewer operations than messages
  assign o_credit_taken = m0_valid;

  always_comb begin
    cq_in.voq      = {m2_mapped ? map_rd_data[VP_AW-1:0] : VP_AW'(0), m2_tc};
    cq_in.pair     = m2_pair;
    cq_in.unmapped = !m2_mapped;
    cq_in.count    = m2_count;
    cq_in.probe    = m2_probe;
    cq_in.base     = m2_probe ? m2_count : m2_count - 1'b1;
    cq_in.gen      = m2_gen;
    cq_in.right    = m2_right;
  end

  // Credit queue. A credit for the VOQ at the tail merges into that entry,
  // which keeps the count that is further on and a probe of either, so
  // neighbouring entries never share a VOQ and the head is held back by the
  // same-VOQ issue rule for one cycle at most. A credit taken after a reset
  // of its device, or of another pair that a second MAP entry sends to the
  // same VOQ, replaces the tail entry, because their counts do not compare.
  // Unmapped entries only meet each other, and are exempt from the rule.
  credit_t [CQ_DEPTH-1:0] cq_r;
  logic    [   CQ_AW-1:0] cq_head_r;
  logic    [   CQ_AW-1:0] cq_tail_r;
  logic    [CQ_CNT_W-1:0] cq_count_r;
  logic    [   CQ_AW-1:0] cq_last;
  logic                   cq_merge;
  logic                   cq_add;
  logic    [ COUNT_W-1:0] cq_kept;

  assign cq_last = cq_tail_r - 1'b1;
  assign cq_merge = m2_push && (cq_count_r != '0) && (cq_r[cq_last].voq == cq_in.voq)
                 && (cq_r[cq_last].unmapped == cq_in.unmapped)
                 && !((cq_count_r == CQ_CNT_W'(1'b1)) && cq_pop);
  assign cq_add = m2_push && !cq_merge;
  assign cq_kept = newer(cq_r[cq_last].count, cq_in.count);
  assign cq_valid = (cq_count_r != '0);
  assign cq_head = cq_r[cq_head_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cq_head_r  <= '0;
      cq_tail_r  <= '0;
      cq_count_r <= '0;
    end else begin
      cq_head_r  <= cq_head_r + CQ_AW'(cq_pop);
      cq_tail_r  <= cq_tail_r + CQ_AW'(cq_add);
      cq_count_r <= cq_count_r + CQ_CNT_W'(cq_add) - CQ_CNT_W'(cq_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (cq_merge && ((cq_r[cq_last].gen != cq_in.gen) || (cq_r[cq_last].pair != cq_in.pair))) begin
      cq_r[cq_last] <= cq_in;
    end else if (cq_merge) begin
      cq_r[cq_last].count <= cq_kept;
      cq_r[cq_last].probe <= cq_r[cq_last].probe || cq_in.probe;
      // The right belongs to the message whose count is kept
      if (cq_kept != cq_r[cq_last].count) begin
        cq_r[cq_last].right <= cq_in.right;
      end
    end
    if (cq_add) begin
      cq_r[cq_tail_r] <= cq_in;
    end
  end

  // ---------------------------------------------------------------------------
  // Reports, idle checks, walker, deferred messages and state reads
  // ---------------------------------------------------------------------------

  // Every burst yields one report. The burst path starts a burst only while
  // the reports it can still cause fit in the report queue.
  logic                                 tag_valid;
  logic    [          MOVE_W+GEN_W-1:0] tag_head;
  // The tag queue and the report queue are bounded by the outstanding count
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                 tag_in_ready;
  logic    [             RPT_CNT_W-1:0] tag_count;
  logic                                 rq_in_ready;
  logic    [             RPT_CNT_W-1:0] rq_count;
  logic    [$clog2(IDLE_DEPTH + 1)-1:0] iq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  rpt_t                                 rq_in;
  logic                                 rq_valid;
  logic                                 rq_pop;
  rpt_t                                 rq_head;
  logic    [             RPT_CNT_W-1:0] outstanding_r;

  logic    [                      15:0] now_r;
  idle_t                                iq_in;
  logic                                 iq_in_ready;
  logic                                 iq_valid;
  logic                                 iq_pop;
  idle_t                                iq_head;
  logic                                 iq_aged;

  logic                                 pend_valid;
  logic    [                VOQ_AW-1:0] pend_voq;
  logic                                 pend_take;

  wait_t                                arm_enq;
  wait_t                                arm_head;
  logic                                 arm_valid;
  logic                                 arm_pop;
  // Only fullness matters for the small queue and the resend queue
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                 arm_in_ready;
  logic    [   $clog2(ARM_DEPTH + 1)-1:0] arm_count;
  logic    [$clog2(RESEND_DEPTH + 1)-1:0] rs_count;
  /* verilator lint_on UNUSEDSIGNAL */
  resend_t                              rs_in;
  logic                                 rs_push;
  logic                                 rs_in_ready;
  logic                                 rs_valid;
  logic                                 rs_pop;
  resend_t                              rs_head;
  logic    [                      15:0] resend_wait_r;
  logic                                 rs_due_r;
  logic                                 rs_due;
  logic                                 check_ok;
  logic                                 take_walk;
  logic                                 take_check;

  logic    [                      15:0] walk_count_r;
  logic                                 walk_pending_r;
  logic    [                VOQ_AW-1:0] walk_voq_r;
  logic                                 read_pending_r;
  logic                                 rpt_turn_r;
  logic    [                  VOQ_AW:0] pass_left_r;
  logic    [                VOQ_AW-1:0] pass_voq_r;
  logic    [               SHARE_W-1:0] share_r;
  logic                                 pass_ok;
  logic                                 take_pass;
  logic                                 issue;
  voq_op_t                              op_next;
  logic                                 rpt_ok;
  logic                                 read_ok;
  logic                                 walk_ok;
  logic                                 send_ok;
  logic                                 credit_ok;
  logic                                 idle_ok;
  logic                                 other_ok;
  logic                                 take_credit;
  logic                                 take_rpt;
  logic    [                VOQ_AW-1:0] last_voq;
  logic                                 last_unmapped;

  // Renewals of the eight VOQs of a VOQ port after its VOQ_ATTR write
  logic    [                       3:0] move_left_r;
  logic    [                 VP_AW-1:0] move_port_r;
  logic    [                  TC_W-1:0] move_tc_r;
  logic    [                PAIR_W-1:0] move_old_r;
  logic                                 move_ok;
  logic                                 take_move;

  pk_fifo #(
    .WIDTH(MOVE_W + GEN_W),
    .DEPTH(RPT_DEPTH)
  ) u_tag_q (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_tag_valid),
    .o_ready(tag_in_ready),
    .i_data ({i_tag_moves, i_tag_gen}),
    .o_valid(tag_valid),
    .i_ready(i_rpt_valid),
    .o_data (tag_head),
    .o_count(tag_count)
  );

  always_comb begin
    rq_in         = '0;
    rq_in.voq     = i_rpt.voq[VOQ_AW-1:0];
    rq_in.packets = i_rpt.packets;
    rq_in.bytes   = i_rpt.bytes[BAL_W-1:0];
    rq_in.cost    = i_rpt.cost[BAL_W-1:0];
    rq_in.flush   = i_rpt.flush;
    rq_in.unfit   = i_rpt.unfit;
    rq_in.head    = i_rpt.head;
    rq_in.gen     = tag_head[GEN_W-1:0];
    rq_in.moves   = tag_head[GEN_W+:MOVE_W];
  end

  pk_fifo #(
    .WIDTH($bits(rpt_t)),
    .DEPTH(RPT_DEPTH)
  ) u_rpt_q (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_rpt_valid),
    .o_ready(rq_in_ready),
    .i_data (rq_in),
    .o_valid(rq_valid),
    .i_ready(rq_pop),
    .o_data (rq_head),
    .o_count(rq_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + RPT_CNT_W'(i_tag_valid) - RPT_CNT_W'(rq_pop);
    end
  end

  assign o_rpt_outstanding = outstanding_r;

  assign iq_in.voq = i_idle_voq;
  assign iq_in.snap = i_idle_snap;
  assign iq_in.stamp = now_r;

  // A full idle queue drops the entry, and the walker covers it
  pk_fifo_ram #(
    .WIDTH($bits(idle_t)),
    .DEPTH(IDLE_DEPTH)
  ) u_idle_q (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_idle_push && iq_in_ready),
    .o_ready(iq_in_ready),
    .i_data (iq_in),
    .o_valid(iq_valid),
    .i_ready(iq_pop),
    .o_data (iq_head),
    .o_count(iq_count)
  );

  assign iq_aged = iq_valid && ((now_r - iq_head.stamp) >= i_cfg.rtt_interval);

  // Waits for credit. A credit-side push goes straight in; an enqueue-side
  // one waits in the small queue for a cycle without it. Either is dropped
  // when its queue is full, and the walker covers the VOQ.
  always_comb begin
    arm_enq                        = '0;
    arm_enq.voq                    = i_arm_enq_voq;
    arm_enq.amount[ENQ_BIT]        = 1'b1;
    arm_enq.amount[GEN_LSB+:GEN_W] = i_arm_enq_gen;
    arm_enq.snap                   = i_arm_enq_deq;
  end

  pk_fifo #(
    .WIDTH($bits(wait_t)),
    .DEPTH(ARM_DEPTH)
  ) u_arm_q (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_arm_enq_valid),
    .o_ready(arm_in_ready),
    .i_data (arm_enq),
    .o_valid(arm_valid),
    .i_ready(arm_pop),
    .o_data (arm_head),
    .o_count(arm_count)
  );

  assign arm_pop = arm_valid && !i_arm_cr_valid;
  assign rs_push = (i_arm_cr_valid || arm_valid) && rs_in_ready;

  always_comb begin
    rs_in.entry = arm_head;
    rs_in.stamp = now_r;
    if (i_arm_cr_valid) begin
      rs_in.entry.voq    = i_arm_cr_voq;
      rs_in.entry.amount = i_arm_cr_amount;
      rs_in.entry.snap   = i_arm_cr_snap;
    end
  end

  pk_fifo_ram #(
    .WIDTH($bits(resend_t)),
    .DEPTH(RESEND_DEPTH)
  ) u_resend_q (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(rs_push),
    .o_ready(rs_in_ready),
    .i_data (rs_in),
    .o_valid(rs_valid),
    .i_ready(rs_pop),
    .o_data (rs_head),
    .o_count(rs_count)
  );

  // The resend interval exceeds the largest control-cell delay, which half
  // the guard time does by its own rule. The head stays due once it is, so
  // a head held back behind a busy pipeline never wraps its age.
  assign rs_due = rs_valid && (rs_due_r || ((now_r - rs_head.stamp) >= resend_wait_r));

  pk_voq_pend #(
    .VOQS   (VOQS),
    .INIT_AW(INIT_AW)
  ) u_pend (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_init_valid (i_init_valid),
    .i_init_addr  (i_init_addr),
    .i_set_a_valid(i_pend_cr_valid),
    .i_set_a_voq  (i_pend_cr_voq),
    .i_set_b_valid(i_pend_enq_valid),
    .i_set_b_voq  (i_pend_enq_voq),
    .o_valid      (pend_valid),
    .o_voq        (pend_voq),
    .i_take       (pend_take)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r          <= '0;
      walk_count_r   <= '0;
      walk_pending_r <= 1'b0;
      walk_voq_r     <= '0;
      read_pending_r <= 1'b0;
      rpt_turn_r     <= 1'b1;
      pass_left_r    <= '0;
      pass_voq_r     <= '0;
      move_left_r    <= '0;
      move_port_r    <= '0;
      move_tc_r      <= '0;
      share_r        <= '0;
      resend_wait_r  <= '0;
      rs_due_r       <= 1'b0;
    end else begin
      now_r <= now_r + 1'b1;
      resend_wait_r <= (i_cfg.rtt_interval > {1'b0, i_cfg.sync_guard[15:1]})
                     ? i_cfg.rtt_interval : {1'b0, i_cfg.sync_guard[15:1]};
      rs_due_r <= rs_due && !rs_pop;

      // One walker visit per status interval
      if (walk_count_r == '0) begin
        walk_count_r   <= (i_cfg.status_interval == '0) ? '0 : i_cfg.status_interval - 1'b1;
        walk_pending_r <= !i_init_valid;
      end else begin
        walk_count_r <= walk_count_r - 1'b1;
      end
      if (take_walk) begin
        walk_pending_r <= 1'b0;
        walk_voq_r     <= walk_voq_r + 1'b1;
      end

      if (issue && (op_next.kind == VOQ_OP_READ)) begin
        read_pending_r <= 1'b0;
      end
      if (i_state_rd) begin
        read_pending_r <= 1'b1;
      end

      if (!take_credit && !take_move && !take_pass && rpt_ok && other_ok) begin
        rpt_turn_r <= !rpt_turn_r;
      end

      // A new peer reset restarts the pass from where it stands
      if (take_pass) begin
        share_r <= SHARE_W'(PASS_SHARE - 1);
      end else if (share_r != '0) begin
        share_r <= share_r - 1'b1;
      end
      if (take_pass) begin
        pass_voq_r  <= pass_voq_r + 1'b1;
        pass_left_r <= pass_left_r - 1'b1;
      end
      if (i_peer_reset) begin
        pass_left_r <= (VOQ_AW + 1)'(VOQS);
      end

      if (take_move) begin
        move_left_r <= move_left_r - 1'b1;
        move_tc_r   <= move_tc_r + 1'b1;
      end
      if (i_attr_wr) begin
        move_left_r <= 4'(CLASSES);
        move_port_r <= i_tbl_addr[VP_AW-1:0];
        move_tc_r   <= '0;
        move_old_r  <= i_attr_old;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------

  // Credits go first, so a credit never waits behind reports, and the
  // renewals of a VOQ_ATTR write next, so that the write is answered soon.
  // Reports and the other sources take turns when both wait. An operation
  // never follows one on the same VOQ in the next cycle, because the
  // pipeline computes over two stages. An unmapped credit writes no word
  // and is exempt.
  // Until its renewals are done, a VOQ port whose VOQ_ATTR write is under
  // way takes only credits and the renewals. Any other operation would meet
  // the new attributes with a word of the old pair.
  function automatic logic moving(logic [VP_AW-1:0] voq_port);
    return i_move_active && (voq_port == i_tbl_addr[VP_AW-1:0]);
  endfunction

  assign last_voq = o_op.voq[VOQ_AW-1:0];
  assign last_unmapped = (o_op.kind == VOQ_OP_CREDIT) && o_op.bytes[0];
  assign credit_ok = !i_init_valid && cq_valid
                  && !(o_op_valid && !last_unmapped && !cq_head.unmapped && (cq_head.voq == last_voq));
  assign move_ok = !i_init_valid && (move_left_r != '0) && i_move_room
                && !(o_op_valid && ({move_port_r, move_tc_r} == last_voq));
  assign rpt_ok = !i_init_valid && rq_valid && !(o_op_valid && (rq_head.voq == last_voq))
                && !moving(rq_head.voq[VOQ_AW-1:TC_W]);
  assign read_ok   = !i_init_valid && read_pending_r && !(o_op_valid && (i_tbl_addr[VOQ_AW-1:0] == last_voq));
  assign walk_ok = walk_pending_r && !(o_op_valid && (walk_voq_r == last_voq))
                && !moving(walk_voq_r[VOQ_AW-1:TC_W]);
  assign send_ok   = !i_init_valid && pend_valid && i_msg_room && !(o_op_valid && (pend_voq == last_voq))
                  && !moving(pend_voq[VOQ_AW-1:TC_W]);
  assign idle_ok = !i_init_valid && iq_aged && !(o_op_valid && (iq_head.voq == last_voq))
                && !moving(iq_head.voq[VOQ_AW-1:TC_W]);
  assign check_ok = !i_init_valid && rs_due && !(o_op_valid && (rs_head.entry.voq == last_voq))
                 && !moving(rs_head.entry.voq[VOQ_AW-1:TC_W]);
  assign other_ok = read_ok || walk_ok || send_ok || idle_ok || check_ok;
  assign pass_ok   = !i_init_valid && (pass_left_r != '0) && i_flush_room
                  && !(o_op_valid && (pass_voq_r == last_voq))
                  && !moving(pass_voq_r[VOQ_AW-1:TC_W]);

  // The pass takes a slot that nothing else wants, or its turn in
  // PASS_SHARE cycles after credits
  assign take_credit = credit_ok;
  assign take_move = !take_credit && move_ok;
  assign take_pass = !take_credit && !take_move && pass_ok && ((share_r == '0) || !(rpt_ok || other_ok));
  assign take_rpt = !take_credit && !take_move && !take_pass && rpt_ok && (rpt_turn_r || !other_ok);

  always_comb begin
    op_next    = '0;
    issue      = 1'b1;
    take_walk  = 1'b0;
    take_check = 1'b0;
    if (take_credit) begin
      op_next.kind     = VOQ_OP_CREDIT;
      op_next.voq      = full_voq(cq_head.voq);
      op_next.pkts     = 16'(cq_head.pair);
      op_next.bytes    = BAL_W'({cq_head.base, cq_head.unmapped});
      op_next.amount   = BAL_W'({cq_head.count, CREDIT_SHIFT'(0)});
      op_next.snap     = {cq_head.gen, cq_head.probe, cq_head.count};
      op_next.flag     = cq_head.right;
    end else if (take_move) begin
      op_next.kind    = VOQ_OP_PASS;
      op_next.voq     = full_voq({move_port_r, move_tc_r});
      op_next.snap[0] = 1'b1;
      op_next.snap[1] = (move_left_r == 4'd1);
      op_next.pkts    = 16'(move_old_r);
    end else if (take_pass) begin
      op_next.kind = VOQ_OP_PASS;
      op_next.voq  = full_voq(pass_voq_r);
    end else if (take_rpt) begin
      op_next.kind   = rq_head.flush ? VOQ_OP_FLUSH : VOQ_OP_REPORT;
      op_next.voq    = full_voq(rq_head.voq);
      op_next.pkts   = rq_head.packets;
      op_next.bytes  = rq_head.bytes;
      op_next.amount = rq_head.cost;
      op_next.snap   = 16'({rq_head.moves, rq_head.gen});
      op_next.flag   = rq_head.unfit;
      op_next.head   = rq_head.head;
    end else if (read_ok) begin
      op_next.kind = VOQ_OP_READ;
      op_next.voq  = full_voq(i_tbl_addr[VOQ_AW-1:0]);
      op_next.snap = 16'(i_tbl_addr[15:VOQ_W]);
    end else if (walk_ok) begin
      op_next.kind = VOQ_OP_WALK;
      op_next.voq  = full_voq(walk_voq_r);
      take_walk    = 1'b1;
    end else if (send_ok) begin
      op_next.kind = VOQ_OP_SEND;
      op_next.voq  = full_voq(pend_voq);
    end else if (idle_ok) begin
      op_next.kind = VOQ_OP_IDLE;
      op_next.voq  = full_voq(iq_head.voq);
      op_next.snap = iq_head.snap;
    end else if (check_ok) begin
      op_next.kind              = VOQ_OP_WALK;
      op_next.voq               = full_voq(rs_head.entry.voq);
      op_next.amount            = rs_head.entry.amount;
      op_next.amount[CHECK_BIT] = 1'b1;
      op_next.snap              = rs_head.entry.snap;
      take_check                = 1'b1;
    end else begin
      issue = 1'b0;
    end
  end

  assign cq_pop    = take_credit;
  assign rq_pop    = take_rpt;
  assign pend_take = issue && !take_pass && (op_next.kind == VOQ_OP_SEND);
  assign iq_pop    = issue && (op_next.kind == VOQ_OP_IDLE);
  assign rs_pop    = take_check;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_op_valid <= 1'b0;
    end else begin
      o_op_valid <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      o_op <= op_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_rpt_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rpt_valid |-> (rq_in_ready && tag_valid));

  a_tag_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tag_valid |-> tag_in_ready);

  a_outstanding_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(outstanding_r) <= int'(RPT_DEPTH));

  a_credit_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    m2_push |-> (cq_merge || (cq_count_r != CQ_CNT_W'(CQ_DEPTH)) || cq_pop));

  a_rpt_voq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rpt_valid |-> ({1'b0, i_rpt.voq} < (VOQ_W + 1)'(VOQS)));

  // A wait is checked only once it is due
  a_check_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_check |-> (rs_due && !take_walk));

  // The small queue gives way to the credit side and empties into the
  // resend queue in order
  a_arm_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    arm_pop |-> (!rs_in_ready || (rs_push && (rs_in.entry == arm_head))));

  a_no_same_voq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_op_valid && issue && !last_unmapped) |=> ((o_op.voq != $past(
    o_op.voq
  )) || last_unmapped));

  // Only credits and renewals reach a VOQ port during its VOQ_ATTR write
  a_move_port_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (issue && i_move_active && !take_credit && !take_move && (op_next.kind != VOQ_OP_READ)) |->
      (op_next.voq[VOQ_AW-1:TC_W] != i_tbl_addr[VP_AW-1:0]));

  // A VOQ_ATTR write never meets the renewals of the one before
  a_move_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_attr_wr |-> (move_left_r == '0));
`endif

endmodule
