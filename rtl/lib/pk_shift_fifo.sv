// =============================================================================
// pk_shift_fifo.sv : flop FIFO with every entry visible
// =============================================================================

module pk_shift_fifo #(
  parameter type         T     = logic [31:0],
  parameter int unsigned DEPTH = 2
) (
  input  logic               i_clk,
  input  logic               i_rst_n,
  input  logic               i_valid,
  output logic               o_ready,
  input  T                   i_data,
  output logic               o_valid,
  input  logic               i_ready,
  output T                   o_data,
  output T     [DEPTH-1:0]   o_slots,
  output logic [DEPTH-1:0]   o_full
);

  // Entries shift toward slot 0 at each pop, so the oldest is always in slot
  // 0 and the full flags are a run of ones from slot 0. Users search the
  // slots, which is why this is not a pointer FIFO.
  T     [DEPTH-1:0] slot_r;
  T     [DEPTH-1:0] slot_nxt;
  logic [DEPTH-1:0] full_r;
  logic [DEPTH-1:0] full_nxt;
  logic             room_r;
  logic             pop;

  assign pop = full_r[0] && i_ready;

  always_comb begin
    logic placed;
    slot_nxt = slot_r;
    full_nxt = full_r;
    if (pop) begin
      for (int unsigned i = 0; i + 1 < DEPTH; i++) begin
        slot_nxt[i] = slot_r[i+1];
        full_nxt[i] = full_r[i+1];
      end
      full_nxt[DEPTH-1] = 1'b0;
    end
    placed = 1'b0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (i_valid && !placed && !full_nxt[i]) begin
        slot_nxt[i] = i_data;
        full_nxt[i] = 1'b1;
        placed      = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r <= '0;
      room_r <= 1'b1;
    end else begin
      full_r <= full_nxt;
      room_r <= !full_nxt[DEPTH-1];
    end
  end

  always_ff @(posedge i_clk) begin
    slot_r <= slot_nxt;
  end

  assign o_ready = room_r;
  assign o_valid = full_r[0];
  assign o_data  = slot_r[0];
  assign o_slots = slot_r;
  assign o_full  = full_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> room_r)
  else $error("pk_shift_fifo: push without room");

  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((full_r & (full_r + 1'b1)) == '0) && (room_r == !full_r[DEPTH-1]))
  else $error("pk_shift_fifo: entries out of order");
`endif

endmodule
