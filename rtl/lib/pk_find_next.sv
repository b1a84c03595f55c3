// =============================================================================
// pk_find_next.sv : first set bit at or after a start, wrapping
// =============================================================================

module pk_find_next #(
  parameter  int N        = 128,
  parameter  int PIPELINE = 0,
  localparam int INDEX_W  = (N > 1) ? $clog2(N) : 1
) (
  input  logic               i_clk,
  input  logic               i_rst_n,
  input  logic               i_valid,
  input  logic [      N-1:0] i_vec,
  input  logic [INDEX_W-1:0] i_start,
  output logic               o_valid,
  output logic               o_found,
  output logic [INDEX_W-1:0] o_index
);

  // The search runs per group of 16 bits first and then across the groups,
  // which is where the pipelined build places its register.
  localparam int GROUP   = 16;
  localparam int GROUP_W = $clog2(GROUP);
  localparam int GROUPS  = (N + GROUP - 1) / GROUP;
  localparam int PADDED  = GROUPS * GROUP;

  // ---------------------------------------------------------------------------
  // Group search
  // ---------------------------------------------------------------------------

  logic [ PADDED-1:0] vec_padded;
  logic [ PADDED-1:0] from_start;
  logic [ GROUPS-1:0] after_any;
  logic [GROUP_W-1:0] after_first[GROUPS];
  logic [ GROUPS-1:0] all_any;
  logic [GROUP_W-1:0] all_first  [GROUPS];

  if (PADDED > N) begin : g_pad
    assign vec_padded = {{(PADDED - N) {1'b0}}, i_vec};
  end else begin : g_no_pad
    assign vec_padded = i_vec;
  end

  always_comb begin
    for (int bit_index = 0; bit_index < PADDED; bit_index++) begin
      from_start[bit_index] = vec_padded[bit_index] && (bit_index >= int'(i_start));
    end

    for (int group = 0; group < GROUPS; group++) begin
      after_any[group]   = |from_start[group*GROUP+:GROUP];
      all_any[group]     = |vec_padded[group*GROUP+:GROUP];
      after_first[group] = '0;
      all_first[group]   = '0;
      for (int offset = GROUP - 1; offset >= 0; offset--) begin
        if (from_start[group*GROUP+offset]) begin
          after_first[group] = GROUP_W'(unsigned'(offset));
        end
        if (vec_padded[group*GROUP+offset]) begin
          all_first[group] = GROUP_W'(unsigned'(offset));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Optional register
  // ---------------------------------------------------------------------------

  logic               stage_valid;
  logic [ GROUPS-1:0] stage_after_any;
  logic [GROUP_W-1:0] stage_after_first[GROUPS];
  logic [ GROUPS-1:0] stage_all_any;
  logic [GROUP_W-1:0] stage_all_first  [GROUPS];

  if (PIPELINE != 0) begin : g_pipe
    logic               valid_r;
    logic [ GROUPS-1:0] after_any_r;
    logic [GROUP_W-1:0] after_first_r[GROUPS];
    logic [ GROUPS-1:0] all_any_r;
    logic [GROUP_W-1:0] all_first_r  [GROUPS];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r <= 1'b0;
      end else begin
        valid_r <= i_valid;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_valid) begin
        after_any_r   <= after_any;
        after_first_r <= after_first;
        all_any_r     <= all_any;
        all_first_r   <= all_first;
      end
    end

    assign stage_valid       = valid_r;
    assign stage_after_any   = after_any_r;
    assign stage_after_first = after_first_r;
    assign stage_all_any     = all_any_r;
    assign stage_all_first   = all_first_r;
  end else begin : g_comb
    // verilator lint_off UNUSEDSIGNAL
    // The clock and reset serve only the pipelined build
    logic unused_clock;
    assign unused_clock      = i_clk ^ i_rst_n;
    // verilator lint_on UNUSEDSIGNAL

    assign stage_valid       = i_valid;
    assign stage_after_any   = after_any;
    assign stage_after_first = after_first;
    assign stage_all_any     = all_any;
    assign stage_all_first   = all_first;
  end

  // ---------------------------------------------------------------------------
  // Group select
  // ---------------------------------------------------------------------------

  // A hit at or after the start wins, otherwise the search wraps to bit 0
  logic [INDEX_W-1:0] index;

  always_comb begin
    index = '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (stage_all_any[group]) begin
        index = INDEX_W'(unsigned'(group * GROUP)) | INDEX_W'(stage_all_first[group]);
      end
    end
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (stage_after_any[group]) begin
        index = INDEX_W'(unsigned'(group * GROUP)) | INDEX_W'(stage_after_first[group]);
      end
    end
  end

  assign o_valid = stage_valid;
  assign o_found = |stage_all_any;
  assign o_index = index;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  if (PIPELINE != 0) begin : g_checks
    logic [N-1:0] vec_r;

    always_ff @(posedge i_clk) begin
      vec_r <= i_vec;
    end

    a_found_bit_set :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && (|i_vec)) |=> (o_found && vec_r[o_index]))
    else $error("pk_find_next: result is not a set bit");
  end else begin : g_checks
    a_found_bit_set :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && (|i_vec)) |-> (o_found && i_vec[o_index]))
    else $error("pk_find_next: result is not a set bit");
  end
`endif

endmodule
