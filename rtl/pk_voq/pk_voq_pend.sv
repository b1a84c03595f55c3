// =============================================================================
// pk_voq_pend.sv : VOQs owing a flow-status message, one bank per side
// =============================================================================

module pk_voq_pend #(
  parameter  int unsigned VOQS    = 1024,
  parameter  int unsigned INIT_AW = 14,
  localparam int unsigned VOQ_AW  = $clog2(VOQS)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Table clear after reset
  input logic               i_init_valid,
  input logic [INIT_AW-1:0] i_init_addr,

  // Sets from the credit side and the enqueue side
  input logic              i_set_a_valid,
  input logic [VOQ_AW-1:0] i_set_a_voq,
  input logic              i_set_b_valid,
  input logic [VOQ_AW-1:0] i_set_b_voq,

  // Next VOQ that owes a message; taking it clears it
  output logic              o_valid,
  output logic [VOQ_AW-1:0] o_voq,
  input  logic              i_take
);

  // Each side sets at most one bit per cycle, so each has a bank of its own
  // with one read-modify-write per cycle. A VOQ set in both banks is offered
  // twice, and its second owed-message operation finds nothing owed.
  localparam int unsigned BANKS = 2;

  logic [BANKS-1:0]             set_valid;
  logic [BANKS-1:0][VOQ_AW-1:0] set_voq;
  logic [BANKS-1:0]             cand_valid;
  logic [BANKS-1:0][VOQ_AW-1:0] cand_voq;
  logic [BANKS-1:0]             cand_take;
  logic                         turn_r;
  logic                         pick;

  assign set_valid = {i_set_b_valid, i_set_a_valid};
  assign set_voq   = {i_set_b_voq, i_set_a_voq};

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    pk_voq_pend_bank #(
      .VOQS   (VOQS),
      .INIT_AW(INIT_AW)
    ) u_bank (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_init_valid(i_init_valid),
      .i_init_addr (i_init_addr),
      .i_set_valid (set_valid[bank]),
      .i_set_voq   (set_voq[bank]),
      .o_valid     (cand_valid[bank]),
      .o_voq       (cand_voq[bank]),
      .i_take      (cand_take[bank])
    );
  end

  // The banks take turns when both offer a VOQ. The chosen candidate moves
  // into the output register when that is empty, so the issue stage sees
  // only flops and its take reaches no bank in the same cycle.
  logic              out_valid_r;
  logic [VOQ_AW-1:0] out_voq_r;
  logic              load;

  assign pick      = cand_valid[turn_r] ? turn_r : !turn_r;
  assign load      = !out_valid_r && (|cand_valid);
  assign cand_take = load ? (BANKS'(1'b1) << pick) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      turn_r      <= 1'b0;
    end else begin
      if (load) begin
        out_valid_r <= 1'b1;
        turn_r      <= !pick;
      end else if (i_take) begin
        out_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      out_voq_r <= cand_voq[pick];
    end
  end

  assign o_valid = out_valid_r;
  assign o_voq   = out_voq_r;

endmodule
