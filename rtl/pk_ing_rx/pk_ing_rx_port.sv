// =============================================================================
// pk_ing_rx_port.sv : released page totals per VOQ port
// =============================================================================

module pk_ing_rx_port
  import pk_pkg::*;
#(
  parameter  build_t      BUILD   = BUILD_DEFAULT,
  parameter  int unsigned INIT_AW = 13,
  localparam int unsigned PORT_AW = $clog2(BUILD.voq_ports)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Table clear
  input logic               i_init_valid,
  input logic [INIT_AW-1:0] i_init_addr,

  // Releases from pk_buf
  input logic      i_page_rel_valid,
  input page_rel_t i_page_rel,

  // Copy of the released totals, read by admission
  output logic               o_copy_wr_en,
  output logic [PORT_AW-1:0] o_copy_wr_addr,
  output logic [   PAGE_W:0] o_copy_wr_data
);

  localparam int unsigned VOQ_PORTS = BUILD.voq_ports;
  localparam int unsigned CNT_W = PAGE_W + 1;

  // ---------------------------------------------------------------------------
  // Released totals, read-modify-write
  // ---------------------------------------------------------------------------

  // P0 reads, P2 adds, P3 writes. P2 takes the three writes its read missed
  // from P3 to P5, because the eight classes of a port release back to back.
  logic                   p0_valid;
  logic [    PORT_AW-1:0] p0_port;
  logic [PKT_PAGES_W-1:0] p0_pages;
  logic                   p1_valid;
  logic [    PORT_AW-1:0] p1_port;
  logic [PKT_PAGES_W-1:0] p1_pages;
  logic                   p2_valid;
  logic [    PORT_AW-1:0] p2_port;
  logic [PKT_PAGES_W-1:0] p2_pages;
  logic [            2:0] p2_fwd;
  logic [      CNT_W-1:0] p2_total;
  logic                   p3_valid;
  logic [    PORT_AW-1:0] p3_port;
  logic [      CNT_W-1:0] p3_total;
  logic                   p4_valid;
  logic [    PORT_AW-1:0] p4_port;
  logic [      CNT_W-1:0] p4_total;
  logic [      CNT_W-1:0] p5_total;
  logic [      CNT_W-1:0] rd_data;
  logic                   wr_en;
  logic [    PORT_AW-1:0] wr_addr;
  logic [      CNT_W-1:0] wr_data;

  assign wr_en   = i_init_valid ? ({1'b0, i_init_addr} < (INIT_AW + 1)'(VOQ_PORTS)) : p3_valid;
  assign wr_addr = i_init_valid ? i_init_addr[PORT_AW-1:0] : p3_port;
  assign wr_data = i_init_valid ? '0 : p3_total;

  assign o_copy_wr_en   = p3_valid;
  assign o_copy_wr_addr = p3_port;
  assign o_copy_wr_data = p3_total;

  // On macros in every build, as the admission side's port tables
  pk_ram_1r1w #(
    .WIDTH       (CNT_W),
    .DEPTH       (VOQ_PORTS),
    .FORCE_MACROS(1'b1)
  ) u_released (
    .i_clk    (i_clk),
    .i_wr_en  (wr_en),
    .i_wr_addr(wr_addr),
    .i_wr_data(wr_data),
    .i_rd_en  (p0_valid),
    .i_rd_addr(p0_port),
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
    p0_port  <= i_page_rel.voq[TC_W+:PORT_AW];
    p0_pages <= i_page_rel.pages;
    p1_port  <= p0_port;
    p1_pages <= p0_pages;
    p2_port  <= p1_port;
    p2_pages <= p1_pages;
    p2_fwd   <= {
      p4_valid && (p4_port == p1_port), p3_valid && (p3_port == p1_port), p2_valid && (p2_port == p1_port)
    };
    p3_port  <= p2_port;
    p3_total <= p2_total;
    p4_port  <= p3_port;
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

endmodule
