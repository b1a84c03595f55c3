// =============================================================================
// pk_frx_group.sv : link receivers sharing one set of staging lanes
// =============================================================================

module pk_frx_group
  import pk_pkg::*;
#(
  parameter  int unsigned LINKS        = FRX_LANE_PHASES,
  localparam int unsigned PHASES       = FRX_LANE_PHASES,
  localparam int unsigned PHASE_W      = $clog2(PHASES),
  localparam int unsigned INPUT_W      = (LINKS > 1) ? $clog2(LINKS) : 1,
  localparam int unsigned DATA_COUNT_W = $clog2(FRX_DATA_CELLS + 1),
  localparam int unsigned CTRL_COUNT_W = $clog2(FRX_CTRL_CELLS + 1),
  localparam int unsigned OFFSET_W = 2
) (
  input logic i_clk,
  input logic i_rst_n,

  // Fabric links
  input logic [LINKS-1:0][WORD_W-1:0] i_rx_data,
  input logic [LINKS-1:0]             i_rx_valid,
  input logic [LINKS-1:0]             i_link_up,

  // Staged data cells
  output logic [   LINKS-1:0][DATA_COUNT_W-1:0] o_data_count,
  input  logic                                  i_data_read,
  input  logic [ INPUT_W-1:0]                   i_data_read_input,
  input  logic [OFFSET_W-1:0]                   i_data_read_offset,
  output logic [  CELL_W-1:0]                   o_data_rd,
  output logic [ PHASE_W-1:0]                   o_data_base,
  input  logic                                  i_data_pop,
  input  logic [ INPUT_W-1:0]                   i_data_pop_input,

  // Staged control cells
  output logic [      LINKS-1:0][CTRL_COUNT_W-1:0] o_ctrl_count,
  input  logic                                     i_ctrl_read,
  input  logic [    INPUT_W-1:0]                   i_ctrl_read_input,
  input  logic [   OFFSET_W-1:0]                   i_ctrl_read_offset,
  output logic [CTRL_CELL_W-1:0]                   o_ctrl_rd,
  output logic [    PHASE_W-1:0]                   o_ctrl_base,
  input  logic                                     i_ctrl_pop,
  input  logic [    INPUT_W-1:0]                   i_ctrl_pop_input,

  // Per link
  output logic         [LINKS-1:0]                  o_restart,
  output logic         [LINKS-1:0]                  o_reach_load,
  output logic         [LINKS-1:0][MAX_DEVICES-1:0] o_reach,
  output logic         [LINKS-1:0]                  o_reach_valid,
  output link_credit_t [LINKS-1:0]                  o_credit,
  output logic         [LINKS-1:0]                  o_cell_received,
  output logic         [LINKS-1:0]                  o_crc_error,
  output logic         [LINKS-1:0]                  o_malformed,
  output logic         [LINKS-1:0]                  o_lost_cell
);

  localparam int unsigned LANE_W = $clog2(CELL_MAX_WORDS);

  // ---------------------------------------------------------------------------
  // Link receivers
  // ---------------------------------------------------------------------------

  logic [PHASE_W-1:0] phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else begin
      phase_r <= phase_r + 1'b1;
    end
  end

  logic [LINKS-1:0]             restart;
  logic [LINKS-1:0]             wr_valid;
  logic [LINKS-1:0]             wr_ctrl;
  logic [LINKS-1:0][LANE_W-1:0] wr_lane;
  logic [LINKS-1:0]             wr_first;
  logic [LINKS-1:0][WORD_W-1:0] wr_word;
  logic [LINKS-1:0]             commit;
  logic [LINKS-1:0]             data_pop;
  logic [LINKS-1:0]             ctrl_pop;

  for (genvar j = 0; j < LINKS; j++) begin : g_link
    assign data_pop[j] = i_data_pop && i_data_pop_input == INPUT_W'(unsigned'(j));
    assign ctrl_pop[j] = i_ctrl_pop && i_ctrl_pop_input == INPUT_W'(unsigned'(j));

    pk_frx_link #(
      .PHASES(PHASES)
    ) u_link (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_link_up      (i_link_up[j]),
      .i_rx_data      (i_rx_data[j]),
      .i_rx_valid     (i_rx_valid[j]),
      .i_phase        (phase_r + PHASE_W'(unsigned'(j))),
      .o_restart      (restart[j]),
      .o_wr_valid     (wr_valid[j]),
      .o_wr_ctrl      (wr_ctrl[j]),
      .o_wr_lane      (wr_lane[j]),
      .o_wr_first     (wr_first[j]),
      .o_wr_word      (wr_word[j]),
      .o_commit       (commit[j]),
      .i_data_pop     (data_pop[j]),
      .i_ctrl_pop     (ctrl_pop[j]),
      .o_reach_load   (o_reach_load[j]),
      .o_reach        (o_reach[j]),
      .o_reach_valid  (o_reach_valid[j]),
      .o_credit       (o_credit[j]),
      .o_cell_received(o_cell_received[j]),
      .o_crc_error    (o_crc_error[j]),
      .o_malformed    (o_malformed[j]),
      .o_lost_cell    (o_lost_cell[j])
    );
  end

  assign o_restart = restart;

  // ---------------------------------------------------------------------------
  // Lane class buses
  // ---------------------------------------------------------------------------

  // Class c takes the word of the link whose phase is c in this cycle, so the
  // links never meet on a lane
  logic [PHASES-1:0]              class_valid;
  logic [PHASES-1:0]              class_ctrl;
  logic [PHASES-1:0][ LANE_W-1:0] class_lane;
  logic [PHASES-1:0][ WORD_W-1:0] class_word;
  logic [PHASES-1:0][INPUT_W-1:0] class_owner;

  always_comb begin
    for (int unsigned c = 0; c < PHASES; c++) begin
      logic [PHASE_W-1:0] owner;
      owner          = PHASE_W'(c) - phase_r;
      class_owner[c] = INPUT_W'(owner);
      class_valid[c] = 1'b0;
      class_ctrl[c]  = 1'b0;
      class_lane[c]  = '0;
      class_word[c]  = '0;
      for (int unsigned j = 0; j < LINKS; j++) begin
        if (owner == PHASE_W'(j)) begin
          class_valid[c] = wr_valid[j];
          class_ctrl[c]  = wr_ctrl[j];
          class_lane[c]  = wr_lane[j];
          class_word[c]  = wr_word[j];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Data staging
  // ---------------------------------------------------------------------------

  logic [CELL_MAX_WORDS-1:0]              data_wr_en;
  logic [CELL_MAX_WORDS-1:0][INPUT_W-1:0] data_wr_input;
  logic [        CELL_W-1:0]              data_wr_data;
  logic [         LINKS-1:0]              data_base_en;
  logic [         LINKS-1:0][PHASE_W-1:0] first_lane;

  always_comb begin
    for (int unsigned k = 0; k < CELL_MAX_WORDS; k++) begin
      data_wr_en[k] = class_valid[k%PHASES] && !class_ctrl[k%PHASES] && class_lane[k%PHASES] == LANE_W'(k);
      data_wr_input[k] = class_owner[k%PHASES];
      data_wr_data[WORD_W*k+:WORD_W] = class_word[k%PHASES];
    end
    for (int unsigned j = 0; j < LINKS; j++) begin
      data_base_en[j] = wr_valid[j] && wr_first[j] && !wr_ctrl[j];
      first_lane[j]   = wr_lane[j][PHASE_W-1:0];
    end
  end

  pk_frx_stage #(
    .LANES (CELL_MAX_WORDS),
    .SLOTS (FRX_DATA_CELLS),
    .INPUTS(LINKS),
    .ROTATE(1'b1)
  ) u_data_stage (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_clear      (restart),
    .i_wr_en      (data_wr_en),
    .i_wr_input   (data_wr_input),
    .i_wr_data    (data_wr_data),
    .i_base_en    (data_base_en),
    .i_base       (first_lane),
    .i_commit     (commit & ~wr_ctrl),
    .o_count      (o_data_count),
    .i_read       (i_data_read),
    .i_read_input (i_data_read_input),
    .i_read_offset(i_data_read_offset),
    .o_rd_data    (o_data_rd),
    .o_rd_base    (o_data_base),
    .i_pop        (i_data_pop),
    .i_pop_input  (i_data_pop_input)
  );

  // ---------------------------------------------------------------------------
  // Control staging
  // ---------------------------------------------------------------------------

  // A control cell has one word per lane class, so each class bus feeds one
  // lane
  logic [CTRL_CELL_WORDS-1:0]              ctrl_wr_en;
  logic [CTRL_CELL_WORDS-1:0][INPUT_W-1:0] ctrl_wr_input;
  logic [    CTRL_CELL_W-1:0]              ctrl_wr_data;
  logic [          LINKS-1:0]              ctrl_base_en;

  always_comb begin
    for (int unsigned c = 0; c < CTRL_CELL_WORDS; c++) begin
      ctrl_wr_en[c]                  = class_valid[c] && class_ctrl[c];
      ctrl_wr_input[c]               = class_owner[c];
      ctrl_wr_data[WORD_W*c+:WORD_W] = class_word[c];
    end
    for (int unsigned j = 0; j < LINKS; j++) begin
      ctrl_base_en[j] = wr_valid[j] && wr_first[j] && wr_ctrl[j];
    end
  end

  pk_frx_stage #(
    .LANES (CTRL_CELL_WORDS),
    .SLOTS (FRX_CTRL_CELLS),
    .INPUTS(LINKS),
    .ROTATE(1'b1)
  ) u_ctrl_stage (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_clear      (restart),
    .i_wr_en      (ctrl_wr_en),
    .i_wr_input   (ctrl_wr_input),
    .i_wr_data    (ctrl_wr_data),
    .i_base_en    (ctrl_base_en),
    .i_base       (first_lane),
    .i_commit     (commit & wr_ctrl),
    .o_count      (o_ctrl_count),
    .i_read       (i_ctrl_read),
    .i_read_input (i_ctrl_read_input),
    .i_read_offset(i_ctrl_read_offset),
    .o_rd_data    (o_ctrl_rd),
    .o_rd_base    (o_ctrl_base),
    .i_pop        (i_ctrl_pop),
    .i_pop_input  (i_ctrl_pop_input)
  );

  if (CTRL_CELL_WORDS != PHASES || CELL_MAX_WORDS % PHASES != 0 || LINKS > PHASES) begin : g_shape_check
    $error("pk_frx_group: lanes must split evenly into the link phases");
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Every word leaves on the bus of its own lane class
  for (genvar j = 0; j < LINKS; j++) begin : g_check
    a_lane_class :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_valid[j] |-> wr_lane[j][PHASE_W-1:0] == phase_r + PHASE_W'(unsigned'(j)))
    else $error("pk_frx_group: word outside its lane class");
  end
`endif

endmodule
