// =============================================================================
// pk_frx_stage.sv : whole-cell staging buffer in word lanes
// =============================================================================

module pk_frx_stage
  import pk_pkg::*;
#(
  parameter  int unsigned LANES      = CELL_MAX_WORDS,
  parameter  int unsigned DEPTH      = FRX_DATA_CELLS,
  localparam int unsigned SLOT_IDX_W = $clog2(DEPTH),
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_clear,

  // Lane writes into a slot, then commit of the tail slot
  input logic [       LANES-1:0] i_wr_en,
  input logic [  SLOT_IDX_W-1:0] i_wr_slot,
  input logic [LANES*WORD_W-1:0] i_wr_data,
  input logic                    i_commit,

  // Pop of the head cell, read data two cycles later
  input  logic                    i_pop,
  output logic [LANES*WORD_W-1:0] o_rd_data,

  output logic [SLOT_IDX_W-1:0] o_tail,
  output logic [   COUNT_W-1:0] o_count
);

  logic [SLOT_IDX_W-1:0] head_r;
  logic [SLOT_IDX_W-1:0] tail_r;
  logic [   COUNT_W-1:0] count_r;

  for (genvar k = 0; k < LANES; k++) begin : g_lane
    pk_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(DEPTH)
    ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_wr_en[k]),
      .i_wr_addr(i_wr_slot),
      .i_wr_data(i_wr_data[WORD_W*k+:WORD_W]),
      .i_rd_en  (i_pop),
      .i_rd_addr(head_r),
      .o_rd_data(o_rd_data[WORD_W*k+:WORD_W])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (i_commit) begin
        tail_r <= tail_r + 1'b1;
      end
      if (i_pop) begin
        head_r <= head_r + 1'b1;
      end
      count_r <= count_r + COUNT_W'(i_commit) - COUNT_W'(i_pop);
    end
  end

  assign o_tail  = tail_r;
  assign o_count = count_r;

  // Pointers wrap freely, so the depth must be a power of two
  if (DEPTH != 2 ** SLOT_IDX_W) begin : g_depth_check
    $error("pk_frx_stage: depth must be a power of two");
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_commit |-> count_r < COUNT_W'(DEPTH) || i_pop)
  else $error("pk_frx_stage: commit into a full stage");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_pop |-> count_r != '0)
  else $error("pk_frx_stage: pop from an empty stage");
`endif

endmodule
