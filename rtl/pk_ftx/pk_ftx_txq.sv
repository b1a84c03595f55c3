// =============================================================================
// pk_ftx_txq.sv : link transmit word FIFO read from its RAM port
// =============================================================================

module pk_ftx_txq #(
  parameter  int unsigned WIDTH   = 128,
  parameter  int unsigned DEPTH   = 32,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Word written one cycle before it counts, always with room because the
  // caller reserves it
  input logic             i_write,
  input logic [WIDTH-1:0] i_data,

  // Head
  output logic               o_valid,
  output logic [  WIDTH-1:0] o_data,
  input  logic               i_pop,
  output logic [COUNT_W-1:0] o_count
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);

  // ---------------------------------------------------------------------------
  // Pointers and count
  // ---------------------------------------------------------------------------

  logic [ ADDR_W-1:0] wr_ptr_r;
  logic [ ADDR_W-1:0] rd_ptr_r;
  logic [ ADDR_W-1:0] rd_ptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic               valid_r;
  logic               landed_r;

  // A word counts from the cycle after its write, so its RAM read can be
  // issued in the cycle in which it counts and the head shows it one cycle
  // later, as a head register loaded at the count would
  assign rd_ptr_nxt = !i_pop ? rd_ptr_r : (rd_ptr_r == LAST_ADDR) ? '0 : rd_ptr_r + 1'b1;
  assign count_nxt  = count_r + COUNT_W'(landed_r) - COUNT_W'(i_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      valid_r  <= 1'b0;
      landed_r <= 1'b0;
    end else begin
      if (i_write) begin
        wr_ptr_r <= (wr_ptr_r == LAST_ADDR) ? '0 : wr_ptr_r + 1'b1;
      end
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
      valid_r  <= count_nxt != '0;
      landed_r <= i_write;
    end
  end

  assign o_valid = valid_r;
  assign o_count = count_r;

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  // The head is read in every cycle from the address it will hold next, so
  // the RAM read port drives the head without a register. The late pop only
  // steers the read address.
  pk_ram_1r1w #(
    .WIDTH       (WIDTH),
    .DEPTH       (DEPTH),
    .FORCE_MACROS(1'b1),
    .OUTPUT_REG  (1'b0)
  ) u_ram (
    .i_clk    (i_clk),
    .i_wr_en  (i_write),
    .i_wr_addr(wr_ptr_r),
    .i_wr_data(i_data),
    .i_rd_en  (1'b1),
    .i_rd_addr(rd_ptr_nxt),
    .o_rd_data(o_data)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) landed_r |-> count_r < COUNT_W'(DEPTH) || i_pop)
  else $error("pk_ftx_txq: push into a full FIFO");

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid)
  else $error("pk_ftx_txq: pop of an empty head");

  // A word written now lands behind every counted word, so it never takes
  // the address of the head that the next cycle shows
  a_write_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write && count_nxt != '0 |-> wr_ptr_r != rd_ptr_nxt)
  else $error("pk_ftx_txq: write over the next head");

  a_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (count_r != '0))
  else $error("pk_ftx_txq: stored word not shown");
`endif

endmodule
