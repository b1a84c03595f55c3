// =============================================================================
// pk_ftx_lb.sv : control cell input and loopback to pk_frx
// =============================================================================

module pk_ftx_lb
  import pk_pkg::*;
#(
  parameter  int unsigned LINKS      = 4,
  localparam int unsigned LINK_IDX_W = $clog2(LINKS)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Control cells from pk_ctl
  input  logic       i_ctrl_valid,
  output logic       o_ctrl_ready,
  input  ctrl_cell_t i_ctrl,

  // Control buffers of the links
  output logic [      LINKS-1:0] o_ctq_push,
  input  logic [      LINKS-1:0] i_ctq_ready,
  output logic [CTRL_CELL_W-1:0] o_ctq_cell,

  // Data cell for the own device, taken at the input in this cycle
  input logic                    i_data_push,
  input logic [      CELL_W-1:0] i_data,
  input logic [CELL_WORDS_W-1:0] i_data_words,

  // A cell left the loopback queue, which returns its pool unit
  output logic o_data_free,

  // Loopback to pk_frx and its credit returns
  input  logic     i_lb_data_return,
  input  logic     i_lb_ctrl_return,
  output logic     o_lb_valid,
  output lb_cell_t o_lb_cell
);

  localparam int unsigned LB_DATA_W      = $clog2(FRX_DATA_CELLS + 1);
  localparam int unsigned LB_CTRL_W      = $clog2(FRX_CTRL_CELLS + 1);

  // ---------------------------------------------------------------------------
  // Control input
  // ---------------------------------------------------------------------------

  // A control cell goes straight into its link's buffer when that buffer has
  // room and nothing waits in the skid. Any other cell waits in the one-entry
  // skid behind the registered ready, and a loopback cell always does,
  // because it claims the loopback register a cycle ahead.
  logic                 ctrl_ready_r;
  logic                 in_take;
  logic                 in_direct;
  logic                 in_drop;
  logic                 in_to_lb;
  logic                 in_link_ok;
  logic                 skid_valid_r;
  logic                 skid_valid_nxt;
  logic                 skid_load;
  logic                 skid_pop;
  logic                 skid_to_lb;
  logic                 skid_link_ok;
  logic                 lb_claim_r;
  logic                 lb_claim_nxt;
  logic [LB_CTRL_W-1:0] lb_ctrl_out_r;
  // verilator lint_off UNUSEDSIGNAL
  // pk_ctl has chosen the link, so the destination is not needed
  ctrl_cell_t           skid_r;
  // verilator lint_on UNUSEDSIGNAL

  assign in_take      = i_ctrl_valid && ctrl_ready_r;
  assign in_to_lb     = i_ctrl.link == LOOPBACK_LINK;
  assign in_link_ok   = i_ctrl.link < LINK_W'(LINKS);
  assign in_direct    = in_take && in_link_ok && i_ctq_ready[i_ctrl.link[LINK_IDX_W-1:0]];
  assign in_drop      = in_take && !in_to_lb && !in_link_ok;
  assign skid_load    = in_take && !in_direct && !in_drop;

  assign skid_to_lb   = skid_r.link == LOOPBACK_LINK;
  assign skid_link_ok = skid_r.link < LINK_W'(LINKS);

  // A loopback control cell claims the loopback register one cycle ahead,
  // so that the input can hold data cells back for that cycle
  assign lb_claim_nxt = !lb_claim_r && skid_valid_r && skid_to_lb && lb_ctrl_out_r < LB_CTRL_W'(FRX_CTRL_CELLS);

  // A skid cell for a link outside the build is dropped
  always_comb begin
    o_ctq_push = '0;
    skid_pop   = 1'b0;
    if (skid_valid_r) begin
      if (skid_to_lb) begin
        skid_pop = lb_claim_r;
      end else if (skid_link_ok) begin
        o_ctq_push[skid_r.link[LINK_IDX_W-1:0]] = i_ctq_ready[skid_r.link[LINK_IDX_W-1:0]];
        skid_pop                                = i_ctq_ready[skid_r.link[LINK_IDX_W-1:0]];
      end else begin
        skid_pop = 1'b1;
      end
    end else if (in_direct) begin
      o_ctq_push[i_ctrl.link[LINK_IDX_W-1:0]] = 1'b1;
    end
  end

  assign o_ctq_cell     = skid_valid_r ? skid_r.data : i_ctrl.data;
  assign skid_valid_nxt = skid_load || (skid_valid_r && !skid_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skid_valid_r <= 1'b0;
      ctrl_ready_r <= 1'b0;
    end else begin
      skid_valid_r <= skid_valid_nxt;
      ctrl_ready_r <= !skid_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (skid_load) begin
      skid_r <= i_ctrl;
    end
  end

  assign o_ctrl_ready = ctrl_ready_r;

  // ---------------------------------------------------------------------------
  // Loopback queue
  // ---------------------------------------------------------------------------

  // Cells for the own device wait here for a credit of the loopback staging
  // in pk_frx. pk_buf reserves a place for each before it pops the packet,
  // so a write always finds room and the input never waits for the loopback.
  localparam int unsigned LBQ_W       = CELL_W + CELL_WORDS_W;
  localparam int unsigned LBQ_ADDR_W  = $clog2(LB_POOL_CELLS);
  localparam int unsigned LBQ_COUNT_W = $clog2(LB_POOL_CELLS + 1);

  localparam logic [LBQ_ADDR_W-1:0] LBQ_LAST = LBQ_ADDR_W'(LB_POOL_CELLS - 1);

  logic [ LBQ_ADDR_W-1:0] lbq_wr_ptr_r;
  logic [ LBQ_ADDR_W-1:0] lbq_rd_ptr_r;
  logic [LBQ_COUNT_W-1:0] lbq_count_r;
  logic [      LBQ_W-1:0] lbq_rd_data;
  logic                   lbq_read;
  logic                   lbq_read_d1_r;
  logic [  LB_DATA_W-1:0] lb_data_out_r;

  // The row select drives the read word in the cycle after the read, and
  // the loopback register takes it then
  pk_ram_1r1w #(
    .WIDTH       (LBQ_W),
    .DEPTH       (LB_POOL_CELLS),
    .FORCE_MACROS(1'b1),
    .OUTPUT_REG  (1'b0)
  ) u_lbq (
    .i_clk    (i_clk),
    .i_wr_en  (i_data_push),
    .i_wr_addr(lbq_wr_ptr_r),
    .i_wr_data({i_data_words, i_data}),
    .i_rd_en  (lbq_read),
    .i_rd_addr(lbq_rd_ptr_r),
    .o_rd_data(lbq_rd_data)
  );

  // A control cell that claims the register goes first
  assign lbq_read    = lbq_count_r != '0 && lb_data_out_r < LB_DATA_W'(FRX_DATA_CELLS) && !lb_claim_nxt;
  assign o_data_free = lbq_read;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lbq_wr_ptr_r  <= '0;
      lbq_rd_ptr_r  <= '0;
      lbq_count_r   <= '0;
      lbq_read_d1_r <= 1'b0;
    end else begin
      if (i_data_push) begin
        lbq_wr_ptr_r <= (lbq_wr_ptr_r == LBQ_LAST) ? '0 : lbq_wr_ptr_r + 1'b1;
      end
      if (lbq_read) begin
        lbq_rd_ptr_r <= (lbq_rd_ptr_r == LBQ_LAST) ? '0 : lbq_rd_ptr_r + 1'b1;
      end
      lbq_count_r   <= lbq_count_r + LBQ_COUNT_W'(i_data_push) - LBQ_COUNT_W'(lbq_read);
      lbq_read_d1_r <= lbq_read;
    end
  end

  // ---------------------------------------------------------------------------
  // Loopback output
  // ---------------------------------------------------------------------------

  // A data credit is taken at the queue read and comes back with each
  // return pulse from pk_frx
  logic     lb_valid_r;
  lb_cell_t lb_cell_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lb_claim_r    <= 1'b0;
      lb_data_out_r <= '0;
      lb_ctrl_out_r <= '0;
      lb_valid_r    <= 1'b0;
    end else begin
      lb_claim_r    <= lb_claim_nxt;
      lb_data_out_r <= lb_data_out_r + LB_DATA_W'(lbq_read) - LB_DATA_W'(i_lb_data_return);
      lb_ctrl_out_r <= lb_ctrl_out_r + LB_CTRL_W'(lb_claim_r) - LB_CTRL_W'(i_lb_ctrl_return);
      lb_valid_r    <= lb_claim_r || lbq_read_d1_r;
    end
  end

  // The register loads in every cycle, because the valid flop alone marks a
  // cell and pk_frx takes it in its cycle. A control cell leaves the bits
  // above its four words as the queue word has them, because pk_frx reads
  // no more of it, and the select on them is saved.
  always_ff @(posedge i_clk) begin
    lb_cell_r.data[CTRL_CELL_W-1:0]      <= lb_claim_r ? skid_r.data : lbq_rd_data[CTRL_CELL_W-1:0];
    lb_cell_r.data[CELL_W-1:CTRL_CELL_W] <= lbq_rd_data[CELL_W-1:CTRL_CELL_W];
    lb_cell_r.words                      <= lb_claim_r ? CELL_WORDS_W'(CTRL_CELL_WORDS) : lbq_rd_data[CELL_W+:CELL_WORDS_W];
    lb_cell_r.ctrl                       <= lb_claim_r;
  end

  assign o_lb_valid = lb_valid_r;
  assign o_lb_cell  = lb_cell_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_ctrl_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ctrl_valid && !o_ctrl_ready |=> i_ctrl_valid && $stable(
    i_ctrl
  ))
  else $error("pk_ftx_lb: control cell changed while stalled");

  a_ctrl_link :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_take |-> in_to_lb || in_link_ok)
  else $error("pk_ftx_lb: control cell for a link outside the build");

  a_skid_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_take |-> !skid_valid_r)
  else $error("pk_ftx_lb: control cell taken while the skid is full");

  a_direct_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_ctq_push & ~i_ctq_ready) == '0)
  else $error("pk_ftx_lb: control buffer written without room");

  a_lbq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_data_push |-> lbq_count_r < LBQ_COUNT_W'(LB_POOL_CELLS))
  else $error("pk_ftx_lb: loopback cell beyond its pool");

  a_lb_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(lb_claim_r && lbq_read_d1_r))
  else $error("pk_ftx_lb: control and data cell for the loopback register in one cycle");

  a_lb_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lb_data_out_r <= LB_DATA_W'(FRX_DATA_CELLS) && lb_ctrl_out_r <= LB_CTRL_W'(FRX_CTRL_CELLS))
  else $error("pk_ftx_lb: loopback credit out of range");
`endif

endmodule
