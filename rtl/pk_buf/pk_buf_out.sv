// =============================================================================
// pk_buf_out.sv : output beat queue of the ingress buffer
// =============================================================================

module pk_buf_out #(
  parameter  int unsigned WIDTH   = 1024,
  parameter  int unsigned DEPTH   = 8,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 4)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Beats read from the page memory, never refused
  input logic             i_valid,
  input logic [WIDTH-1:0] i_data,

  // Beats to pk_seg
  output logic               o_valid,
  input  logic               i_ready,
  output logic [  WIDTH-1:0] o_data,
  output logic [COUNT_W-1:0] o_count
);

  localparam int unsigned ADDR_W   = $clog2(DEPTH);
  localparam int unsigned STORED_W = $clog2(DEPTH + 1);

  // Beats between a RAM read and pk_seg: the output register and one spare.
  // The RAM word is taken in the cycle after its read, so two cover the
  // read with the credit returned in the cycle of the pop.
  localparam int unsigned SLOTS    = 2;
  localparam int unsigned CREDIT_W = $clog2(SLOTS + 1);

  // ---------------------------------------------------------------------------
  // Beat RAM
  // ---------------------------------------------------------------------------

  logic [  ADDR_W-1:0] wr_addr_r;
  logic [  ADDR_W-1:0] rd_addr_r;
  logic [STORED_W-1:0] stored_r;
  logic [CREDIT_W-1:0] credit_r;
  logic                issue;
  logic                out_pop;
  logic [   WIDTH-1:0] ram_data;

  assign issue = (stored_r != '0) && ((credit_r != '0) || out_pop);

  pk_ram_1r1w #(
    .WIDTH     (WIDTH),
    .DEPTH     (DEPTH),
    .OUTPUT_REG(1'b0)
  ) u_ram (
    .i_clk    (i_clk),
    .i_wr_en  (i_valid),
    .i_wr_addr(wr_addr_r),
    .i_wr_data(i_data),
    .i_rd_en  (issue),
    .i_rd_addr(rd_addr_r),
    .o_rd_data(ram_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_addr_r <= '0;
      rd_addr_r <= '0;
      stored_r  <= '0;
    end else begin
      if (i_valid) begin
        wr_addr_r <= (wr_addr_r == ADDR_W'(DEPTH - 1)) ? '0 : wr_addr_r + 1'b1;
      end
      if (issue) begin
        rd_addr_r <= (rd_addr_r == ADDR_W'(DEPTH - 1)) ? '0 : rd_addr_r + 1'b1;
      end
      stored_r <= stored_r + STORED_W'(i_valid) - STORED_W'(issue);
    end
  end

  // ---------------------------------------------------------------------------
  // Output register and spare
  // ---------------------------------------------------------------------------

  // The RAM word is valid only in the cycle after its read, and the credit
  // keeps a place for it in the output register or the spare.
  logic             read_d1_r;
  logic             out_valid_r;
  logic [WIDTH-1:0] out_data_r;
  logic             spare_valid_r;
  logic [WIDTH-1:0] spare_data_r;
  logic             out_room;

  assign out_pop  = out_valid_r && i_ready;
  assign out_room = !out_valid_r || i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_d1_r     <= 1'b0;
      out_valid_r   <= 1'b0;
      spare_valid_r <= 1'b0;
      credit_r      <= CREDIT_W'(SLOTS);
    end else begin
      read_d1_r <= issue;
      if (out_room) begin
        out_valid_r   <= spare_valid_r || read_d1_r;
        spare_valid_r <= spare_valid_r && read_d1_r;
      end else if (read_d1_r) begin
        spare_valid_r <= 1'b1;
      end
      credit_r <= credit_r - CREDIT_W'(issue) + CREDIT_W'(out_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_room) begin
      out_data_r <= spare_valid_r ? spare_data_r : ram_data;
    end
    if (read_d1_r && (out_room ? spare_valid_r : 1'b1)) begin
      spare_data_r <= ram_data;
    end
  end

  assign o_valid = out_valid_r;
  assign o_data  = out_data_r;
  assign o_count = COUNT_W'(stored_r) + COUNT_W'(SLOTS) - COUNT_W'(credit_r);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (stored_r != STORED_W'(DEPTH)))
  else $error("pk_buf_out: beat RAM overflows");

  // A landing word needs the output register or an empty spare
  a_landing_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_d1_r |-> (out_room || !spare_valid_r))
  else $error("pk_buf_out: read lands with no room");

  a_credit_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(credit_r) + int'(out_valid_r) + int'(spare_valid_r) + int'(read_d1_r) == int'(SLOTS))
  else $error("pk_buf_out: credit does not match the beats in flight");

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && !i_ready) |=> (!i_rst_n || (o_valid && $stable(o_data))))
  else $error("pk_buf_out: beat changed while waiting");
`endif

endmodule
