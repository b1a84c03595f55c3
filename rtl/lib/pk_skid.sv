// =============================================================================
// pk_skid.sv : one-entry skid buffer with a registered ready
// =============================================================================

module pk_skid #(
  parameter int WIDTH = 32
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic             i_valid,
  output logic             o_ready,
  input  logic [WIDTH-1:0] i_data,
  output logic             o_valid,
  input  logic             i_ready,
  output logic [WIDTH-1:0] o_data
);

  // A word passes straight through while the entry is empty. A word taken
  // while the consumer stalls waits in the entry, and the input is held
  // until the consumer takes it. The consumer sees a word in every cycle in
  // which the source has one, so the rate is that of a combinational ready.
  // The ready is its own flop so that it stays low through reset.
  logic             ready_r;
  logic             empty_r;
  logic             empty_nxt;
  logic [WIDTH-1:0] entry_r;
  logic             take;
  logic             store;

  assign o_ready   = ready_r;
  assign take      = i_valid && ready_r;
  assign o_valid   = !empty_r || take;
  assign o_data    = empty_r ? i_data : entry_r;
  assign store     = take && !i_ready;
  assign empty_nxt = empty_r ? !store : i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
      empty_r <= 1'b1;
    end else begin
      ready_r <= empty_nxt;
      empty_r <= empty_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (store) begin
      entry_r <= i_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_ready_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_r |-> empty_r)
  else $error("pk_skid: ready while a word waits");

  a_entry_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!empty_r && !i_ready) |=> (!empty_r && $stable(entry_r)))
  else $error("pk_skid: stored word changed while waiting");
`endif

endmodule
