// =============================================================================
// pk_ctl_words.sv : table RAM with forwarding of recent writes
// =============================================================================

module pk_ctl_words #(
  parameter  int unsigned WIDTH  = 32,
  parameter  int unsigned DEPTH  = 64,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              i_clk,
  input  logic              i_rst_n,
  input  logic              i_wr_en,
  input  logic [ADDR_W-1:0] i_wr_addr,
  input  logic [ WIDTH-1:0] i_wr_data,
  input  logic              i_rd_en,
  input  logic [ADDR_W-1:0] i_rd_addr,
  output logic [ WIDTH-1:0] o_rd_data
);

  // A read returns its word two cycles later, from the macro's output
  // register. The RAM returns the old word when a write meets the read, so
  // a write to the same address in the read cycle or the cycle after it is
  // kept here and replaces the RAM word.
  logic [WIDTH-1:0] ram_word;

  pk_ram_1r1w #(
    .WIDTH        (WIDTH),
    .DEPTH        (DEPTH),
    .FORCE_MACROS (1'b1)
  ) u_ram (
    .i_clk     (i_clk),
    .i_wr_en   (i_wr_en),
    .i_wr_addr (i_wr_addr),
    .i_wr_data (i_wr_data),
    .i_rd_en   (i_rd_en),
    .i_rd_addr (i_rd_addr),
    .o_rd_data (ram_word)
  );

  // Forwarding of writes that the read missed
  logic              r1_read_r;
  logic [ADDR_W-1:0] r1_addr_r;
  logic              r1_hit_r;
  logic [ WIDTH-1:0] r1_word_r;
  logic              r2_hit_r;
  logic [ WIDTH-1:0] r2_word_r;
  logic              r1_write_hit;

  assign r1_write_hit = i_wr_en && (i_wr_addr == r1_addr_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_read_r <= 1'b0;
      r2_hit_r  <= 1'b0;
    end else begin
      r1_read_r <= i_rd_en;
      if (r1_read_r) begin
        r2_hit_r <= r1_hit_r || r1_write_hit;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      r1_addr_r <= i_rd_addr;
      r1_hit_r  <= i_wr_en && (i_wr_addr == i_rd_addr);
      r1_word_r <= i_wr_data;
    end
    if (r1_read_r) begin
      r2_word_r <= r1_write_hit ? i_wr_data : r1_word_r;
    end
  end

  assign o_rd_data = r2_hit_r ? r2_word_r : ram_word;

endmodule
