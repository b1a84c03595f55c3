// =============================================================================
// pk_rr_arb.sv : round-robin arbiter with a priority pointer
// =============================================================================

module pk_rr_arb #(
  parameter  int N       = 4,
  localparam int INDEX_W = (N > 1) ? $clog2(N) : 1
) (
  input  logic               i_clk,
  input  logic               i_rst_n,
  input  logic [      N-1:0] i_req,
  input  logic               i_advance,
  output logic               o_valid,
  output logic [      N-1:0] o_grant,
  output logic [INDEX_W-1:0] o_index
);

  localparam logic [INDEX_W-1:0] LAST = INDEX_W'(N - 1);

  logic [INDEX_W-1:0] pointer_r;
  logic [INDEX_W-1:0] pointer_nxt;
  logic               search_valid;
  logic               found;
  logic [INDEX_W-1:0] index;

  // ---------------------------------------------------------------------------
  // Grant
  // ---------------------------------------------------------------------------

  pk_find_next #(
    .N       (N),
    .PIPELINE(0)
  ) u_search (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(1'b1),
    .i_vec  (i_req),
    .i_start(pointer_r),
    .o_valid(search_valid),
    .o_found(found),
    .o_index(index)
  );

  assign o_valid = search_valid && found;
  assign o_index = index;

  always_comb begin
    o_grant        = '0;
    o_grant[index] = o_valid;
  end

  // ---------------------------------------------------------------------------
  // Pointer
  // ---------------------------------------------------------------------------

  always_comb begin
    pointer_nxt = pointer_r;
    if (i_advance && o_valid) begin
      pointer_nxt = (index == LAST) ? '0 : index + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pointer_r <= '0;
    end else begin
      pointer_r <= pointer_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_advance_needs_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_advance |-> o_valid)
  else $error("pk_rr_arb: advance without a grant");

  a_grant_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant))
  else $error("pk_rr_arb: grant is not one-hot");

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0)
  else $error("pk_rr_arb: grant without a request");
`endif

endmodule
