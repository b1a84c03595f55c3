// =============================================================================
// pk_ctl_rx.sv : control cell unpacking and message dispatch
// =============================================================================

module pk_ctl_rx
  import pk_pkg::*;
#(
  parameter  build_t      BUILD      = BUILD_DEFAULT,
  parameter  int unsigned CELL_QUEUE = 2,
  localparam int unsigned DEVICES    = BUILD.devices
) (
  input  logic               i_clk,
  input  logic               i_rst_n,
  input  logic [DEV_W-1:0]   i_dev_id,
  input  logic [DEVICES-1:0] i_synced,
  input  logic [DEVICES-1:0][EPOCH_W-1:0] i_rx_epoch,

  // Cells from pk_frx
  input  logic               i_ctrl_valid,
  output logic               o_ctrl_ready,
  input  rx_ctrl_t           i_ctrl,

  // Credits to pk_voq
  output logic               o_voq_valid,
  input  logic               i_voq_ready,
  output peer_msg_t          o_voq,

  // Flow status, credit returns and settles to pk_egr_sched, and whether a
  // message of a device still waits for it
  output logic               o_sched_valid,
  input  logic               i_sched_ready,
  output peer_msg_t          o_sched,
  input  logic [DEV_W-1:0]   i_held_dev,
  output logic               o_sched_held,

  // Handshake messages, issued only while the target has room
  output logic               o_sync_valid,
  input  logic               i_sync_busy,
  output logic               o_src_valid,
  input  logic               i_src_ready,
  output logic               o_dst_valid,
  input  logic               i_dst_ready,
  output peer_msg_t          o_hs,

  // A message other than Sync taken from a synced peer
  output logic               o_taken_valid,
  output logic [DEV_W-1:0]   o_taken_dev,

  output logic               o_cell_received,
  output logic               o_protocol_error
);

  // ---------------------------------------------------------------------------
  // Sizes and local types
  // ---------------------------------------------------------------------------

  localparam int unsigned OUT_DEPTH  = 2;
  localparam int unsigned OUT_CNT_W  = $clog2(OUT_DEPTH + 1);
  localparam int unsigned CELL_CNT_W = $clog2(CELL_QUEUE + 1);
  localparam int unsigned DEV_AW     = $clog2(DEVICES);
  localparam int unsigned MSG_AW     = $clog2(CTRL_MSGS_MAX);

  typedef enum logic [2:0] {
    TARGET_DROP  = 3'd0,
    TARGET_VOQ   = 3'd1,
    TARGET_SCHED = 3'd2,
    TARGET_SYNC  = 3'd3,
    TARGET_SRC   = 3'd4,
    TARGET_DST   = 3'd5,
    TARGET_ERROR = 3'd6
  } target_e;

  // ---------------------------------------------------------------------------
  // Cell queue
  // ---------------------------------------------------------------------------

  logic                  in_ready;
  logic                  cell_valid;
  rx_ctrl_t              head;
  logic                  cell_pop;
  logic [CELL_CNT_W-1:0] cells_count;

  pk_fifo #(
    .WIDTH ($bits(rx_ctrl_t)),
    .DEPTH (CELL_QUEUE)
  ) u_cells (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (i_ctrl_valid && i_rst_n),
    .o_ready (in_ready),
    .i_data  (i_ctrl),
    .o_valid (cell_valid),
    .i_ready (cell_pop),
    .o_data  (head),
    .o_count (cells_count)
  );

  assign o_ctrl_ready    = i_rst_n && in_ready;
  assign o_cell_received = i_ctrl_valid && o_ctrl_ready;

  // ---------------------------------------------------------------------------
  // Header check
  // ---------------------------------------------------------------------------

  cell_hdr_t         hdr;
  logic              cell_bad;
  logic [DEV_AW-1:0] src;
  logic              src_synced;
  logic [EPOCH_W-1:0] src_epoch;

  assign hdr        = cell_hdr_t'(head.data[WORD_W-1:0]);
  assign src        = hdr.src_dev[DEV_AW-1:0];
  assign src_synced = i_synced[src];
  assign src_epoch  = i_rx_epoch[src];

  assign cell_bad = (hdr.cell_type != CELL_CTRL)
                 || (hdr.dst_dev != i_dev_id)
                 || ({1'b0, hdr.src_dev} >= (DEV_W + 1)'(DEVICES))
                 || (hdr.payload_bytes == '0)
                 || (hdr.payload_bytes > 8'(CTRL_MSGS_MAX));

  // ---------------------------------------------------------------------------
  // Message select and classification
  // ---------------------------------------------------------------------------

  logic [MSG_AW-1:0] index_r;
  logic              last;
  ctrl_msg_t         msg;
  peer_msg_t         msg_peer;
  target_e           target;
  logic              target_room;
  logic              voq_in_ready;
  logic              sched_room;
  logic              go;
  logic              epoch_ok;

  always_comb begin
    msg = '0;
    for (int unsigned m = 0; m < CTRL_MSGS_MAX; m++) begin
      if (index_r == MSG_AW'(m)) begin
        msg = ctrl_msg_t'(head.data[WORD_W+m*CTRL_MSG_W+:CTRL_MSG_W]);
      end
    end
  end

  assign msg_peer.peer = hdr.src_dev;
  assign msg_peer.msg  = msg;
  assign last          = (8'(index_r) + 8'd1) >= hdr.payload_bytes;

  // A credit message of another session is a protocol error, because the
  // credit counts restart at every full sync
  assign epoch_ok = !msg_has_epoch(msg.msg_type) ||
                    (msg.reserved_port == 3'(src_epoch));

  // Everything but Sync from a peer outside a session is dropped silently
  always_comb begin
    case (msg.msg_type)
      MSG_SYNC_REQ,
      MSG_SYNC_ACK:      target = TARGET_SYNC;
      MSG_CREDIT:        target = !src_synced ? TARGET_DROP : epoch_ok ? TARGET_VOQ : TARGET_ERROR;
      MSG_FLOW_STATUS:   target = src_synced ? TARGET_SCHED : TARGET_DROP;
      MSG_CREDIT_RET,
      MSG_CREDIT_SETTLE: target = !src_synced ? TARGET_DROP : epoch_ok ? TARGET_SCHED : TARGET_ERROR;
      MSG_SETUP,
      MSG_RELEASE:       target = src_synced ? TARGET_DST : TARGET_DROP;
      MSG_ACCEPT,
      MSG_REFUSE,
      MSG_RELEASE_ACK:   target = src_synced ? TARGET_SRC : TARGET_DROP;
      MSG_NONE:          target = TARGET_ERROR;
      default:           target = TARGET_ERROR;
    endcase
  end

  always_comb begin
    case (target)
      TARGET_VOQ:   target_room = voq_in_ready;
      TARGET_SCHED: target_room = sched_room;
      TARGET_SRC:   target_room = i_src_ready;
      TARGET_DST:   target_room = i_dst_ready;
      TARGET_DROP,
      TARGET_SYNC,
      TARGET_ERROR: target_room = 1'b1;
      default:      target_room = 1'b1;
    endcase
  end

  // Every message waits while a Sync message is being decided, so the
  // messages behind a Sync ack see the peer state it sets.
  assign go       = cell_valid && !i_sync_busy && (cell_bad || target_room);
  assign cell_pop = go && (cell_bad || last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_r <= '0;
    end else if (cell_pop) begin
      index_r <= '0;
    end else if (go) begin
      index_r <= index_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------

  logic dispatch;

  assign dispatch     = go && !cell_bad;
  assign o_sync_valid = dispatch && (target == TARGET_SYNC);
  assign o_src_valid  = dispatch && (target == TARGET_SRC);
  assign o_dst_valid  = dispatch && (target == TARGET_DST);
  assign o_hs         = msg_peer;

  assign o_protocol_error = go && (cell_bad || (target == TARGET_ERROR));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_taken_valid <= 1'b0;
    end else begin
      o_taken_valid <= dispatch && ((target == TARGET_VOQ) || (target == TARGET_SCHED) ||
                                    (target == TARGET_SRC) || (target == TARGET_DST));
    end
  end

  always_ff @(posedge i_clk) begin
    o_taken_dev <= hdr.src_dev;
  end

  logic                 voq_out_valid;
  logic                 sched_out_valid;
  logic [OUT_CNT_W-1:0] voq_out_count;

  pk_fifo #(
    .WIDTH ($bits(peer_msg_t)),
    .DEPTH (OUT_DEPTH)
  ) u_voq_out (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (dispatch && (target == TARGET_VOQ)),
    .o_ready (voq_in_ready),
    .i_data  (msg_peer),
    .o_valid (voq_out_valid),
    .i_ready (i_voq_ready),
    .o_data  (o_voq),
    .o_count (voq_out_count)
  );

  // The queue toward pk_egr_sched is a shift register, so that its entries
  // can be searched for a device before its loss pulse leaves
  peer_msg_t [OUT_DEPTH-1:0] sched_slots;
  logic      [OUT_DEPTH-1:0] sched_full;

  pk_shift_fifo #(
    .T     (peer_msg_t),
    .DEPTH (OUT_DEPTH)
  ) u_sched_out (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (dispatch && (target == TARGET_SCHED)),
    .o_ready (sched_room),
    .i_data  (msg_peer),
    .o_valid (sched_out_valid),
    .i_ready (i_sched_ready),
    .o_data  (o_sched),
    .o_slots (sched_slots),
    .o_full  (sched_full)
  );

  always_comb begin
    o_sched_held = 1'b0;
    for (int unsigned i = 0; i < OUT_DEPTH; i++) begin
      if (sched_full[i] && (sched_slots[i].peer == i_held_dev)) begin
        o_sched_held = 1'b1;
      end
    end
  end

  assign o_voq_valid   = i_rst_n && voq_out_valid;
  assign o_sched_valid = i_rst_n && sched_out_valid;

  // verilator lint_off UNUSEDSIGNAL
  // The receive link and most header fields carry no meaning here, and
  // queue room is taken from the ready outputs
  logic unused;
  assign unused = ^{head.link, hdr, cells_count, voq_out_count};
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_ctrl_in_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_ctrl_valid && !o_ctrl_ready) |=> (i_ctrl_valid && $stable(i_ctrl)))
  else $error("pk_ctl_rx: control cell changed while stalled");

  a_voq_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_voq_valid && !i_voq_ready) |=> (o_voq_valid && $stable(o_voq)))
  else $error("pk_ctl_rx: credit message changed while stalled");

  a_sched_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_sched_valid && !i_sched_ready) |=> (o_sched_valid && $stable(o_sched)))
  else $error("pk_ctl_rx: scheduler message changed while stalled");

  // Data-side messages come only from a synced peer
  a_voq_from_synced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (dispatch && ((target == TARGET_VOQ) || (target == TARGET_SCHED))) |-> src_synced)
  else $error("pk_ctl_rx: data-side message from a peer that is not synced");

  a_taken_synced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (dispatch && (target != TARGET_SYNC) && (target != TARGET_DROP) && (target != TARGET_ERROR)) |-> src_synced)
  else $error("pk_ctl_rx: message taken from a peer that is not synced");

  a_sync_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sync_valid |-> !i_sync_busy)
  else $error("pk_ctl_rx: Sync message issued while the previous one is decided");

  a_credit_epoch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (dispatch && msg_has_epoch(msg.msg_type) && (target != TARGET_DROP)) |->
      ((target == TARGET_ERROR) == (msg.reserved_port != 3'(src_epoch))))
  else $error("pk_ctl_rx: credit message passed with the wrong epoch");

  a_index_in_cell :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cell_valid && !cell_bad) |-> (8'(index_r) < hdr.payload_bytes))
  else $error("pk_ctl_rx: message index past the message count");
`endif

endmodule
