// =============================================================================
// pk_voq_cin.sv : credit-side operation sources and issue
// =============================================================================

module pk_voq_cin
  import pk_pkg::*;
#(
  parameter  build_t      BUILD   = BUILD_DEFAULT,
  parameter  int unsigned INIT_AW = 14,
  localparam int unsigned VOQ_AW  = $clog2(BUILD.voqs)
) (
  input logic      i_clk,
  input logic      i_rst_n,
  // Only the walker interval and the idle time are read here
  /* verilator lint_off UNUSEDSIGNAL */
  input regs_cfg_t i_cfg,
  /* verilator lint_on UNUSEDSIGNAL */

  // Table clear and table access
  input logic               i_init_valid,
  input logic [INIT_AW-1:0] i_init_addr,
  input logic               i_map_wr,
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

  // Messages from pk_ctl
  input  logic      i_ctl_msg_valid,
  output logic      o_ctl_msg_ready,
  // Only credits are taken; tag and flow bits are unused
  /* verilator lint_off UNUSEDSIGNAL */
  input  peer_msg_t i_ctl_msg,
  /* verilator lint_on UNUSEDSIGNAL */

  // VOQs left empty with credit
  input logic              i_idle_push,
  input logic [VOQ_AW-1:0] i_idle_voq,
  input logic [      15:0] i_idle_snap,

  // Operation into C0
  output logic    o_op_valid,
  output voq_op_t o_op
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned VOQS = BUILD.voqs;
  localparam int unsigned VOQ_PORTS = BUILD.voq_ports;
  localparam int unsigned DEVICES = BUILD.devices;
  localparam int unsigned SYSPORTS = DEVICES * EGR_PORTS;
  localparam int unsigned SYS_AW = $clog2(SYSPORTS);
  localparam int unsigned DEV_AW = $clog2(DEVICES);
  localparam int unsigned VP_AW = $clog2(VOQ_PORTS);
  localparam int unsigned MAP_W = 1 + VOQ_PORT_W;
  localparam int unsigned RPT_DEPTH = 8;
  localparam int unsigned CQ_DEPTH = 4;
  localparam int unsigned CQ_CNT_W = $clog2(CQ_DEPTH + 1);

  // Emptied VOQs wait here for the idle time. When it is full the walker
  // returns the credit instead.
  localparam int unsigned IDLE_DEPTH = (VOQS < 2048) ? VOQS : 2048;

  // Credits carry a count of 2 KiB units
  localparam int unsigned CREDIT_SHIFT = $clog2(CREDIT_BYTES);
  localparam int unsigned CREDIT_ARG_W = BAL_W - 1 - CREDIT_SHIFT;

  typedef struct packed {
    logic [VOQ_AW-1:0] voq;
    logic [BAL_W-1:0]  amount;
  } credit_t;

  typedef struct packed {
    logic [VOQ_AW-1:0] voq;
    logic [15:0]       snap;
    logic [15:0]       stamp;
  } idle_t;

  function automatic logic [VOQ_W-1:0] full_voq(logic [VOQ_AW-1:0] voq);
    full_voq             = '0;
    full_voq[VOQ_AW-1:0] = voq;
  endfunction

  // ---------------------------------------------------------------------------
  // Credit translation through the mapping copy
  // ---------------------------------------------------------------------------

  logic                   map_wr_en;
  logic    [  SYS_AW-1:0] map_wr_addr;
  logic    [   MAP_W-1:0] map_wr_data;
  logic    [   MAP_W-1:0] map_rd_data;

  logic                   m0_valid;
  logic                   m1_valid;
  logic                   m2_valid;
  logic    [  SYS_AW-1:0] m0_addr;
  logic    [    TC_W-1:0] m0_tc;
  logic    [    TC_W-1:0] m1_tc;
  logic    [    TC_W-1:0] m2_tc;
  logic    [   BAL_W-1:0] m0_amount;
  logic    [   BAL_W-1:0] m1_amount;
  logic    [   BAL_W-1:0] m2_amount;
  logic                   m2_push;
  credit_t                cq_in;
  logic                   cq_in_ready;
  logic                   cq_valid;
  logic                   cq_pop;
  credit_t                cq_head;
  logic    [CQ_CNT_W-1:0] cq_count;
  logic                   msg_take;
  logic                   msg_is_credit;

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

  // Other messages and credits from unknown devices are consumed and dropped
  assign o_ctl_msg_ready = i_rst_n && !i_init_valid
                        && ((cq_count + CQ_CNT_W'(m0_valid) + CQ_CNT_W'(m1_valid) + CQ_CNT_W'(m2_valid))
                            < CQ_CNT_W'(CQ_DEPTH));
  assign msg_take = i_ctl_msg_valid && o_ctl_msg_ready;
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
    m0_addr   <= {i_ctl_msg.peer[DEV_AW-1:0], i_ctl_msg.msg.port};
    m0_tc     <= i_ctl_msg.msg.tc;
    m0_amount <= BAL_W'({i_ctl_msg.msg.arg[CREDIT_ARG_W-1:0], CREDIT_SHIFT'(0)});
    m1_tc     <= m0_tc;
    m1_amount <= m0_amount;
    m2_tc     <= m1_tc;
    m2_amount <= m1_amount;
  end

  assign m2_push = m2_valid && map_rd_data[MAP_W-1]
                && ({1'b0, map_rd_data[VOQ_PORT_W-1:0]} < (VOQ_PORT_W + 1)'(VOQ_PORTS));

  always_comb begin
    cq_in.voq    = {map_rd_data[VP_AW-1:0], m2_tc};
    cq_in.amount = m2_amount;
  end

  pk_fifo #(
    .WIDTH($bits(credit_t)),
    .DEPTH(CQ_DEPTH)
  ) u_credit_q (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(m2_push),
    .o_ready(cq_in_ready),
    .i_data (cq_in),
    .o_valid(cq_valid),
    .i_ready(cq_pop),
    .o_data (cq_head),
    .o_count(cq_count)
  );

  // ---------------------------------------------------------------------------
  // Reports, idle checks, walker and state reads
  // ---------------------------------------------------------------------------

  logic                                    rq_in_ready;
  // Reports are served first, so their depth only covers short stalls. A full
  // idle queue drops the entry, and the walker covers it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [ $clog2(RPT_DEPTH + 1)-1:0] rq_count;
  logic       [$clog2(IDLE_DEPTH + 1)-1:0] iq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    rq_valid;
  logic                                    rq_pop;
  // The empty flag is not used
  /* verilator lint_off UNUSEDSIGNAL */
  burst_rpt_t                              rq_head;
  /* verilator lint_on UNUSEDSIGNAL */

  logic       [                      15:0] now_r;
  idle_t                                   iq_in;
  logic                                    iq_in_ready;
  logic                                    iq_valid;
  logic                                    iq_pop;
  idle_t                                   iq_head;
  logic                                    iq_aged;

  logic       [                      15:0] walk_count_r;
  logic                                    walk_pending_r;
  logic       [                VOQ_AW-1:0] walk_voq_r;
  logic                                    read_pending_r;
  logic                                    issue;
  voq_op_t                                 op_next;
  logic                                    rpt_ok;
  logic                                    read_ok;
  logic                                    walk_ok;
  logic                                    credit_ok;
  logic                                    idle_ok;
  logic       [                VOQ_AW-1:0] last_voq;

  pk_fifo #(
    .WIDTH($bits(burst_rpt_t)),
    .DEPTH(RPT_DEPTH)
  ) u_rpt_q (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_rpt_valid),
    .o_ready(rq_in_ready),
    .i_data (i_rpt),
    .o_valid(rq_valid),
    .i_ready(rq_pop),
    .o_data (rq_head),
    .o_count(rq_count)
  );

  assign iq_in.voq   = i_idle_voq;
  assign iq_in.snap  = i_idle_snap;
  assign iq_in.stamp = now_r;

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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r          <= '0;
      walk_count_r   <= '0;
      walk_pending_r <= 1'b0;
      walk_voq_r     <= '0;
      read_pending_r <= 1'b0;
    end else begin
      now_r <= now_r + 1'b1;

      // One walker visit per status interval
      if (walk_count_r == '0) begin
        walk_count_r   <= (i_cfg.status_interval == '0) ? '0 : i_cfg.status_interval - 1'b1;
        walk_pending_r <= !i_init_valid;
      end else begin
        walk_count_r <= walk_count_r - 1'b1;
      end
      if (issue && (op_next.kind == VOQ_OP_WALK)) begin
        walk_pending_r <= 1'b0;
        walk_voq_r     <= walk_voq_r + 1'b1;
      end

      if (issue && (op_next.kind == VOQ_OP_READ)) begin
        read_pending_r <= 1'b0;
      end
      if (i_state_rd) begin
        read_pending_r <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------

  // Priority: reports, reads, walker, credits, idle checks. An operation
  // never follows one on the same VOQ in the next cycle, because the
  // pipeline computes over two stages.

  assign last_voq = o_op.voq[VOQ_AW-1:0];
  assign rpt_ok    = !i_init_valid && rq_valid && !(o_op_valid && (rq_head.voq[VOQ_AW-1:0] == last_voq));
  assign read_ok   = !i_init_valid && read_pending_r && !(o_op_valid && (i_tbl_addr[VOQ_AW-1:0] == last_voq));
  assign walk_ok = walk_pending_r && !(o_op_valid && (walk_voq_r == last_voq));
  assign credit_ok = !i_init_valid && cq_valid && !(o_op_valid && (cq_head.voq == last_voq));
  assign idle_ok = !i_init_valid && iq_aged && !(o_op_valid && (iq_head.voq == last_voq));

  always_comb begin
    op_next = '0;
    issue   = 1'b1;
    if (rpt_ok) begin
      op_next.kind   = rq_head.flush ? VOQ_OP_FLUSH : VOQ_OP_REPORT;
      op_next.voq    = full_voq(rq_head.voq[VOQ_AW-1:0]);
      op_next.pkts   = rq_head.packets;
      op_next.bytes  = rq_head.bytes[BAL_W-1:0];
      op_next.amount = rq_head.cost[BAL_W-1:0];
    end else if (read_ok) begin
      op_next.kind = VOQ_OP_READ;
      op_next.voq  = full_voq(i_tbl_addr[VOQ_AW-1:0]);
      op_next.snap = 16'(i_tbl_addr[15:VOQ_W]);
    end else if (walk_ok) begin
      op_next.kind = VOQ_OP_WALK;
      op_next.voq  = full_voq(walk_voq_r);
    end else if (credit_ok) begin
      op_next.kind   = VOQ_OP_CREDIT;
      op_next.voq    = full_voq(cq_head.voq);
      op_next.amount = cq_head.amount;
    end else if (idle_ok) begin
      op_next.kind = VOQ_OP_IDLE;
      op_next.voq  = full_voq(iq_head.voq);
      op_next.snap = iq_head.snap;
    end else begin
      issue = 1'b0;
    end
  end

  assign rq_pop = rpt_ok;
  assign cq_pop = credit_ok && !rpt_ok && !read_ok && !walk_ok;
  assign iq_pop = idle_ok && !rpt_ok && !read_ok && !walk_ok && !credit_ok;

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rpt_valid |-> rq_in_ready);

  a_credit_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) m2_push |-> cq_in_ready);

  a_rpt_voq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rpt_valid |-> ({1'b0, i_rpt.voq} < (VOQ_W + 1)'(VOQS)));

  a_no_same_voq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_op_valid && issue) |=> (o_op.voq != $past(
    o_op.voq
  )));
`endif

endmodule
