// =============================================================================
// tb_if.sv : APB and reset interfaces of the top-level testbench
// =============================================================================

interface tb_apb_if (
  input logic pclk
);
  logic        presetn = 1'b0;
  logic        psel    = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite  = 1'b0;
  logic [15:0] paddr   = '0;
  logic [31:0] pwdata  = '0;
  logic [3:0]  pstrb   = '0;
  logic [2:0]  pprot   = '0;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
endinterface

interface tb_ctl_if #(
  parameter int DEVS = 2
) (
  input logic clk,
  input logic pclk
);
  logic [DEVS-1:0] rst_n = '0;
endinterface
