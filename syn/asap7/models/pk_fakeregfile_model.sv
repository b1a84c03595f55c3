// =============================================================================
// pk_fakeregfile_model.sv : behavioral model of a fakeregfile macro
// =============================================================================

module pk_fakeregfile_model #(
  parameter  int WIDTH  = 64,
  parameter  int DEPTH  = 128,
  localparam int ADDR_W = $clog2(DEPTH)
) (
  input  logic              rclk,
  input  logic              wclk,
  input  logic              ren_in,
  input  logic              wen_in,
  input  logic [ADDR_W-1:0] raddr_in,
  input  logic [ADDR_W-1:0] waddr_in,
  input  logic [ WIDTH-1:0] wdata_in,
  input  logic [ WIDTH-1:0] wmask_in,
  output logic [ WIDTH-1:0] rdata_out
);

  logic [WIDTH-1:0] mem_r[DEPTH];

  // Read before write when both clocks are the same edge. The read port is
  // unknown after a cycle without a read.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_r[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_r[waddr_in] <= (wdata_in & wmask_in) | (mem_r[waddr_in] & ~wmask_in);
    end
  end

endmodule
