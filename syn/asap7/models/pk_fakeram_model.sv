// =============================================================================
// pk_fakeram_model.sv : behavioral model of a one-port fakeram macro
// =============================================================================

module pk_fakeram_model #(
  parameter  int WIDTH  = 256,
  parameter  int DEPTH  = 256,
  localparam int ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk,
  input  logic              ce_in,
  input  logic              we_in,
  input  logic [ADDR_W-1:0] addr_in,
  input  logic [ WIDTH-1:0] wd_in,
  output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem_r[DEPTH];

  // The macro promises nothing on its read port after a write or an idle
  // cycle, so the model makes it unknown there
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_r[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem_r[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
