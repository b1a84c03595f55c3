// =============================================================================
// pk_ctl.sv : control plane, handshakes and control cells
// =============================================================================

module pk_ctl
  import pk_pkg::*;
#(
  parameter  build_t      BUILD   = BUILD_DEFAULT,
  localparam int unsigned DEVICES = BUILD.devices,
  localparam int unsigned LINKS   = BUILD.links
) (
  input  logic                            i_clk,
  input  logic                            i_rst_n,
  // verilator lint_off UNUSEDSIGNAL
  // Device id, peer enables and the two handshake timers are read
  input  regs_cfg_t                       i_cfg,
  // Only the guaranteed-flow request is read
  input  regs_cmd_t                       i_cmd,
  // verilator lint_on UNUSEDSIGNAL

  // Control cells to pk_ftx and from pk_frx
  output logic                            o_ctrl_valid,
  input  logic                            i_ctrl_ready,
  output ctrl_cell_t                      o_ctrl,
  input  logic                            i_ctrl_valid,
  output logic                            o_ctrl_ready,
  input  rx_ctrl_t                        i_ctrl,
  input  logic [DEVICES-1:0][LINKS-1:0]   i_usable_links,

  // Flow status and credit returns from pk_voq, credits to it
  input  logic                            i_voq_msg_valid,
  output logic                            o_voq_msg_ready,
  input  peer_msg_t                       i_voq_msg,
  output logic                            o_voq_msg_valid,
  input  logic                            i_voq_msg_ready,
  output peer_msg_t                       o_voq_msg,

  // Credits from pk_egr_sched, flow status and credit returns to it
  input  logic                            i_sched_msg_valid,
  output logic                            o_sched_msg_ready,
  input  peer_msg_t                       i_sched_msg,
  output logic                            o_sched_msg_valid,
  input  logic                            i_sched_msg_ready,
  output peer_msg_t                       o_sched_msg,

  // Reservations
  output logic                            o_buf_rsv_valid,
  output rsv_req_t                        o_buf_rsv,
  input  logic                            i_buf_rsv_rsp_valid,
  input  rsv_rsp_t                        i_buf_rsv_rsp,
  output logic                            o_rate_rsv_valid,
  output rsv_req_t                        o_rate_rsv,
  input  logic                            i_rate_rsv_rsp_valid,
  input  rsv_rsp_t                        i_rate_rsv_rsp,
  output logic                            o_voq_rsv_valid,
  output voq_rsv_t                        o_voq_rsv,
  output logic                            o_setup_rsp_valid,
  output rsv_rsp_t                        o_setup_rsp,

  // Peer sessions
  output logic [DEVICES-1:0]              o_peer_synced,
  output logic [DEVICES-1:0][EPOCH_W-1:0] o_tx_epoch,
  output logic [DEVICES-1:0][EPOCH_W-1:0] o_rx_epoch,
  output logic                            o_peer_reset_valid,
  output logic [DEV_W-1:0]                o_peer_reset_dev,
  output logic                            o_peer_reset_restart,

  output ctl_stats_t                      o_stats
);

  // ---------------------------------------------------------------------------
  // Timer lengths in ticks
  // ---------------------------------------------------------------------------

  // A tick comes every (register / 4) + 1 cycles, so four whole ticks cover
  // the register. A timer started between ticks needs one tick more, which
  // gives the counts below. Every timer may end up to one tick late, never
  // early.
  localparam int unsigned TICK_SHIFT    = 2;
  localparam int unsigned GUARD_TICKS   = 5;
  localparam int unsigned DOUBLE_TICKS  = 9;
  localparam int unsigned TIMEOUT_TICKS = 5;
  localparam int unsigned RETRY_TICKS   = 2;
  localparam int unsigned LOSS_TICKS    = 8;
  localparam int unsigned AGE_W         = 4;
  localparam int unsigned DEV_AW        = $clog2(DEVICES);

  // Message sources of the transmit side
  localparam int unsigned SRC_VOQ       = 0;
  localparam int unsigned SRC_SCHED     = 1;
  localparam int unsigned SRC_SYNC      = 2;
  localparam int unsigned SRC_SETUP     = 3;
  localparam int unsigned SRC_ANSWER    = 4;
  localparam int unsigned TX_INPUTS     = 5;

  // ---------------------------------------------------------------------------
  // Common ticks
  // ---------------------------------------------------------------------------

  logic [15:0] guard_count_r;
  logic [15:0] setup_count_r;
  logic [15:0] guard_period;
  logic [15:0] setup_period;
  logic        guard_tick;
  logic        setup_tick;

  assign guard_period = i_cfg.sync_guard >> TICK_SHIFT;
  assign setup_period = i_cfg.setup_timeout >> TICK_SHIFT;
  assign guard_tick   = (guard_count_r >= guard_period);
  assign setup_tick   = (setup_count_r >= setup_period);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      guard_count_r <= '0;
      setup_count_r <= '0;
    end else begin
      guard_count_r <= guard_tick ? '0 : guard_count_r + 1'b1;
      setup_count_r <= setup_tick ? '0 : setup_count_r + 1'b1;
    end
  end

  // Loss ticks every PEER_LOSS_TICK cycles, none at zero
  logic [15:0]        loss_count_r;
  logic               loss_tick_r;
  logic [DEVICES-1:0] linked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loss_count_r <= '0;
      loss_tick_r  <= 1'b0;
      linked_r     <= '0;
    end else begin
      loss_tick_r  <= 1'b0;
      loss_count_r <= loss_count_r + 1'b1;
      if ((i_cfg.peer_loss_tick == '0) || (loss_count_r >= i_cfg.peer_loss_tick - 1'b1)) begin
        loss_tick_r  <= (i_cfg.peer_loss_tick != '0);
        loss_count_r <= '0;
      end
      for (int unsigned d = 0; d < DEVICES; d++) begin
        linked_r[d] <= |i_usable_links[d];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Receive and dispatch
  // ---------------------------------------------------------------------------

  logic [DEVICES-1:0]              synced;
  logic [DEVICES-1:0][EPOCH_W-1:0] tx_epoch;
  logic [DEVICES-1:0][EPOCH_W-1:0] rx_epoch;
  logic               sync_in_valid;
  logic               sync_busy;
  logic               src_in_valid;
  logic               src_in_ready;
  logic               dst_in_valid;
  logic               dst_in_ready;
  peer_msg_t          hs_msg;
  logic               rx_cell_received;
  logic               rx_error;
  logic [DEV_W-1:0]   lost_dev;
  logic               rx_held;
  logic               dst_held;
  logic               lost_held;
  logic               rx_taken_valid;
  logic [DEV_W-1:0]   rx_taken_dev;
  logic               credit_sent;

  pk_ctl_rx #(
    .BUILD (BUILD)
  ) u_rx (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_dev_id         (i_cfg.dev_id),
    .i_synced         (synced),
    .i_rx_epoch       (rx_epoch),
    .i_ctrl_valid     (i_ctrl_valid),
    .o_ctrl_ready     (o_ctrl_ready),
    .i_ctrl           (i_ctrl),
    .o_voq_valid      (o_voq_msg_valid),
    .i_voq_ready      (i_voq_msg_ready),
    .o_voq            (o_voq_msg),
    .o_sched_valid    (o_sched_msg_valid),
    .i_sched_ready    (i_sched_msg_ready),
    .o_sched          (o_sched_msg),
    .i_held_dev       (lost_dev),
    .o_sched_held     (rx_held),
    .o_sync_valid     (sync_in_valid),
    .i_sync_busy      (sync_busy),
    .o_src_valid      (src_in_valid),
    .i_src_ready      (src_in_ready),
    .o_dst_valid      (dst_in_valid),
    .i_dst_ready      (dst_in_ready),
    .o_hs             (hs_msg),
    .o_taken_valid    (rx_taken_valid),
    .o_taken_dev      (rx_taken_dev),
    .o_cell_received  (rx_cell_received),
    .o_protocol_error (rx_error)
  );

  // ---------------------------------------------------------------------------
  // Peer sync
  // ---------------------------------------------------------------------------

  logic [TX_INPUTS-1:0]      tx_valid;
  logic [TX_INPUTS-1:0]      tx_ready;
  peer_msg_t [TX_INPUTS-1:0] tx_msg;
  logic                      sync_done;
  logic                      peer_lost;
  logic                      sync_error;

  // A loss pulse waits until nothing of its device is queued for pk_egr_sched
  // or the setup destination
  assign lost_held = rx_held || dst_held;

  // Credits from pk_egr_sched as they enter the transmit queue
  assign credit_sent = i_sched_msg_valid && o_sched_msg_ready && (i_sched_msg.msg.msg_type == MSG_CREDIT);

  pk_ctl_sync #(
    .BUILD       (BUILD),
    .HOLD_TICKS  (DOUBLE_TICKS),
    .GUARD_TICKS (GUARD_TICKS),
    .RETRY_TICKS (RETRY_TICKS),
    .LOSS_TICKS  (LOSS_TICKS),
    .AGE_W       (AGE_W)
  ) u_sync (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_dev_id         (i_cfg.dev_id),
    .i_peer_enable    (i_cfg.peer_enable),
    .i_tick           (guard_tick),
    .i_linked         (linked_r),
    .i_loss_tick      (loss_tick_r),
    .i_taken_valid    (rx_taken_valid),
    .i_taken_dev      (rx_taken_dev),
    .i_credit_valid   (credit_sent),
    .i_credit_dev     (i_sched_msg.peer),
    .i_rx_valid       (sync_in_valid),
    .i_rx             (hs_msg),
    .o_busy           (sync_busy),
    .o_tx_valid       (tx_valid[SRC_SYNC]),
    .i_tx_ready       (tx_ready[SRC_SYNC]),
    .o_tx             (tx_msg[SRC_SYNC]),
    .o_synced         (synced),
    .o_tx_epoch       (tx_epoch),
    .o_rx_epoch       (rx_epoch),
    .o_reset_valid    (o_peer_reset_valid),
    .o_reset_dev      (o_peer_reset_dev),
    .o_reset_restart  (o_peer_reset_restart),
    .o_lost_dev       (lost_dev),
    .i_lost_held      (lost_held),
    .o_sync_done      (sync_done),
    .o_peer_lost      (peer_lost),
    .o_protocol_error (sync_error)
  );

  assign o_peer_synced = synced;

  // ---------------------------------------------------------------------------
  // Guaranteed-flow setup
  // ---------------------------------------------------------------------------

  logic src_refused;
  logic src_timeout;
  logic src_error;

  pk_ctl_src #(
    .BUILD         (BUILD),
    .QUIET_TICKS   (DOUBLE_TICKS),
    .TIMEOUT_TICKS (TIMEOUT_TICKS),
    .AGE_W         (AGE_W)
  ) u_src (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_synced            (synced),
    .i_guard_tick        (guard_tick),
    .i_setup_tick        (setup_tick),
    .i_cmd_valid         (i_cmd.setup_valid),
    .i_cmd               (i_cmd.setup),
    .i_cmd_port          (i_cmd.setup_port),
    .i_rx_valid          (src_in_valid),
    .o_rx_ready          (src_in_ready),
    .i_rx                (hs_msg),
    .i_reset_valid       (o_peer_reset_valid),
    .i_reset_dev         (o_peer_reset_dev),
    .o_tx_valid          (tx_valid[SRC_SETUP]),
    .i_tx_ready          (tx_ready[SRC_SETUP]),
    .o_tx                (tx_msg[SRC_SETUP]),
    .o_buf_rsv_valid     (o_buf_rsv_valid),
    .o_buf_rsv           (o_buf_rsv),
    .i_buf_rsv_rsp_valid (i_buf_rsv_rsp_valid),
    .i_buf_rsv_rsp       (i_buf_rsv_rsp),
    .o_voq_rsv_valid     (o_voq_rsv_valid),
    .o_voq_rsv           (o_voq_rsv),
    .o_setup_rsp_valid   (o_setup_rsp_valid),
    .o_setup_rsp         (o_setup_rsp),
    .o_refused           (src_refused),
    .o_timeout           (src_timeout),
    .o_protocol_error    (src_error)
  );

  pk_ctl_dst #(
    .BUILD      (BUILD),
    .TOMB_TICKS (GUARD_TICKS),
    .AGE_W      (AGE_W)
  ) u_dst (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_guard_tick         (guard_tick),
    .i_rx_valid           (dst_in_valid),
    .o_rx_ready           (dst_in_ready),
    .i_rx                 (hs_msg),
    .i_reset_valid        (o_peer_reset_valid),
    .i_reset_dev          (o_peer_reset_dev),
    .i_held_dev           (lost_dev),
    .o_held               (dst_held),
    .o_tx_valid           (tx_valid[SRC_ANSWER]),
    .i_tx_ready           (tx_ready[SRC_ANSWER]),
    .o_tx                 (tx_msg[SRC_ANSWER]),
    .o_rate_rsv_valid     (o_rate_rsv_valid),
    .o_rate_rsv           (o_rate_rsv),
    .i_rate_rsv_rsp_valid (i_rate_rsv_rsp_valid),
    .i_rate_rsv_rsp       (i_rate_rsv_rsp)
  );

  // ---------------------------------------------------------------------------
  // Transmit
  // ---------------------------------------------------------------------------

  logic tx_cell_sent;
  logic tx_no_route;

  // Credit messages take the epoch of the session they were made in, so the
  // stamp goes on as they enter, not when their cell is built
  function automatic peer_msg_t stamp_epoch(peer_msg_t message,
                                            logic [DEVICES-1:0][EPOCH_W-1:0] epochs);
    peer_msg_t stamped;
    stamped = message;
    if (msg_has_epoch(message.msg.msg_type)) begin
      stamped.msg.reserved_port = 3'(epochs[message.peer[DEV_AW-1:0]]);
    end
    return stamped;
  endfunction

  // Input queues of pk_voq and pk_egr_sched, so that their ready outputs
  // come from flops. Two entries keep one message per cycle.
  logic       voq_in_ready;
  logic       sched_in_ready;
  logic [1:0] voq_in_count;
  logic [1:0] sched_in_count;

  pk_fifo #(
    .WIDTH ($bits(peer_msg_t)),
    .DEPTH (2)
  ) u_voq_in (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (i_voq_msg_valid && i_rst_n),
    .o_ready (voq_in_ready),
    .i_data  (stamp_epoch(i_voq_msg, tx_epoch)),
    .o_valid (tx_valid[SRC_VOQ]),
    .i_ready (tx_ready[SRC_VOQ]),
    .o_data  (tx_msg[SRC_VOQ]),
    .o_count (voq_in_count)
  );

  pk_fifo #(
    .WIDTH ($bits(peer_msg_t)),
    .DEPTH (2)
  ) u_sched_in (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (i_sched_msg_valid && i_rst_n),
    .o_ready (sched_in_ready),
    .i_data  (stamp_epoch(i_sched_msg, tx_epoch)),
    .o_valid (tx_valid[SRC_SCHED]),
    .i_ready (tx_ready[SRC_SCHED]),
    .o_data  (tx_msg[SRC_SCHED]),
    .o_count (sched_in_count)
  );

  assign o_voq_msg_ready   = i_rst_n && voq_in_ready;
  assign o_sched_msg_ready = i_rst_n && sched_in_ready;

  // verilator lint_off UNUSEDSIGNAL
  // Queue room is taken from the ready outputs
  logic unused_counts;
  assign unused_counts = ^{voq_in_count, sched_in_count};
  // verilator lint_on UNUSEDSIGNAL

  assign o_tx_epoch = tx_epoch;
  assign o_rx_epoch = rx_epoch;

  pk_ctl_tx #(
    .BUILD  (BUILD),
    .INPUTS (TX_INPUTS)
  ) u_tx (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_dev_id       (i_cfg.dev_id),
    .i_synced       (synced),
    .i_tx_epoch     (tx_epoch),
    .i_usable_links (i_usable_links),
    .i_msg_valid    (tx_valid),
    .o_msg_ready    (tx_ready),
    .i_msg          (tx_msg),
    .o_ctrl_valid   (o_ctrl_valid),
    .i_ctrl_ready   (i_ctrl_ready),
    .o_ctrl         (o_ctrl),
    .o_cell_sent    (tx_cell_sent),
    .o_no_route     (tx_no_route)
  );

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------

  // Protocol errors of different stages rarely meet in one cycle. When they
  // do, the counter takes one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_stats <= '0;
    end else begin
      o_stats.ctrl_cell_sent     <= tx_cell_sent;
      o_stats.ctrl_cell_received <= rx_cell_received;
      o_stats.setup_refused      <= src_refused;
      o_stats.setup_timeout      <= src_timeout;
      o_stats.sync_done          <= sync_done;
      o_stats.protocol_error     <= rx_error || sync_error || src_error;
      o_stats.no_route_drop      <= tx_no_route;
      o_stats.peer_lost          <= peer_lost;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_voq_in_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_voq_msg_valid && !o_voq_msg_ready) |=> (i_voq_msg_valid && $stable(i_voq_msg)))
  else $error("pk_ctl: pk_voq message changed while stalled");

  a_sched_in_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_sched_msg_valid && !o_sched_msg_ready) |=> (i_sched_msg_valid && $stable(i_sched_msg)))
  else $error("pk_ctl: pk_egr_sched message changed while stalled");

  a_ctrl_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ctrl_valid && !i_ctrl_ready) |=> (o_ctrl_valid && $stable(o_ctrl)))
  else $error("pk_ctl: control cell changed while stalled");

  // No session state toward a peer without its enable
  for (genvar d = 0; d < DEVICES; d++) begin : g_peer_checks
    a_synced_needs_enable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_peer_synced[d] && $stable(i_cfg.peer_enable) && $stable(i_cfg.dev_id))
        |-> (i_cfg.peer_enable[d] || (DEV_W'(unsigned'(d)) == i_cfg.dev_id)))
    else $error("pk_ctl: peer synced without its enable");
  end

  a_no_ready_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !(o_ctrl_ready || o_voq_msg_ready || o_sched_msg_ready || o_ctrl_valid
                   || o_voq_msg_valid || o_sched_msg_valid))
  else $error("pk_ctl: handshake active in reset");
`endif

endmodule
