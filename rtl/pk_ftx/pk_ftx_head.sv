// =============================================================================
// pk_ftx_head.sv : queue head register with its looked-up link mask
// =============================================================================

module pk_ftx_head #(
  parameter int unsigned WIDTH   = 16,
  parameter int unsigned KEYS    = 128,
  parameter int unsigned KEY_LSB = 0,
  parameter int unsigned MASK_W  = 12
) (
  input logic i_clk,
  input logic i_rst_n,

  // Link mask of every key
  input logic [KEYS-1:0][MASK_W-1:0] i_table,

  // From the queue
  input  logic             i_valid,
  output logic             o_ready,
  input  logic [WIDTH-1:0] i_data,

  // Head toward the transfer choice
  output logic              o_valid,
  input  logic              i_pop,
  output logic [ WIDTH-1:0] o_data,
  output logic [MASK_W-1:0] o_mask
);

  localparam int unsigned KEY_W = $clog2(KEYS);

  logic              valid_r;
  logic [ WIDTH-1:0] data_r;
  logic [MASK_W-1:0] mask_r;
  logic              load;
  logic [ KEY_W-1:0] in_key;
  logic [ KEY_W-1:0] head_key;

  assign o_ready  = !valid_r || i_pop;
  assign load     = o_ready && i_valid;
  assign in_key   = i_data[KEY_LSB+:KEY_W];
  assign head_key = data_r[KEY_LSB+:KEY_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else if (o_ready) begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      data_r <= i_data;
    end
  end

  // Both lookups read flops, and the late pop only steers the last mux. The
  // mask is refreshed every cycle, so it trails the table by one cycle.
  always_ff @(posedge i_clk) begin
    mask_r <= o_ready ? i_table[in_key] : i_table[head_key];
  end

  assign o_valid = valid_r;
  assign o_data  = data_r;
  assign o_mask  = mask_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> valid_r)
  else $error("pk_ftx_head: pop of an empty head");

  a_key_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r |-> 32'(head_key) < KEYS)
  else $error("pk_ftx_head: key beyond the table");
`endif

endmodule
