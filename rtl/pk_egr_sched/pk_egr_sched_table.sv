// =============================================================================
// pk_egr_sched_table.sv : per-VOQ table in banks of one macro each
// =============================================================================

module pk_egr_sched_table #(
  parameter  int unsigned WIDTH  = 46,
  parameter  int unsigned DEPTH  = 4096,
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

  // Each bank is one 128-word register-file macro behind its own wrapper.
  // The bank of a read is registered one-hot and selects the bank outputs
  // through an AND-OR, which maps to fewer cells than a binary multiplexer
  // over the same macro outputs. A read returns its word two cycles later,
  // for one cycle only, and a read that meets a write to the same address
  // returns the old word.
  localparam int unsigned BANK_DEPTH  = 128;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned BANKS       = DEPTH / BANK_DEPTH;
  localparam int unsigned BANK_W      = (BANKS > 1) ? $clog2(BANKS) : 1;

  logic [BANKS-1:0]            read_bank_r;
  logic [BANKS-1:0][WIDTH-1:0] bank_data;
  logic [WIDTH-1:0]            word;
  logic [WIDTH-1:0]            rd_data_r;

  // Banks
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic wr_en;
    logic rd_en;

    assign wr_en = i_wr_en && (BANK_W'(i_wr_addr >> BANK_ADDR_W) == BANK_W'(unsigned'(b)));
    assign rd_en = i_rd_en && (BANK_W'(i_rd_addr >> BANK_ADDR_W) == BANK_W'(unsigned'(b)));

    pk_ram_1r1w #(
      .WIDTH       (WIDTH),
      .DEPTH       (BANK_DEPTH),
      .FORCE_MACROS(1'b1),
      .OUTPUT_REG  (1'b0)
    ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(i_wr_addr[BANK_ADDR_W-1:0]),
      .i_wr_data(i_wr_data),
      .i_rd_en  (rd_en),
      .i_rd_addr(i_rd_addr[BANK_ADDR_W-1:0]),
      .o_rd_data(bank_data[b])
    );
  end

  // Bank select
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_bank_r <= '0;
    end else begin
      read_bank_r <= i_rd_en ? (BANKS'(1) << (i_rd_addr >> BANK_ADDR_W)) : '0;
    end
  end

  always_comb begin
    word = '0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      word = word | (bank_data[b] & {WIDTH{read_bank_r[b]}});
    end
  end

  // Output register
  always_ff @(posedge i_clk) begin
    rd_data_r <= word;
  end

  assign o_rd_data = rd_data_r;

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------

  if ((DEPTH % BANK_DEPTH) != 0) begin : g_depth_check
    $error("pk_egr_sched_table needs a depth that is a multiple of 128 words");
  end

endmodule
