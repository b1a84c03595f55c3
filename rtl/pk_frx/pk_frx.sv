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

  localparam int unsigned INPUTS       = LINKS + 1;
  localparam int unsigned INPUT_W      = $clog2(INPUTS);
  localparam int unsigned LINK_IDX_W   = $clog2(LINKS);
  localparam int unsigned OUT_CELLS    = 4;
  localparam int unsigned OUT_COUNT_W  = $clog2(OUT_CELLS + 1);
  localparam int unsigned DATA_COUNT_W = $clog2(FRX_DATA_CELLS + 1);
  localparam int unsigned CTRL_COUNT_W = $clog2(FRX_CTRL_CELLS + 1);
  localparam int unsigned DATA_SLOT_W  = $clog2(FRX_DATA_CELLS);
  localparam int unsigned CTRL_SLOT_W  = $clog2(FRX_CTRL_CELLS);

  localparam logic [INPUT_W-1:0]    LAST_INPUT = INPUT_W'(LINKS);
  localparam logic [LINK_IDX_W-1:0] LAST_LINK  = LINK_IDX_W'(LINKS - 1);

  // Receive link of an arbiter input, the last input being the loopback
  function automatic logic [LINK_W-1:0] link_id(int unsigned index);
    logic [LINK_W-1:0] id;
    id = LOOPBACK_LINK;
    for (int unsigned l = 0; l < LINKS; l++) begin
      if (index == l) begin
        id = LINK_W'(l);
      end
    end
    return id;
  endfunction

  // ---------------------------------------------------------------------------
  // Link receivers
  // ---------------------------------------------------------------------------

  logic [INPUTS-1:0][DATA_COUNT_W-1:0] data_count;
  logic [INPUTS-1:0][CTRL_COUNT_W-1:0] ctrl_count;
  logic [INPUTS-1:0]                   data_pop;
  logic [INPUTS-1:0]                   ctrl_pop;
  logic [INPUTS-1:0][      CELL_W-1:0] data_rd;
  logic [INPUTS-1:0][ CTRL_CELL_W-1:0] ctrl_rd;
  logic [ LINKS-1:0]                   reach_in;
  logic [ LINKS-1:0][ MAX_DEVICES-1:0] reach_map;
  logic [ LINKS-1:0]                   cell_received;
  logic [ LINKS-1:0]                   crc_error;
  logic [ LINKS-1:0]                   malformed;
  logic [ LINKS-1:0]                   lost_cell;

  for (genvar l = 0; l < LINKS; l++) begin : g_link
    pk_frx_link u_link (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_link_up      (i_link_up[l]),
      .i_rx_data      (i_rx_data[l]),
      .i_rx_valid     (i_rx_valid[l]),
      .o_data_count   (data_count[l]),
      .i_data_pop     (data_pop[l]),
      .o_data_rd      (data_rd[l]),
      .o_ctrl_count   (ctrl_count[l]),
      .i_ctrl_pop     (ctrl_pop[l]),
      .o_ctrl_rd      (ctrl_rd[l]),
      .o_reach_valid  (reach_in[l]),
      .o_reach        (reach_map[l]),
      .o_credit       (o_link_credit[l]),
      .o_cell_received(cell_received[l]),
      .o_crc_error    (crc_error[l]),
      .o_malformed    (malformed[l]),
      .o_lost_cell    (lost_cell[l])
    );
  end

  // ---------------------------------------------------------------------------
  // Loopback staging
  // ---------------------------------------------------------------------------

  logic                   lb_data;
  logic                   lb_ctrl;
  logic [DATA_SLOT_W-1:0] lb_data_tail;
  logic [CTRL_SLOT_W-1:0] lb_ctrl_tail;

  assign lb_data = i_lb_valid && !i_lb_cell.ctrl;
  assign lb_ctrl = i_lb_valid && i_lb_cell.ctrl;

  pk_frx_stage #(
    .LANES(CELL_MAX_WORDS),
    .DEPTH(FRX_DATA_CELLS)
  ) u_lb_data_stage (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_clear  (1'b0),
    .i_wr_en  ({CELL_MAX_WORDS{lb_data}}),
    .i_wr_slot(lb_data_tail),
    .i_wr_data(i_lb_cell.data),
    .i_commit (lb_data),
    .i_pop    (data_pop[LINKS]),
    .o_rd_data(data_rd[LINKS]),
    .o_tail   (lb_data_tail),
    .o_count  (data_count[LINKS])
  );

  pk_frx_stage #(
    .LANES(CTRL_CELL_WORDS),
    .DEPTH(FRX_CTRL_CELLS)
  ) u_lb_ctrl_stage (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_clear  (1'b0),
    .i_wr_en  ({CTRL_CELL_WORDS{lb_ctrl}}),
    .i_wr_slot(lb_ctrl_tail),
    .i_wr_data(i_lb_cell.data[CTRL_CELL_W-1:0]),
    .i_commit (lb_ctrl),
    .i_pop    (ctrl_pop[LINKS]),
    .o_rd_data(ctrl_rd[LINKS]),
    .o_tail   (lb_ctrl_tail),
    .o_count  (ctrl_count[LINKS])
  );

  assign o_lb_data_return = data_pop[LINKS];
  assign o_lb_ctrl_return = ctrl_pop[LINKS];

  // ---------------------------------------------------------------------------
  // Data cell arbitration
  // ---------------------------------------------------------------------------

  logic     [     INPUTS-1:0]              data_req;
  logic     [    INPUT_W-1:0]              data_ptr_r;
  logic                                    data_found;
  logic     [    INPUT_W-1:0]              data_pick;
  logic     [OUT_COUNT_W-1:0]              data_occ_r;
  logic     [            1:0]              data_issue_r;
  logic     [            1:0][INPUT_W-1:0] data_sel_r;
  rx_cell_t                                data_out;
  logic                                    data_fifo_ready;
  logic                                    data_fifo_valid;

  // Reads go out only while the output queue has room for them on return
  always_comb begin
    for (int unsigned i = 0; i < INPUTS; i++) begin
      data_req[i] = data_count[i] != '0 && data_occ_r < OUT_COUNT_W'(OUT_CELLS);
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // Combinational instance, valid follows the input
  logic data_pick_valid;
  // verilator lint_on UNUSEDSIGNAL

  pk_find_next #(
    .N       (INPUTS),
    .PIPELINE(0)
  ) u_data_pick (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(1'b1),
    .i_vec  (data_req),
    .i_start(data_ptr_r),
    .o_valid(data_pick_valid),
    .o_found(data_found),
    .o_index(data_pick)
  );

  always_comb begin
    data_pop = '0;
    if (data_found) begin
      data_pop[data_pick] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_ptr_r   <= '0;
      data_occ_r   <= '0;
      data_issue_r <= '0;
    end else begin
      if (data_found) begin
        data_ptr_r <= (data_pick == LAST_INPUT) ? '0 : data_pick + 1'b1;
      end
      data_occ_r   <= data_occ_r + OUT_COUNT_W'(data_found) - OUT_COUNT_W'(o_cell_valid && i_cell_ready);
      data_issue_r <= {data_issue_r[0], data_found};
    end
  end

  always_ff @(posedge i_clk) begin
    data_sel_r <= {data_sel_r[0], data_pick};
  end

  // Lanes past the cell length hold stale words and are cleared
  always_comb begin
    data_out.data  = data_rd[data_sel_r[1]];
    data_out.words = CELL_WORDS_W'(data_out.data[15:8]);
    data_out.link  = link_id(32'(data_sel_r[1]));
    for (int unsigned k = 0; k < CELL_MAX_WORDS; k++) begin
      if (k >= 32'(data_out.words)) begin
        data_out.data[WORD_W*k+:WORD_W] = '0;
      end
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // Occupancy is counted here, reads in flight included
  logic [$clog2(OUT_CELLS + 1)-1:0] data_out_count;
  // verilator lint_on UNUSEDSIGNAL

  pk_fifo #(
    .WIDTH($bits(rx_cell_t)),
    .DEPTH(OUT_CELLS)
  ) u_data_out (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(data_issue_r[1]),
    .o_ready(data_fifo_ready),
    .i_data (data_out),
    .o_valid(data_fifo_valid),
    .i_ready(i_cell_ready),
    .o_data (o_cell),
    .o_count(data_out_count)
  );

  assign o_cell_valid = i_rst_n && data_fifo_valid;

  // ---------------------------------------------------------------------------
  // Control cell arbitration
  // ---------------------------------------------------------------------------

  logic     [     INPUTS-1:0]              ctrl_req;
  logic     [    INPUT_W-1:0]              ctrl_ptr_r;
  logic                                    ctrl_found;
  logic     [    INPUT_W-1:0]              ctrl_pick;
  logic     [OUT_COUNT_W-1:0]              ctrl_occ_r;
  logic     [            1:0]              ctrl_issue_r;
  logic     [            1:0][INPUT_W-1:0] ctrl_sel_r;
  rx_ctrl_t                                ctrl_out;
  logic                                    ctrl_fifo_ready;
  logic                                    ctrl_fifo_valid;

  always_comb begin
    for (int unsigned i = 0; i < INPUTS; i++) begin
      ctrl_req[i] = ctrl_count[i] != '0 && ctrl_occ_r < OUT_COUNT_W'(OUT_CELLS);
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // Combinational instance, valid follows the input
  logic ctrl_pick_valid;
  // verilator lint_on UNUSEDSIGNAL

  pk_find_next #(
    .N       (INPUTS),
    .PIPELINE(0)
  ) u_ctrl_pick (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(1'b1),
    .i_vec  (ctrl_req),
    .i_start(ctrl_ptr_r),
    .o_valid(ctrl_pick_valid),
    .o_found(ctrl_found),
    .o_index(ctrl_pick)
  );

  always_comb begin
    ctrl_pop = '0;
    if (ctrl_found) begin
      ctrl_pop[ctrl_pick] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_ptr_r   <= '0;
      ctrl_occ_r   <= '0;
      ctrl_issue_r <= '0;
    end else begin
      if (ctrl_found) begin
        ctrl_ptr_r <= (ctrl_pick == LAST_INPUT) ? '0 : ctrl_pick + 1'b1;
      end
      ctrl_occ_r   <= ctrl_occ_r + OUT_COUNT_W'(ctrl_found) - OUT_COUNT_W'(o_ctrl_valid && i_ctrl_ready);
      ctrl_issue_r <= {ctrl_issue_r[0], ctrl_found};
    end
  end

  always_ff @(posedge i_clk) begin
    ctrl_sel_r <= {ctrl_sel_r[0], ctrl_pick};
  end

  assign ctrl_out.data = ctrl_rd[ctrl_sel_r[1]];
  assign ctrl_out.link = link_id(32'(ctrl_sel_r[1]));

  // verilator lint_off UNUSEDSIGNAL
  // Occupancy is counted here, reads in flight included
  logic [$clog2(OUT_CELLS + 1)-1:0] ctrl_out_count;
  // verilator lint_on UNUSEDSIGNAL

  pk_fifo #(
    .WIDTH($bits(rx_ctrl_t)),
    .DEPTH(OUT_CELLS)
  ) u_ctrl_out (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(ctrl_issue_r[1]),
    .o_ready(ctrl_fifo_ready),
    .i_data (ctrl_out),
    .o_valid(ctrl_fifo_valid),
    .i_ready(i_ctrl_ready),
    .o_data (o_ctrl),
    .o_count(ctrl_out_count)
  );

  assign o_ctrl_valid = i_rst_n && ctrl_fifo_valid;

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

  // A newer announcement on a link replaces one still waiting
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
        if (reach_in[l]) begin
          reach_pending_r[l] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned l = 0; l < LINKS; l++) begin
      if (reach_in[l]) begin
        reach_held_r[l] <= reach_map[l];
      end
    end
    if (reach_found) begin
      reach_r.link  <= link_id(32'(reach_pick));
      reach_r.reach <= reach_held_r[reach_pick];
    end
  end

  assign o_reach_valid = i_rst_n && reach_valid_r;
  assign o_reach       = reach_r;

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------

  always_comb begin
    o_stats = '0;
    for (int unsigned l = 0; l < LINKS; l++) begin
      o_stats.cell_received[l] = cell_received[l];
      o_stats.crc_error[l]     = crc_error[l];
      o_stats.malformed[l]     = malformed[l];
      o_stats.lost_cell[l]     = lost_cell[l];
    end
  end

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

  a_data_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) data_issue_r[1] |-> data_fifo_ready)
  else $error("pk_frx: data cell read back with no output room");

  a_ctrl_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctrl_issue_r[1] |-> ctrl_fifo_ready)
  else $error("pk_frx: control cell read back with no output room");

  a_lb_data_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lb_data |-> data_count[LINKS] < DATA_COUNT_W'(FRX_DATA_CELLS))
  else $error("pk_frx: loopback data cell beyond its credits");

  a_lb_ctrl_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lb_ctrl |-> ctrl_count[LINKS] < CTRL_COUNT_W'(FRX_CTRL_CELLS))
  else $error("pk_frx: loopback control cell beyond its credits");

  a_cell_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cell_valid && !i_cell_ready |=> o_cell_valid && $stable(
    o_cell
  ))
  else $error("pk_frx: cell changed while stalled");

  a_ctrl_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ctrl_valid && !i_ctrl_ready |=> o_ctrl_valid && $stable(
    o_ctrl
  ))
  else $error("pk_frx: control cell changed while stalled");
`endif

endmodule
