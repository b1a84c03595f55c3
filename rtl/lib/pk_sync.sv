// =============================================================================
// pk_sync.sv : multi-flop clock domain synchronizer
// =============================================================================

module pk_sync #(
  parameter int               WIDTH       = 1,
  parameter int               STAGES      = 2,
  parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic [WIDTH-1:0] i_d,
  output logic [WIDTH-1:0] o_q
);

  // Each bit is synchronized on its own, so a multi-bit input must be a
  // Gray code or held stable for longer than the chain.
  logic [WIDTH-1:0] chain_r[STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        chain_r[stage] <= RESET_VALUE;
      end
    end else begin
      chain_r[0] <= i_d;
      for (int stage = 1; stage < STAGES; stage++) begin
        chain_r[stage] <= chain_r[stage-1];
      end
    end
  end

  assign o_q = chain_r[STAGES-1];

  // Parameter check
  if (STAGES < 2) begin : g_stages_check
    $error("pk_sync needs at least two stages");
  end

endmodule
