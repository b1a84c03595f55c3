// =============================================================================
// pk_fifo.sv : flop-based show-ahead FIFO
// =============================================================================

module pk_fifo #(
  parameter  int WIDTH   = 32,
  parameter  int DEPTH   = 4,
  localparam int COUNT_W = $clog2(DEPTH + 1)
) (
  input  logic               i_clk,
  input  logic               i_rst_n,
  input  logic               i_valid,
  output logic               o_ready,
  input  logic [  WIDTH-1:0] i_data,
  output logic               o_valid,
  input  logic               i_ready,
  output logic [  WIDTH-1:0] o_data,
  output logic [COUNT_W-1:0] o_count
);

  // The oldest word sits in its own register and the others in an array of
  // DEPTH - 1 words, so every output comes straight from a flop at no cost
  // in storage or latency.
  localparam int BODY  = (DEPTH > 1) ? DEPTH - 1 : 1;
  localparam int PTR_W = (BODY > 1) ? $clog2(BODY) : 1;

  localparam logic [PTR_W-1:0]   LAST_PTR = PTR_W'(BODY - 1);
  localparam logic [COUNT_W-1:0] FULL     = COUNT_W'(DEPTH);

  logic [  WIDTH-1:0] mem_r      [BODY];
  logic [  WIDTH-1:0] head_r;
  logic               head_valid_r;
  logic               ready_r;
  logic [  PTR_W-1:0] wr_ptr_r;
  logic [  PTR_W-1:0] wr_ptr_nxt;
  logic [  PTR_W-1:0] rd_ptr_r;
  logic [  PTR_W-1:0] rd_ptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic               push;
  logic               pop;
  logic               push_head;
  logic               push_body;
  logic               pop_body;

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------

  assign o_ready = ready_r;
  assign o_valid = head_valid_r;
  assign o_data  = head_r;
  assign o_count = count_r;
  assign push    = i_valid && ready_r;
  assign pop     = head_valid_r && i_ready;

  // A word goes to the head register when nothing older stays behind it
  assign push_head = push && ((count_r == '0) || ((count_r == COUNT_W'(1'b1)) && pop));
  assign push_body = push && !push_head;
  assign pop_body  = pop && (count_r != COUNT_W'(1'b1));

  // ---------------------------------------------------------------------------
  // Pointers
  // ---------------------------------------------------------------------------

  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    count_nxt  = count_r;

    if (push_body) begin
      wr_ptr_nxt = (wr_ptr_r == LAST_PTR) ? '0 : wr_ptr_r + 1'b1;
    end
    if (pop_body) begin
      rd_ptr_nxt = (rd_ptr_r == LAST_PTR) ? '0 : rd_ptr_r + 1'b1;
    end
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r     <= '0;
      rd_ptr_r     <= '0;
      count_r      <= '0;
      head_valid_r <= 1'b0;
      ready_r      <= 1'b1;
    end else begin
      wr_ptr_r     <= wr_ptr_nxt;
      rd_ptr_r     <= rd_ptr_nxt;
      count_r      <= count_nxt;
      head_valid_r <= (count_nxt != '0);
      ready_r      <= (count_nxt != FULL);
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (push_head) begin
      head_r <= i_data;
    end else if (pop_body) begin
      head_r <= mem_r[rd_ptr_r];
    end
  end

  if (DEPTH > 1) begin : g_body
    always_ff @(posedge i_clk) begin
      if (push_body) begin
        mem_r[wr_ptr_r] <= i_data;
      end
    end
  end else begin : g_no_body
    assign mem_r[0] = '0;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> (count_r < FULL))
  else $error("pk_fifo: push when full");

  a_no_pop_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> (count_r != '0))
  else $error("pk_fifo: pop when empty");

  a_flags_match_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (head_valid_r == (count_r != '0)) && (ready_r == (count_r != FULL)))
  else $error("pk_fifo: valid or ready does not match the count");

  // Only depths that leave count codes unused can go out of range
  if ((1 << COUNT_W) - 1 != DEPTH) begin : g_count_check
    a_count_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FULL)
    else $error("pk_fifo: count out of range");
  end
`endif

endmodule
