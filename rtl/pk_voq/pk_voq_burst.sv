// =============================================================================
// pk_voq_burst.sv : burst and flush issue to pk_buf
// =============================================================================

module pk_voq_burst
  import pk_pkg::*;
#(
  parameter  build_t      BUILD     = BUILD_DEFAULT,
  parameter  int unsigned INIT_AW   = 14,
  parameter  int unsigned RPT_DEPTH = 16,
  localparam int unsigned DEVICES   = BUILD.devices,
  localparam int unsigned VOQ_AW    = $clog2(BUILD.voqs),
  parameter  int unsigned GEN_W     = VOQ_GEN_W,
  parameter  int unsigned MOVE_W    = 3,
  localparam int unsigned RPT_CNT_W = $clog2(RPT_DEPTH + 1),
  localparam int unsigned FLUSH_W   = $clog2(RPT_DEPTH) + 1
) (
  input logic i_clk,
  input logic i_rst_n,

  // Table clear and attribute table
  input  logic                   i_init_valid,
  input  logic     [INIT_AW-1:0] i_init_addr,
  input  logic                   i_attr_wr,
  input  logic                   i_attr_rd,
  // Table words carry fields of other tables
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic     [       15:0] i_tbl_addr,
  input  logic     [       31:0] i_tbl_wdata,
  /* verilator lint_on UNUSEDSIGNAL */
  output tbl_rsp_t               o_tbl_rsp,

  // Requests
  input  logic                                i_burst_req_valid,
  output logic                                o_burst_req_ready,
  // The request holds only a VOQ; its upper bits are zero in small builds
  /* verilator lint_off UNUSEDSIGNAL */
  input  burst_req_t                          i_burst_req,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                                i_flush_valid,
  input  logic       [  VOQ_W-1:0]            i_flush_voq,
  input  logic                                i_peer_flush_valid,
  input  logic       [ VOQ_AW-1:0]            i_peer_flush_voq,
  output logic                                o_peer_flush_room,
  // No burst or flush starts while a VOQ_ATTR write is held or its renewals
  // are on the way, and the write waits for the stages that read the table
  input  logic                                i_hold,
  output logic                                o_quiet,
  output logic       [DEV_W+PORT_W-1:0]       o_attr_old,
  input  logic       [DEVICES-1:0]            i_peer_synced,
  input  logic       [DEVICES-1:0][GEN_W-1:0] i_peer_gen,

  // Credit-side copy and its writes in flight (C3 to C6)
  input logic                                   i_cred_wr_en,
  input logic        [ VOQ_AW-1:0]              i_cred_wr_addr,
  input logic signed [  BAL_W-1:0]              i_cred_wr_bal,
  input logic        [FLUSH_W-1:0]              i_cred_wr_done,
  input logic        [  GEN_W-1:0]              i_cred_wr_gen,
  input logic        [ MOVE_W-1:0]              i_cred_wr_moves,
  input logic                                   i_cred_wr_right,
  // C3 carries no values yet, and C6 is matched a cycle earlier as C5
  /* verilator lint_off UNUSEDSIGNAL */
  input logic        [        3:0]              i_cfwd_valid,
  input logic        [        3:0][ VOQ_AW-1:0] i_cfwd_voq,
  input logic        [        3:0][  BAL_W-1:0] i_cfwd_bal,
  input logic        [        3:0][FLUSH_W-1:0] i_cfwd_done,
  input logic        [        3:0][  GEN_W-1:0] i_cfwd_gen,
  input logic        [        3:0][ MOVE_W-1:0] i_cfwd_moves,
  input logic        [        3:0]              i_cfwd_right,
  /* verilator lint_on UNUSEDSIGNAL */

  // Bursts to pk_buf
  output logic   o_burst_valid,
  input  logic   i_burst_ready,
  output burst_t o_burst,

  // Generation and move count of each burst in order, and the reports
  // still to come
  output logic                 o_tag_valid,
  output logic [    GEN_W-1:0] o_tag_gen,
  output logic [   MOVE_W-1:0] o_tag_moves,
  input  logic [RPT_CNT_W-1:0] i_rpt_outstanding
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned VOQS = BUILD.voqs;
  localparam int unsigned VOQ_PORTS = BUILD.voq_ports;
  localparam int unsigned VP_AW = $clog2(VOQ_PORTS);
  localparam int unsigned DEV_AW = $clog2(DEVICES);
  localparam int unsigned ATTR_W = DEV_W + PORT_W;
  localparam int unsigned COPY_W = BAL_W + FLUSH_W + GEN_W + MOVE_W + 1;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned FQ_DEPTH = 4;

  // Peer-reset flushes are asked for at C4, so room is kept for the five
  // credit-side stages that may still ask
  localparam int unsigned PQ_DEPTH = 8;
  localparam int unsigned PQ_AHEAD = 5;
  localparam int unsigned PQ_CNT_W = $clog2(PQ_DEPTH + 1);

  typedef enum logic [1:0] {
    BOP_BURST,
    BOP_FLUSH,
    BOP_READ
  } bop_e;

  function automatic logic [VOQ_W-1:0] full_voq(logic [VOQ_AW-1:0] voq);
    full_voq             = '0;
    full_voq[VOQ_AW-1:0] = voq;
  endfunction

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------

  logic               copy_wr_en;
  logic [ VOQ_AW-1:0] copy_wr_addr;
  logic [ COPY_W-1:0] copy_wr_data;
  logic [ COPY_W-1:0] copy_rd_data;

  logic               issued_wr_en;
  logic [ VOQ_AW-1:0] issued_wr_addr;
  logic [FLUSH_W-1:0] issued_wr_data;
  logic [FLUSH_W-1:0] issued_rd_data;

  logic               attr_wr_en;
  logic [  VP_AW-1:0] attr_wr_addr;
  logic [ ATTR_W-1:0] attr_wr_data;
  logic [ ATTR_W-1:0] attr_rd_data;

  logic               b0_valid;
  logic               b1_valid;
  logic               b2_valid;
  logic               b3_valid;
  bop_e               b0_kind;
  logic [ VOQ_AW-1:0] b0_voq;
  logic               b3_issue;
  logic [ VOQ_AW-1:0] b3_voq;
  logic [FLUSH_W-1:0] b3_issued;

  always_comb begin
    copy_wr_en     = i_cred_wr_en;
    copy_wr_addr   = i_cred_wr_addr;
    copy_wr_data   = {i_cred_wr_bal, i_cred_wr_done, i_cred_wr_gen, i_cred_wr_moves, i_cred_wr_right};
    issued_wr_en   = b3_issue;
    issued_wr_addr = b3_voq;
    issued_wr_data = b3_issued;
    attr_wr_en     = i_attr_wr;
    attr_wr_addr   = i_tbl_addr[VP_AW-1:0];
    attr_wr_data   = {i_tbl_wdata[8+:PORT_W], i_tbl_wdata[DEV_W-1:0]};
    if (i_init_valid) begin
      copy_wr_en     = ({1'b0, i_init_addr} < (INIT_AW + 1)'(VOQS));
      copy_wr_addr   = i_init_addr[VOQ_AW-1:0];
      copy_wr_data   = '0;
      issued_wr_en   = copy_wr_en;
      issued_wr_addr = i_init_addr[VOQ_AW-1:0];
      issued_wr_data = '0;
      attr_wr_en     = ({1'b0, i_init_addr} < (INIT_AW + 1)'(VOQ_PORTS));
      attr_wr_addr   = i_init_addr[VP_AW-1:0];
      attr_wr_data   = '0;
    end
  end

  pk_ram_1r1w #(
    .WIDTH(COPY_W),
    .DEPTH(VOQS)
  ) u_credit_copy (
    .i_clk    (i_clk),
    .i_wr_en  (copy_wr_en),
    .i_wr_addr(copy_wr_addr),
    .i_wr_data(copy_wr_data),
    .i_rd_en  (b0_valid),
    .i_rd_addr(b0_voq),
    .o_rd_data(copy_rd_data)
  );

  pk_ram_1r1w #(
    .WIDTH(FLUSH_W),
    .DEPTH(VOQS)
  ) u_flush_issued (
    .i_clk    (i_clk),
    .i_wr_en  (issued_wr_en),
    .i_wr_addr(issued_wr_addr),
    .i_wr_data(issued_wr_data),
    .i_rd_en  (b0_valid),
    .i_rd_addr(b0_voq),
    .o_rd_data(issued_rd_data)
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
    .i_rd_en  (b0_valid || i_hold),
    .i_rd_addr((b0_valid && (b0_kind != BOP_READ)) ? b0_voq[VOQ_AW-1:TC_W] : i_tbl_addr[VP_AW-1:0]),
    .o_rd_data(attr_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Sources
  // ---------------------------------------------------------------------------

  // Register flushes and peer-reset flushes queue here. Both go ahead of
  // burst requests.
  logic                            fq_in_ready;
  logic                            fq_valid;
  logic                            fq_pop;
  // Register flush VOQs above the build's range are not expected
  /* verilator lint_off UNUSEDSIGNAL */
  logic [               VOQ_W-1:0] fq_head;
  // Register flushes arrive far apart
  logic [$clog2(FQ_DEPTH + 1)-1:0] fq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            pq_in_ready;
  logic                            pq_valid;
  logic                            pq_pop;
  logic [              VOQ_AW-1:0] pq_head;
  logic [            PQ_CNT_W-1:0] pq_count;
  logic                            pq_room_r;
  logic                            read_pending_r;
  logic [               CNT_W-1:0] out_count;
  logic [               CNT_W-1:0] inflight;
  logic                            room;
  logic                            take_read;
  logic                            take_flush;
  logic                            take_peer;
  logic                            take_burst;

  pk_fifo #(
    .WIDTH(VOQ_W),
    .DEPTH(FQ_DEPTH)
  ) u_flush_q (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_flush_valid && !i_init_valid),
    .o_ready(fq_in_ready),
    .i_data (i_flush_voq),
    .o_valid(fq_valid),
    .i_ready(fq_pop),
    .o_data (fq_head),
    .o_count(fq_count)
  );

  pk_fifo #(
    .WIDTH(VOQ_AW),
    .DEPTH(PQ_DEPTH)
  ) u_peer_flush_q (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_peer_flush_valid && pq_in_ready),
    .o_ready(pq_in_ready),
    .i_data (i_peer_flush_voq),
    .o_valid(pq_valid),
    .i_ready(pq_pop),
    .o_data (pq_head),
    .o_count(pq_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pq_room_r <= 1'b0;
    end else begin
      pq_room_r <= (pq_count + PQ_CNT_W'(PQ_AHEAD)) < PQ_CNT_W'(PQ_DEPTH);
    end
  end

  assign o_peer_flush_room = pq_room_r;

  // Every burst and flush yields one report, and the report queue holds all
  // those that can be outstanding
  assign inflight = CNT_W'(b0_valid) + CNT_W'(b1_valid) + CNT_W'(b2_valid) + CNT_W'(b3_valid);
  assign room = ((out_count + inflight) < CNT_W'(OUT_DEPTH))
             && ((i_rpt_outstanding + RPT_CNT_W'(inflight)) < RPT_CNT_W'(RPT_DEPTH));

  // Reads first, then register flushes, peer-reset flushes and requests
  assign take_read = !i_init_valid && read_pending_r;
  assign take_flush = !i_init_valid && !i_hold && !take_read && room && fq_valid;
  assign take_peer = !i_init_valid && !i_hold && !take_read && room && !fq_valid && pq_valid;
  assign o_burst_req_ready = !i_init_valid && !i_hold && !take_read && room && !fq_valid
                          && !pq_valid;
  assign o_quiet = !b0_valid && !b1_valid && !b2_valid;
  assign o_attr_old = attr_rd_data;
  assign take_burst = i_burst_req_valid && o_burst_req_ready;
  assign fq_pop = take_flush;
  assign pq_pop = take_peer;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pending_r <= 1'b0;
    end else begin
      if (take_read) begin
        read_pending_r <= 1'b0;
      end
      if (i_attr_rd) begin
        read_pending_r <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // B0 to B3
  // ---------------------------------------------------------------------------

  bop_e                      b1_kind;
  bop_e                      b2_kind;
  bop_e                      b3_kind;
  logic        [ VOQ_AW-1:0] b1_voq;
  logic        [ VOQ_AW-1:0] b2_voq;
  logic        [        2:0] b2_cred_fwd;
  logic        [        2:0] b2_own_fwd;
  logic signed [  BAL_W-1:0] b2_bal;
  logic        [FLUSH_W-1:0] b2_done;
  logic        [  GEN_W-1:0] b2_gen;
  logic        [ MOVE_W-1:0] b2_moves;
  logic                      b2_right;
  logic                      b2_stale;
  logic        [FLUSH_W-1:0] b2_issued;
  logic                      b2_pending;
  logic        [  DEV_W-1:0] b2_dev;
  logic        [ VOQ_AW-1:0] b4_voq;
  logic                      b4_issue;
  logic        [FLUSH_W-1:0] b4_issued;
  logic                      b5_issue;
  logic        [FLUSH_W-1:0] b5_issued;
  burst_t                    b3_burst;
  logic        [  GEN_W-1:0] b3_gen;
  logic        [ MOVE_W-1:0] b3_moves;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b0_valid <= 1'b0;
      b1_valid <= 1'b0;
      b2_valid <= 1'b0;
      b3_valid <= 1'b0;
      b4_issue <= 1'b0;
      b5_issue <= 1'b0;
    end else begin
      b0_valid <= take_read || take_flush || take_peer || take_burst;
      b1_valid <= b0_valid;
      b2_valid <= b1_valid;
      b3_valid <= b2_valid;
      b4_issue <= b3_issue;
      b5_issue <= b4_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_read) begin
      b0_kind <= BOP_READ;
    end else if (take_flush) begin
      b0_kind <= BOP_FLUSH;
      b0_voq  <= fq_head[VOQ_AW-1:0];
    end else if (take_peer) begin
      b0_kind <= BOP_FLUSH;
      b0_voq  <= pq_head;
    end else begin
      b0_kind <= BOP_BURST;
      b0_voq  <= i_burst_req.voq[VOQ_AW-1:0];
    end

    b1_kind <= b0_kind;
    b1_voq <= b0_voq;
    b2_kind <= b1_kind;
    b2_voq <= b1_voq;
    b3_kind <= b2_kind;
    b3_voq <= b2_voq;
    b4_voq <= b3_voq;
    b4_issued <= b3_issued;
    b5_issued <= b4_issued;

    b2_cred_fwd <= {
      i_cfwd_valid[2] && (i_cfwd_voq[2] == b1_voq),
      i_cfwd_valid[1] && (i_cfwd_voq[1] == b1_voq),
      i_cfwd_valid[0] && (i_cfwd_voq[0] == b1_voq)
    };
    b2_own_fwd <= {b4_voq == b1_voq, b3_voq == b1_voq, b2_voq == b1_voq};
  end

  // Credit-side writes the read missed: C4 now, then C5, C6
  always_comb begin
    {b2_bal, b2_done, b2_gen, b2_moves, b2_right} = copy_rd_data;
    if (b2_cred_fwd[2]) begin
      b2_bal   = $signed(i_cfwd_bal[3]);
      b2_done  = i_cfwd_done[3];
      b2_gen   = i_cfwd_gen[3];
      b2_moves = i_cfwd_moves[3];
      b2_right = i_cfwd_right[3];
    end
    if (b2_cred_fwd[1]) begin
      b2_bal   = $signed(i_cfwd_bal[2]);
      b2_done  = i_cfwd_done[2];
      b2_gen   = i_cfwd_gen[2];
      b2_moves = i_cfwd_moves[2];
      b2_right = i_cfwd_right[2];
    end
    if (b2_cred_fwd[0]) begin
      b2_bal   = $signed(i_cfwd_bal[1]);
      b2_done  = i_cfwd_done[1];
      b2_gen   = i_cfwd_gen[1];
      b2_moves = i_cfwd_moves[1];
      b2_right = i_cfwd_right[1];
    end

    // Own counts the read missed: B3 now, then B4 and B5
    b2_issued = issued_rd_data;
    if (b2_own_fwd[2] && b5_issue) begin
      b2_issued = b5_issued;
    end
    if (b2_own_fwd[1] && b4_issue) begin
      b2_issued = b4_issued;
    end
    if (b2_own_fwd[0] && b3_issue) begin
      b2_issued = b3_issued;
    end
  end

  // A flush still in pk_buf's queue makes any later burst of the VOQ take
  // nothing, so a stale balance can never spend credit that the flush returns.
  // Flushes handed over and flush reports taken are counted rather than
  // toggled, because two flushes of one VOQ on the way would cancel toggles.
  // A balance of an older generation is not spent either, because the credit
  // side writes it off at its next operation on the VOQ.
  assign b2_pending = (b2_issued != b2_done);
  assign b2_dev     = attr_rd_data[DEV_W-1:0];
  assign b2_stale   = (b2_gen != i_peer_gen[b2_dev[DEV_AW-1:0]]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b3_issue <= 1'b0;
    end else begin
      b3_issue <= b2_valid && (b2_kind == BOP_FLUSH);
    end
  end

  always_ff @(posedge i_clk) begin
    b3_issued         <= b2_issued + 1'b1;
    b3_burst.voq      <= full_voq(b2_voq);
    b3_burst.dst_dev  <= b2_dev;
    b3_burst.dst_port <= attr_rd_data[ATTR_W-1:DEV_W];
    b3_burst.flush    <= (b2_kind != BOP_BURST);
    b3_burst.gen      <= i_peer_gen[b2_dev[DEV_AW-1:0]][VOQ_GEN_W-1:0];
    b3_gen            <= i_peer_gen[b2_dev[DEV_AW-1:0]];
    b3_moves          <= b2_moves;
    b3_burst.right    <= b2_right;
    if ((b2_kind != BOP_BURST) || b2_pending || b2_stale || (b2_bal <= 0)
        || !i_peer_synced[b2_dev[DEV_AW-1:0]]) begin
      b3_burst.balance <= '0;
    end else begin
      b3_burst.balance <= b2_bal;
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------

  logic out_in_ready;
  logic out_push;

  assign out_push = (b3_valid && (b3_kind == BOP_BURST)) || b3_issue;
  assign o_tag_valid = out_push;
  assign o_tag_gen = b3_gen;
  assign o_tag_moves = b3_moves;

  pk_fifo #(
    .WIDTH($bits(burst_t)),
    .DEPTH(OUT_DEPTH)
  ) u_out_q (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(out_push),
    .o_ready(out_in_ready),
    .i_data (b3_burst),
    .o_valid(o_burst_valid),
    .i_ready(i_burst_ready),
    .o_data (o_burst),
    .o_count(out_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tbl_rsp <= '0;
    end else begin
      o_tbl_rsp <= '0;
      if (b2_valid && (b2_kind == BOP_READ)) begin
        o_tbl_rsp.valid <= 1'b1;
        o_tbl_rsp.rdata <= {19'd0, attr_rd_data[ATTR_W-1:DEV_W], 1'b0, attr_rd_data[DEV_W-1:0]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_push |-> out_in_ready);

  a_flush_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_flush_valid && !i_init_valid) |-> fq_in_ready);

  a_reports_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_push |-> (int'(i_rpt_outstanding) < int'(RPT_DEPTH)));

  // Flushes on the way are bounded by the reports outstanding and the
  // credit stages before the write, and stay below the count's range
  a_flushes_on_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b2_valid |-> (int'(FLUSH_W'(b2_issued - b2_done)) <= int'(RPT_DEPTH) + 4));

  // Nothing starts while a VOQ_ATTR write holds the path
  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold |=> !b0_valid || $past(
    take_read
  ));

  a_burst_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_burst_valid && !i_burst_ready) |=> (o_burst_valid && $stable(
    o_burst
  )));
`endif

endmodule
