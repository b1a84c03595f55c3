// =============================================================================
// pk_frx.sv : fabric receive, link credits and cell arbitration
// =============================================================================

module pk_frx
  import pk_pkg::*;
#(
  parameter  build_t      BUILD = BUILD_DEFAULT,
  localparam int unsigned LINKS = BUILD.links
) (
  input logic      i_clk,
  input logic      i_rst_n,
  // verilator lint_off UNUSEDSIGNAL
  // Only the credit fields are read, by an assertion
  input regs_cfg_t i_cfg,
  // verilator lint_on UNUSEDSIGNAL

  // Fabric links
  input logic [LINKS-1:0][WORD_W-1:0] i_rx_data,
  input logic [LINKS-1:0]             i_rx_valid,
  input logic [LINKS-1:0]             i_link_up,

  // Loopback from pk_ftx
  input logic     i_lb_valid,
  // verilator lint_off UNUSEDSIGNAL
  // The cell length is read back from the cell header
  input lb_cell_t i_lb_cell,
  // verilator lint_on UNUSEDSIGNAL

  // Data cells to pk_reo
  output logic     o_cell_valid,
  input  logic     i_cell_ready,
  output rx_cell_t o_cell,

  // Control cells to pk_ctl
  output logic     o_ctrl_valid,
  input  logic     i_ctrl_ready,
  output rx_ctrl_t o_ctrl,

  // To pk_ftx
  output link_credit_t [LINKS-1:0] o_link_credit,
  output logic                     o_lb_data_return,
  output logic                     o_lb_ctrl_return,
  output logic                     o_reach_valid,
  output reach_upd_t               o_reach,

  output frx_stats_t o_stats
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned PHASES       = FRX_LANE_PHASES;
  localparam int unsigned PHASE_W      = $clog2(PHASES);
  localparam int unsigned GROUPS       = (LINKS + PHASES - 1) / PHASES;
  localparam int unsigned STAGES       = GROUPS + 1;
  localparam int unsigned SOURCES      = LINKS + 1;
  localparam int unsigned INPUT_W      = $clog2(PHASES);
  localparam int unsigned LINK_IDX_W   = $clog2(LINKS);
  localparam int unsigned DATA_COUNT_W = $clog2(FRX_DATA_CELLS + 1);
  localparam int unsigned CTRL_COUNT_W = $clog2(FRX_CTRL_CELLS + 1);

  localparam logic [LINK_IDX_W-1:0] LAST_LINK = LINK_IDX_W'(LINKS - 1);

  // ---------------------------------------------------------------------------
  // Link groups
  // ---------------------------------------------------------------------------

  logic [SOURCES-1:0][DATA_COUNT_W-1:0] data_count;
  logic [SOURCES-1:0][CTRL_COUNT_W-1:0] ctrl_count;
  logic [ STAGES-1:0]                   data_read;
  logic [ STAGES-1:0]                   ctrl_read;
  logic [INPUT_W-1:0]                   data_read_input;
  logic [INPUT_W-1:0]                   ctrl_read_input;
  logic [        1:0]                   data_read_offset;
  logic [        1:0]                   ctrl_read_offset;
  logic [ STAGES-1:0][      CELL_W-1:0] data_rd;
  logic [ STAGES-1:0][ CTRL_CELL_W-1:0] ctrl_rd;
  logic [ STAGES-1:0][     PHASE_W-1:0] data_base;
  logic [ STAGES-1:0][     PHASE_W-1:0] ctrl_base;
  // verilator lint_off UNUSEDSIGNAL
  // Only the loopback bits are read here, the links learn of their pops
  // through their group
  logic [SOURCES-1:0]                   data_pop;
  logic [SOURCES-1:0]                   ctrl_pop;
  // verilator lint_on UNUSEDSIGNAL
  logic [ STAGES-1:0]                   data_stage_pop;
  logic [ STAGES-1:0]                   ctrl_stage_pop;
  logic [INPUT_W-1:0]                   data_pop_input;
  logic [INPUT_W-1:0]                   ctrl_pop_input;
  logic [  LINKS-1:0]                   restart;
  logic [  LINKS-1:0]                   reach_load;
  logic [  LINKS-1:0]                   reach_in;
  logic [  LINKS-1:0][ MAX_DEVICES-1:0] reach_map;
  logic [  LINKS-1:0]                   cell_received;
  logic [  LINKS-1:0]                   crc_error;
  logic [  LINKS-1:0]                   malformed;
  logic [  LINKS-1:0]                   lost_cell;

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    localparam int unsigned FIRST         = g * PHASES;
    localparam int unsigned COUNT         = (LINKS - FIRST < PHASES) ? LINKS - FIRST : PHASES;
    localparam int unsigned GROUP_INPUT_W = (COUNT > 1) ? $clog2(COUNT) : 1;

    pk_frx_group #(
      .LINKS(COUNT)
    ) u_group (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_rx_data         (i_rx_data[FIRST+:COUNT]),
      .i_rx_valid        (i_rx_valid[FIRST+:COUNT]),
      .i_link_up         (i_link_up[FIRST+:COUNT]),
      .o_data_count      (data_count[FIRST+:COUNT]),
      .i_data_read       (data_read[g]),
      .i_data_read_input (data_read_input[GROUP_INPUT_W-1:0]),
      .i_data_read_offset(data_read_offset),
      .o_data_rd         (data_rd[g]),
      .o_data_base       (data_base[g]),
      .i_data_pop        (data_stage_pop[g]),
      .i_data_pop_input  (data_pop_input[GROUP_INPUT_W-1:0]),
      .o_ctrl_count      (ctrl_count[FIRST+:COUNT]),
      .i_ctrl_read       (ctrl_read[g]),
      .i_ctrl_read_input (ctrl_read_input[GROUP_INPUT_W-1:0]),
      .i_ctrl_read_offset(ctrl_read_offset),
      .o_ctrl_rd         (ctrl_rd[g]),
      .o_ctrl_base       (ctrl_base[g]),
      .i_ctrl_pop        (ctrl_stage_pop[g]),
      .i_ctrl_pop_input  (ctrl_pop_input[GROUP_INPUT_W-1:0]),
      .o_restart         (restart[FIRST+:COUNT]),
      .o_reach_load      (reach_load[FIRST+:COUNT]),
      .o_reach           (reach_map[FIRST+:COUNT]),
      .o_reach_valid     (reach_in[FIRST+:COUNT]),
      .o_credit          (o_link_credit[FIRST+:COUNT]),
      .o_cell_received   (cell_received[FIRST+:COUNT]),
      .o_crc_error       (crc_error[FIRST+:COUNT]),
      .o_malformed       (malformed[FIRST+:COUNT]),
      .o_lost_cell       (lost_cell[FIRST+:COUNT])
    );
  end

  // ---------------------------------------------------------------------------
  // Loopback staging
  // ---------------------------------------------------------------------------

  // pk_ftx sends loopback cells only against the loopback credits, which
  // equal the staging depths, so every cell is written in its cycle
  logic lb_data;
  logic lb_ctrl;

  assign lb_data = i_lb_valid && !i_lb_cell.ctrl;
  assign lb_ctrl = i_lb_valid && i_lb_cell.ctrl;

  pk_frx_stage #(
    .LANES (CELL_MAX_WORDS),
    .SLOTS (FRX_DATA_CELLS),
    .INPUTS(1),
    .ROTATE(1'b0)
  ) u_lb_data_stage (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_clear      (1'b0),
    .i_wr_en      ({CELL_MAX_WORDS{lb_data}}),
    .i_wr_input   ('0),
    .i_wr_data    (i_lb_cell.data),
    .i_base_en    (1'b0),
    .i_base       ('0),
    .i_commit     (lb_data),
    .o_count      (data_count[LINKS]),
    .i_read       (data_read[GROUPS]),
    .i_read_input (1'b0),
    .i_read_offset(data_read_offset),
    .o_rd_data    (data_rd[GROUPS]),
    .o_rd_base    (data_base[GROUPS]),
    .i_pop        (data_stage_pop[GROUPS]),
    .i_pop_input  (1'b0)
  );

  pk_frx_stage #(
    .LANES (CTRL_CELL_WORDS),
    .SLOTS (FRX_CTRL_CELLS),
    .INPUTS(1),
    .ROTATE(1'b0)
  ) u_lb_ctrl_stage (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_clear      (1'b0),
    .i_wr_en      ({CTRL_CELL_WORDS{lb_ctrl}}),
    .i_wr_input   ('0),
    .i_wr_data    (i_lb_cell.data[CTRL_CELL_W-1:0]),
    .i_base_en    (1'b0),
    .i_base       ('0),
    .i_commit     (lb_ctrl),
    .o_count      (ctrl_count[LINKS]),
    .i_read       (ctrl_read[GROUPS]),
    .i_read_input (1'b0),
    .i_read_offset(ctrl_read_offset),
    .o_rd_data    (ctrl_rd[GROUPS]),
    .o_rd_base    (ctrl_base[GROUPS]),
    .i_pop        (ctrl_stage_pop[GROUPS]),
    .i_pop_input  (1'b0)
  );

  logic lb_data_return_r;
  logic lb_ctrl_return_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lb_data_return_r <= 1'b0;
      lb_ctrl_return_r <= 1'b0;
    end else begin
      lb_data_return_r <= data_pop[LINKS];
      lb_ctrl_return_r <= ctrl_pop[LINKS];
    end
  end

  assign o_lb_data_return = lb_data_return_r;
  assign o_lb_ctrl_return = lb_ctrl_return_r;

  // ---------------------------------------------------------------------------
  // Readout
  // ---------------------------------------------------------------------------

  pk_frx_read #(
    .LINKS(LINKS),
    .LANES(CELL_MAX_WORDS),
    .SLOTS(FRX_DATA_CELLS),
    .TRIM (1'b1)
  ) u_data_read (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_count      (data_count),
    .i_restart    (restart),
    .o_read       (data_read),
    .o_read_input (data_read_input),
    .o_read_offset(data_read_offset),
    .i_rd_data    (data_rd),
    .i_rd_base    (data_base),
    .o_pop        (data_pop),
    .o_pop_stage  (data_stage_pop),
    .o_pop_input  (data_pop_input),
    .o_valid      (o_cell_valid),
    .i_ready      (i_cell_ready),
    .o_data       (o_cell.data),
    .o_words      (o_cell.words),
    .o_link       (o_cell.link)
  );

  // verilator lint_off UNUSEDSIGNAL
  // Control cells have one fixed length
  logic [CELL_WORDS_W-1:0] ctrl_words;
  // verilator lint_on UNUSEDSIGNAL

  pk_frx_read #(
    .LINKS(LINKS),
    .LANES(CTRL_CELL_WORDS),
    .SLOTS(FRX_CTRL_CELLS),
    .TRIM (1'b0)
  ) u_ctrl_read (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_count      (ctrl_count),
    .i_restart    (restart),
    .o_read       (ctrl_read),
    .o_read_input (ctrl_read_input),
    .o_read_offset(ctrl_read_offset),
    .i_rd_data    (ctrl_rd),
    .i_rd_base    (ctrl_base),
    .o_pop        (ctrl_pop),
    .o_pop_stage  (ctrl_stage_pop),
    .o_pop_input  (ctrl_pop_input),
    .o_valid      (o_ctrl_valid),
    .i_ready      (i_ctrl_ready),
    .o_data       (o_ctrl.data),
    .o_words      (ctrl_words),
    .o_link       (o_ctrl.link)
  );

  // ---------------------------------------------------------------------------
  // Reachability announcements
  // ---------------------------------------------------------------------------

  logic       [     LINKS-1:0]                  reach_pending_r;
  logic       [     LINKS-1:0][MAX_DEVICES-1:0] reach_held_r;
  logic       [LINK_IDX_W-1:0]                  reach_ptr_r;
  logic                                         reach_found;
  logic       [LINK_IDX_W-1:0]                  reach_pick;
  logic                                         reach_valid_r;
  reach_upd_t                                   reach_r;

  // verilator lint_off UNUSEDSIGNAL
  // Combinational instance, valid follows the input
  logic                                         reach_pick_valid;
  // verilator lint_on UNUSEDSIGNAL

  pk_find_next #(
    .N       (LINKS),
    .PIPELINE(0)
  ) u_reach_pick (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(1'b1),
    .i_vec  (reach_pending_r),
    .i_start(reach_ptr_r),
    .o_valid(reach_pick_valid),
    .o_found(reach_found),
    .o_index(reach_pick)
  );

  // The bitmap is held from word 1 of its cell and announced once the cell
  // passes its check. A newer cell on the link replaces a bitmap still
  // waiting, and withdraws it if the newer one then fails.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reach_pending_r <= '0;
      reach_ptr_r     <= '0;
      reach_valid_r   <= 1'b0;
    end else begin
      reach_valid_r <= reach_found;
      if (reach_found) begin
        reach_pending_r[reach_pick] <= 1'b0;
        reach_ptr_r                 <= (reach_pick == LAST_LINK) ? '0 : reach_pick + 1'b1;
      end
      for (int unsigned l = 0; l < LINKS; l++) begin
        if (reach_load[l]) begin
          reach_pending_r[l] <= 1'b0;
        end
        if (reach_in[l]) begin
          reach_pending_r[l] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned l = 0; l < LINKS; l++) begin
      if (reach_load[l]) begin
        reach_held_r[l] <= reach_map[l];
      end
    end
    if (reach_found) begin
      reach_r.link  <= LINK_W'(reach_pick);
      reach_r.reach <= reach_held_r[reach_pick];
    end
  end

  assign o_reach_valid = reach_valid_r;
  assign o_reach       = reach_r;

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------

  frx_stats_t stats_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stats_r <= '0;
    end else begin
      stats_r <= '0;
      for (int unsigned l = 0; l < LINKS; l++) begin
        stats_r.cell_received[l] <= cell_received[l];
        stats_r.crc_error[l]     <= crc_error[l];
        stats_r.malformed[l]     <= malformed[l];
        stats_r.lost_cell[l]     <= lost_cell[l];
      end
    end
  end

  assign o_stats = stats_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Both ends of a link are configured alike, so the credits given to the
  // peer must fit this unit's staging
  a_credit_config :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cfg.link_data_credits <= 8'(FRX_DATA_CELLS) && i_cfg.link_ctrl_credits <= 8'(FRX_CTRL_CELLS))
  else $error("pk_frx: link credits beyond the receive staging");

  a_lb_data_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lb_data |-> data_count[LINKS] < DATA_COUNT_W'(FRX_DATA_CELLS))
  else $error("pk_frx: loopback data cell beyond its credits");

  a_lb_ctrl_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lb_ctrl |-> ctrl_count[LINKS] < CTRL_COUNT_W'(FRX_CTRL_CELLS))
  else $error("pk_frx: loopback control cell beyond its credits");
`endif

endmodule
