// =============================================================================
// pk_ing_rx_rel.sv : page release counts per VOQ
// =============================================================================

module pk_ing_rx_rel
  import pk_pkg::*;
#(
  parameter  build_t      BUILD   = BUILD_DEFAULT,
  parameter  int unsigned INIT_AW = 13,
  localparam int unsigned SLOTS   = BUILD.rsv_flows,
  localparam int unsigned VOQ_AW  = $clog2(BUILD.voqs)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Table clear
  input logic               i_init_valid,
  input logic [INIT_AW-1:0] i_init_addr,

  // Releases from pk_buf
  input logic      i_page_rel_valid,
  input page_rel_t i_page_rel,

  // Reserved slots
  input  logic [      SLOTS-1:0]            i_slot_valid,
  input  logic [      SLOTS-1:0][VOQ_W-1:0] i_slot_voq,
  output logic                              o_slot_upd,
  output logic [      SLOTS-1:0]            o_slot_oh,

  // Page steps of the release, alone and with an admitted page (+1) or an
  // abort (-36) in the same cycle
  output logic [PAGE_W+2:0] o_step,
  output logic [PAGE_W+2:0] o_step_up,
  output logic [PAGE_W+2:0] o_step_down,

  // Copy of the released totals, read by admission, and the write of the
  // next cycle
  output logic              o_copy_wr_en,
  output logic [VOQ_AW-1:0] o_copy_wr_addr,
  output logic [  PAGE_W:0] o_copy_wr_data,
  output logic              o_copy_next_en,
  output logic [VOQ_AW-1:0] o_copy_next_addr,

  // Multicast pool releases, one bit per class
  output logic [CLASSES-1:0] o_mc_rel
);

  localparam int unsigned VOQS = BUILD.voqs;
  localparam int unsigned CNT_W = PAGE_W + 1;
  localparam int unsigned STEP_W = CNT_W + 2;

  // ---------------------------------------------------------------------------
  // Released totals, read-modify-write
  // ---------------------------------------------------------------------------

  // P0 reads, P2 adds, P3 writes. P2 takes the three writes its read missed
  // from P3 to P5.
  logic                   p0_valid;
  logic [     VOQ_AW-1:0] p0_voq;
  logic [PKT_PAGES_W-1:0] p0_pages;
  logic                   p1_valid;
  logic [     VOQ_AW-1:0] p1_voq;
  logic [PKT_PAGES_W-1:0] p1_pages;
  logic                   p2_valid;
  logic [     VOQ_AW-1:0] p2_voq;
  logic [PKT_PAGES_W-1:0] p2_pages;
  logic [            2:0] p2_fwd;
  logic [      CNT_W-1:0] p2_total;
  logic                   p3_valid;
  logic [     VOQ_AW-1:0] p3_voq;
  logic [      CNT_W-1:0] p3_total;
  logic                   p4_valid;
  logic [     VOQ_AW-1:0] p4_voq;
  logic [      CNT_W-1:0] p4_total;
  logic [      CNT_W-1:0] p5_total;
  logic [      CNT_W-1:0] rd_data;
  logic                   wr_en;
  logic [     VOQ_AW-1:0] wr_addr;
  logic [      CNT_W-1:0] wr_data;

  assign wr_en = i_init_valid ? ({1'b0, i_init_addr} < (INIT_AW + 1)'(VOQS)) : p3_valid;
  assign wr_addr = i_init_valid ? i_init_addr[VOQ_AW-1:0] : p3_voq;
  assign wr_data = i_init_valid ? '0 : p3_total;

  assign o_copy_wr_en = p3_valid;
  assign o_copy_wr_addr = p3_voq;
  assign o_copy_wr_data = p3_total;
  assign o_copy_next_en = p2_valid;
  assign o_copy_next_addr = p2_voq;

  pk_ram_1r1w #(
    .WIDTH(CNT_W),
    .DEPTH(VOQS)
  ) u_released (
    .i_clk    (i_clk),
    .i_wr_en  (wr_en),
    .i_wr_addr(wr_addr),
    .i_wr_data(wr_data),
    .i_rd_en  (p0_valid),
    .i_rd_addr(p0_voq),
    .o_rd_data(rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p0_valid <= 1'b0;
      p1_valid <= 1'b0;
      p2_valid <= 1'b0;
      p3_valid <= 1'b0;
      p4_valid <= 1'b0;
    end else begin
      p0_valid <= i_page_rel_valid && !i_page_rel.mc && (i_page_rel.pages != '0);
      p1_valid <= p0_valid;
      p2_valid <= p1_valid;
      p3_valid <= p2_valid;
      p4_valid <= p3_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    p0_voq <= i_page_rel.voq[VOQ_AW-1:0];
    p0_pages <= i_page_rel.pages;
    p1_voq <= p0_voq;
    p1_pages <= p0_pages;
    p2_voq <= p1_voq;
    p2_pages <= p1_pages;
    p2_fwd <= {
      p4_valid && (p4_voq == p1_voq), p3_valid && (p3_voq == p1_voq), p2_valid && (p2_voq == p1_voq)
    };
    p3_voq <= p2_voq;
    p3_total <= p2_total;
    p4_voq <= p3_voq;
    p4_total <= p3_total;
    p5_total <= p4_total;
  end

  always_comb begin
    p2_total = rd_data;
    if (p2_fwd[2]) begin
      p2_total = p5_total;
    end
    if (p2_fwd[1]) begin
      p2_total = p4_total;
    end
    if (p2_fwd[0]) begin
      p2_total = p3_total;
    end
    p2_total = p2_total + CNT_W'(p2_pages);
  end

  // ---------------------------------------------------------------------------
  // Reserved slots and multicast pools
  // ---------------------------------------------------------------------------

  logic [SLOTS-1:0] slot_match;

  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      slot_match[s] = i_slot_valid[s] && (i_slot_voq[s] == i_page_rel.voq);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_slot_upd <= 1'b0;
      o_mc_rel   <= '0;
    end else begin
      o_slot_upd <= i_page_rel_valid && !i_page_rel.mc && (|slot_match);
      for (int unsigned c = 0; c < CLASSES; c++) begin
        o_mc_rel[c] <= i_page_rel_valid && i_page_rel.mc && (i_page_rel.voq[TC_W-1:0] == TC_W'(c));
      end
    end
  end

  // The steps are formed here, so that each count downstream takes a
  // single adder
  always_ff @(posedge i_clk) begin
    o_slot_oh   <= slot_match;
    o_step      <= -STEP_W'(i_page_rel.pages);
    o_step_up   <= STEP_W'(1'b1) - STEP_W'(i_page_rel.pages);
    o_step_down <= -STEP_W'(MAX_PKT_PAGES) - STEP_W'(i_page_rel.pages);
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_voq_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_page_rel_valid |-> ({1'b0, i_page_rel.voq} < (VOQ_W + 1)'(VOQS)));

  a_unicast_frees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_page_rel_valid && !i_page_rel.mc) |-> (i_page_rel.pages != '0));
`endif

endmodule
