// =============================================================================
// pk_frx_stage.sv : cell staging in word lanes shared by inputs
// =============================================================================

module pk_frx_stage
  import pk_pkg::*;
#(
  parameter  int unsigned LANES      = CELL_MAX_WORDS,
  parameter  int unsigned SLOTS      = FRX_DATA_CELLS,
  parameter  int unsigned INPUTS     = FRX_LANE_PHASES,
  parameter  bit          ROTATE     = 1'b1,
  localparam int unsigned BASE_W     = $clog2(FRX_LANE_PHASES),
  localparam int unsigned SLOT_IDX_W = $clog2(SLOTS),
  localparam int unsigned INPUT_W    = (INPUTS > 1) ? $clog2(INPUTS) : 1,
  localparam int unsigned COUNT_W    = $clog2(SLOTS + 1),
  localparam int unsigned OFFSET_W = 2
) (
  input logic i_clk,
  input logic i_rst_n,

  input logic [INPUTS-1:0] i_clear,

  // Word writes into the tail slot of an input, one per lane
  input logic [       LANES-1:0]              i_wr_en,
  input logic [       LANES-1:0][INPUT_W-1:0] i_wr_input,
  input logic [LANES*WORD_W-1:0]              i_wr_data,
  // Lane of word 0, written with that word
  input logic [      INPUTS-1:0]              i_base_en,
  input logic [      INPUTS-1:0][ BASE_W-1:0] i_base,
  input logic [      INPUTS-1:0]              i_commit,

  output logic [INPUTS-1:0][COUNT_W-1:0] o_count,

  // Read of a staged cell, offset cells behind the head of one input, with
  // the data valid for one cycle two cycles later
  input  logic                    i_read,
  input  logic [     INPUT_W-1:0] i_read_input,
  input  logic [    OFFSET_W-1:0] i_read_offset,
  output logic [LANES*WORD_W-1:0] o_rd_data,
  output logic [      BASE_W-1:0] o_rd_base,

  // Release of the head cell of one input
  input logic               i_pop,
  input logic [INPUT_W-1:0] i_pop_input
);

  localparam int unsigned ADDR_W = INPUT_W + SLOT_IDX_W;
  localparam int unsigned DEPTH  = 2 ** ADDR_W;

  // ---------------------------------------------------------------------------
  // Slot pointers per input
  // ---------------------------------------------------------------------------

  logic [INPUTS-1:0][SLOT_IDX_W-1:0] head_r;
  logic [INPUTS-1:0][SLOT_IDX_W-1:0] tail_r;
  logic [INPUTS-1:0][   COUNT_W-1:0] count_r;
  logic [INPUTS-1:0]                 pop;

  always_comb begin
    pop              = '0;
    pop[i_pop_input] = i_pop;
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned i = 0; i < INPUTS; i++) begin
      if (!i_rst_n || i_clear[i]) begin
        head_r[i]  <= '0;
        tail_r[i]  <= '0;
        count_r[i] <= '0;
      end else begin
        if (i_commit[i]) begin
          tail_r[i] <= tail_r[i] + 1'b1;
        end
        if (pop[i]) begin
          head_r[i] <= head_r[i] + 1'b1;
        end
        count_r[i] <= count_r[i] + COUNT_W'(i_commit[i]) - COUNT_W'(pop[i]);
      end
    end
  end

  assign o_count = count_r;

  // ---------------------------------------------------------------------------
  // Word lanes
  // ---------------------------------------------------------------------------

  function automatic logic [ADDR_W-1:0] address(logic [INPUT_W-1:0] input_index, logic [SLOT_IDX_W-1:0] slot);
    if (INPUTS > 1) begin
      return ADDR_W'({input_index, slot});
    end
    return ADDR_W'(slot);
  endfunction

  logic [SLOT_IDX_W-1:0] rd_slot;
  logic [    ADDR_W-1:0] rd_addr;

  assign rd_slot = head_r[i_read_input] + SLOT_IDX_W'(i_read_offset);
  assign rd_addr = address(i_read_input, rd_slot);

  for (genvar k = 0; k < LANES; k++) begin : g_lane
    pk_ram_1r1w #(
      .WIDTH       (WORD_W),
      .DEPTH       (DEPTH),
      .FORCE_MACROS(1'b1),
      .HOLD_OUTPUT (1'b0)
    ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_wr_en[k]),
      .i_wr_addr(address(i_wr_input[k], tail_r[i_wr_input[k]])),
      .i_wr_data(i_wr_data[WORD_W*k+:WORD_W]),
      .i_rd_en  (i_read),
      .i_rd_addr(rd_addr),
      .o_rd_data(o_rd_data[WORD_W*k+:WORD_W])
    );
  end

  // ---------------------------------------------------------------------------
  // Cell rotation
  // ---------------------------------------------------------------------------

  if (ROTATE) begin : g_rotate
    logic [ INPUTS-1:0][BASE_W-1:0] base_rd;
    logic [ INPUTS-1:0]             base_read;
    logic [INPUT_W-1:0]             input_read_r;
    logic [INPUT_W-1:0]             input_data_r;

    always_comb begin
      base_read               = '0;
      base_read[i_read_input] = i_read;
    end

    for (genvar i = 0; i < INPUTS; i++) begin : g_input
      pk_ram_1r1w #(
        .WIDTH    (BASE_W),
        .DEPTH    (SLOTS),
        .HOLD_OUTPUT(1'b0)
      ) u_base (
        .i_clk    (i_clk),
        .i_wr_en  (i_base_en[i]),
        .i_wr_addr(tail_r[i]),
        .i_wr_data(i_base[i]),
        .i_rd_en  (base_read[i]),
        .i_rd_addr(rd_slot),
        .o_rd_data(base_rd[i])
      );
    end

    // The input of a read follows its data through the RAM
    always_ff @(posedge i_clk) begin
      input_read_r <= i_read_input;
      input_data_r <= input_read_r;
    end

    assign o_rd_base = base_rd[input_data_r];
  end else begin : g_fixed
    // verilator lint_off UNUSEDSIGNAL
    // Cells are written from lane 0
    logic unused_base;
    assign unused_base = ^{i_base_en, i_base};
    // verilator lint_on UNUSEDSIGNAL
    assign o_rd_base   = '0;
  end

  // Pointers wrap freely, so the depth must be a power of two
  if (SLOTS != 2 ** SLOT_IDX_W) begin : g_depth_check
    $error("pk_frx_stage: slots must be a power of two");
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  for (genvar i = 0; i < INPUTS; i++) begin : g_check
    a_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear[i])
      i_commit[i] |-> count_r[i] < COUNT_W'(SLOTS) || pop[i])
    else $error("pk_frx_stage: commit into a full input");

    a_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear[i]) pop[i] |-> count_r[i] != '0)
    else $error("pk_frx_stage: pop from an empty input");

    // A cell starts only in a slot that no staged cell holds
    a_free_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear[i])
      i_base_en[i] |-> count_r[i] < COUNT_W'(SLOTS))
    else $error("pk_frx_stage: cell written over a staged one");
  end

  a_pop_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> 32'(i_pop_input) < INPUTS)
  else $error("pk_frx_stage: pop of an input that does not exist");

  a_read_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_read && !i_clear[i_read_input] |-> 32'(i_read_offset) < 32'(count_r[i_read_input]))
  else $error("pk_frx_stage: read past the staged cells");
`endif

endmodule
