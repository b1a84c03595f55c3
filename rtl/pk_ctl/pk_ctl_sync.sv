// =============================================================================
// pk_ctl_sync.sv : peer sync handshake, epochs and peer table
// =============================================================================

module pk_ctl_sync
  import pk_pkg::*;
#(
  parameter  build_t      BUILD       = BUILD_DEFAULT,
  parameter  int unsigned HOLD_TICKS  = 9,
  parameter  int unsigned GUARD_TICKS = 5,
  parameter  int unsigned RETRY_TICKS = 2,
  parameter  int unsigned LOSS_TICKS  = 8,
  parameter  int unsigned AGE_W       = 4,
  localparam int unsigned DEVICES     = BUILD.devices
) (
  input  logic                            i_clk,
  input  logic                            i_rst_n,
  input  logic [DEV_W-1:0]                i_dev_id,
  input  logic [MAX_DEVICES-1:0]          i_peer_enable,
  input  logic                            i_tick,

  // Peers with a usable link, and the tick of the loss timers
  input  logic [DEVICES-1:0]              i_linked,
  input  logic                            i_loss_tick,

  // Messages other than Sync taken from a peer, and credits sent to it
  input  logic                            i_taken_valid,
  input  logic [DEV_W-1:0]                i_taken_dev,
  input  logic                            i_credit_valid,
  input  logic [DEV_W-1:0]                i_credit_dev,

  // Sync messages from the receive side
  input  logic                            i_rx_valid,
  input  peer_msg_t                       i_rx,
  output logic                            o_busy,

  // Sync messages to the transmit side
  output logic                            o_tx_valid,
  input  logic                            i_tx_ready,
  output peer_msg_t                       o_tx,

  // Peer state
  output logic [DEVICES-1:0]              o_synced,
  output logic [DEVICES-1:0][EPOCH_W-1:0] o_tx_epoch,
  output logic [DEVICES-1:0][EPOCH_W-1:0] o_rx_epoch,
  output logic                            o_reset_valid,
  output logic [DEV_W-1:0]                o_reset_dev,
  output logic                            o_reset_restart,

  // Device of the next loss pulse, and whether a message of it still waits
  // for pk_egr_sched or the setup destination
  output logic [DEV_W-1:0]                o_lost_dev,
  input  logic                            i_lost_held,

  output logic                            o_sync_done,
  output logic                            o_peer_lost,
  output logic                            o_protocol_error
);

  // ---------------------------------------------------------------------------
  // Sizes and local types
  // ---------------------------------------------------------------------------

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned DEV_AW      = $clog2(DEVICES);

  localparam logic [AGE_W-1:0] AGE_MAX     = '1;
  localparam logic [AGE_W-1:0] HOLD_AGE    = AGE_W'(HOLD_TICKS);
  localparam logic [AGE_W-1:0] GUARD_AGE   = AGE_W'(GUARD_TICKS);
  localparam logic [AGE_W-1:0] RETRY_AGE   = AGE_W'(RETRY_TICKS);
  localparam logic [AGE_W-1:0] LOSS_AGE    = AGE_W'(LOSS_TICKS);
  localparam logic [TAG_W-1:0] TAG_MAX     = '1;

  typedef enum logic [1:0] {
    PEER_OFF     = 2'd0,
    PEER_HOLD    = 2'd1,
    PEER_REQUEST = 2'd2,
    PEER_SYNCED  = 2'd3
  } peer_state_e;

  // ---------------------------------------------------------------------------
  // Peer table
  // ---------------------------------------------------------------------------

  peer_state_e [DEVICES-1:0]       state_r;
  logic [DEVICES-1:0][AGE_W-1:0]   age_r;
  logic [DEVICES-1:0]              guard_r;
  logic [DEVICES-1:0][TAG_W-1:0]   tag_r;
  logic [DEVICES-1:0][EPOCH_W-1:0] tx_epoch_r;
  logic [DEVICES-1:0][EPOCH_W-1:0] rx_epoch_r;
  logic [DEVICES-1:0]              send_r;
  logic [DEVICES-1:0]              synced_r;
  logic [DEVICES-1:0][AGE_W-1:0]   loss_age_r;
  logic [DEVICES-1:0]              lost_pend_r;
  logic [DEVICES-1:0]              used_r;

  peer_state_e [DEVICES-1:0]       state_nxt;
  logic [DEVICES-1:0][AGE_W-1:0]   age_nxt;
  logic [DEVICES-1:0]              guard_nxt;
  logic [DEVICES-1:0][TAG_W-1:0]   tag_nxt;
  logic [DEVICES-1:0][EPOCH_W-1:0] tx_epoch_nxt;
  logic [DEVICES-1:0][EPOCH_W-1:0] rx_epoch_nxt;
  logic [DEVICES-1:0]              send_nxt;
  logic [DEVICES-1:0]              synced_nxt;
  logic [DEVICES-1:0][AGE_W-1:0]   loss_age_nxt;
  logic [DEVICES-1:0]              lost_pend_nxt;
  logic [DEVICES-1:0]              declare;
  logic [DEVICES-1:0]              enabled;
  logic                            sync_reset;
  logic                            lost_fire;
  logic [DEV_AW-1:0]               lost_index_r;

  // The own device takes no part in Sync and counts as synced, which keeps
  // loopback traffic running with epoch 0 both ways.
  always_comb begin
    for (int unsigned d = 0; d < DEVICES; d++) begin
      enabled[d] = i_peer_enable[d] && (DEV_W'(d) != i_dev_id);
    end
  end

  // ---------------------------------------------------------------------------
  // Message decision
  // ---------------------------------------------------------------------------

  logic               in_valid_r;
  peer_msg_t          in_r;
  logic [DEV_AW-1:0]  in_peer;
  logic               in_known;
  peer_state_e        in_state;
  logic [EPOCH_W-1:0] in_tx;
  logic [EPOCH_W-1:0] in_rx;
  logic [EPOCH_W-1:0] ack_stamp;
  logic [EPOCH_W-1:0] ack_accept;
  logic               in_clean;
  logic               ack_clean;
  logic               full_sync;
  logic               late_retry;
  logic               take_ack;
  logic               dec_error;
  logic               dec_write;
  logic [EPOCH_W-1:0] dec_tx;
  logic [EPOCH_W-1:0] dec_rx;
  logic               ack_push;
  peer_msg_t          ack_msg;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_rx_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rx_valid) begin
      in_r <= i_rx;
    end
  end

  assign o_busy     = in_valid_r;
  assign in_peer    = in_r.peer[DEV_AW-1:0];
  assign in_known   = ({1'b0, in_r.peer} < (DEV_W + 1)'(DEVICES)) && (in_r.peer != i_dev_id);
  assign in_state   = state_r[in_peer];
  assign in_tx      = tx_epoch_r[in_peer];
  assign in_rx      = rx_epoch_r[in_peer];
  assign ack_stamp  = in_r.msg.arg[EPOCH_W-1:0];
  assign ack_accept = in_r.msg.arg[2*EPOCH_W-1:EPOCH_W];
  assign in_clean   = in_r.msg.arg[SYNC_ARG_CLEAN];

  // Crossed requests go to the lower id, which answers with a full sync
  always_comb begin
    full_sync  = 1'b0;
    late_retry = 1'b0;
    take_ack   = 1'b0;
    dec_error  = 1'b0;
    if (in_valid_r) begin
      if (!in_known) begin
        dec_error = 1'b1;
      end else if (enabled[in_peer]) begin
        if (in_r.msg.msg_type == MSG_SYNC_REQ) begin
          if (in_state == PEER_REQUEST) begin
            full_sync = (i_dev_id < in_r.peer);
          end else if (in_state == PEER_SYNCED) begin
            late_retry = guard_r[in_peer];
            full_sync  = !guard_r[in_peer];
          end
        end else if (in_state == PEER_REQUEST) begin
          dec_error = (in_r.msg.tag > tag_r[in_peer]);
          take_ack  = !dec_error;
        end else if (in_state == PEER_SYNCED) begin
          dec_error = (ack_stamp != in_tx) || (ack_accept != in_rx);
        end
      end
    end
  end

  assign dec_write = full_sync || late_retry || take_ack;

  always_comb begin
    dec_tx = in_tx;
    dec_rx = in_rx;
    if (full_sync) begin
      dec_tx = in_tx + 1'b1;
      dec_rx = in_rx + 1'b1;
    end else if (take_ack) begin
      dec_tx = ack_stamp;
      dec_rx = ack_accept;
    end
  end

  // The ack tells the requester to stamp the epoch this device accepts and
  // to accept the epoch this device stamps. Its clean flag describes the
  // traffic state after this decision, which a restart has just cleared.
  assign ack_clean = !used_r[in_peer] || (full_sync && in_clean);

  always_comb begin
    ack_msg              = '0;
    ack_msg.peer         = in_r.peer;
    ack_msg.msg.msg_type = MSG_SYNC_ACK;
    ack_msg.msg.tag      = in_r.msg.tag;
    ack_msg.msg.arg      = 32'({ack_clean, dec_tx, dec_rx});
  end

  // ---------------------------------------------------------------------------
  // Request walker
  // ---------------------------------------------------------------------------

  logic              fifo_ready;
  logic              walk_valid;
  logic              walk_found;
  logic [DEV_AW-1:0] walk_index;
  logic [DEV_AW-1:0] walk_start_r;
  logic              walk_hit;
  logic              walk_fire;
  peer_msg_t         req_msg;
  logic              push;
  peer_msg_t         push_msg;

  pk_find_next #(
    .N        (DEVICES),
    .PIPELINE (1)
  ) u_walk (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (1'b1),
    .i_vec   (send_r),
    .i_start (walk_start_r),
    .o_valid (walk_valid),
    .o_found (walk_found),
    .o_index (walk_index)
  );

  // The search result is a cycle old, so the flag is checked again
  assign walk_hit  = walk_valid && walk_found && send_r[walk_index];
  assign ack_push  = (full_sync || late_retry) && fifo_ready;
  assign walk_fire = walk_hit && fifo_ready && !(full_sync || late_retry);

  always_comb begin
    req_msg              = '0;
    req_msg.peer[DEV_AW-1:0] = walk_index;
    req_msg.msg.msg_type = MSG_SYNC_REQ;
    req_msg.msg.tag      = tag_r[walk_index];
    req_msg.msg.arg[SYNC_ARG_CLEAN] = !used_r[walk_index];
  end

  assign push     = ack_push || walk_fire;
  assign push_msg = ack_push ? ack_msg : req_msg;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_start_r <= '0;
    end else if (walk_fire) begin
      walk_start_r <= walk_index + 1'b1;
    end
  end

  // An ack that finds the queue full is dropped. The requester retries, and
  // the retry is answered as a late retry, so no state is lost.
  logic                   out_valid;
  logic [QUEUE_CNT_W-1:0] out_count;

  pk_fifo #(
    .WIDTH ($bits(peer_msg_t)),
    .DEPTH (QUEUE_DEPTH)
  ) u_out (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (push),
    .o_ready (fifo_ready),
    .i_data  (push_msg),
    .o_valid (out_valid),
    .i_ready (i_tx_ready),
    .o_data  (o_tx),
    .o_count (out_count)
  );

  assign o_tx_valid = i_rst_n && out_valid;

  // ---------------------------------------------------------------------------
  // Peer state update
  // ---------------------------------------------------------------------------

  // Ages count common ticks and saturate. A peer leaves hold-off, retries
  // and ends its guard only once its age has reached the limit, so every
  // timer runs at least its length.
  always_comb begin
    for (int unsigned d = 0; d < DEVICES; d++) begin
      state_nxt[d]    = state_r[d];
      age_nxt[d]      = age_r[d];
      guard_nxt[d]    = guard_r[d];
      tag_nxt[d]      = tag_r[d];
      tx_epoch_nxt[d] = tx_epoch_r[d];
      rx_epoch_nxt[d] = rx_epoch_r[d];
      send_nxt[d]      = send_r[d];
      loss_age_nxt[d]  = '0;
      lost_pend_nxt[d] = lost_pend_r[d];
      declare[d]       = 1'b0;

      case (state_r[d])
        PEER_OFF: begin
          state_nxt[d] = PEER_HOLD;
          age_nxt[d]   = '0;
        end
        // A loss reset still waiting for its pulse keeps the peer in HOLD
        PEER_HOLD: begin
          if ((age_r[d] >= HOLD_AGE) && !lost_pend_r[d]) begin
            state_nxt[d] = PEER_REQUEST;
            tag_nxt[d]   = '0;
            send_nxt[d]  = 1'b1;
            age_nxt[d]   = '0;
          end else if (i_tick && (age_r[d] != AGE_MAX)) begin
            age_nxt[d] = age_r[d] + 1'b1;
          end
        end
        PEER_REQUEST: begin
          if (age_r[d] >= RETRY_AGE) begin
            tag_nxt[d]  = (tag_r[d] == TAG_MAX) ? TAG_MAX : tag_r[d] + 1'b1;
            send_nxt[d] = 1'b1;
            age_nxt[d]  = '0;
          end else if (i_tick && (age_r[d] != AGE_MAX)) begin
            age_nxt[d] = age_r[d] + 1'b1;
          end
        end
        PEER_SYNCED: begin
          if (guard_r[d] && (age_r[d] >= GUARD_AGE)) begin
            guard_nxt[d] = 1'b0;
          end else if (guard_r[d] && i_tick && (age_r[d] != AGE_MAX)) begin
            age_nxt[d] = age_r[d] + 1'b1;
          end

          // Loss: the path of a core reset toward the peer, hold-off first.
          // The epochs stay, so that the next full sync moves off them.
          if (!i_linked[d]) begin
            loss_age_nxt[d] = loss_age_r[d] + AGE_W'(i_loss_tick);
          end
          if (!i_linked[d] && (loss_age_r[d] >= LOSS_AGE)) begin
            declare[d]       = 1'b1;
            state_nxt[d]     = PEER_HOLD;
            age_nxt[d]       = '0;
            guard_nxt[d]     = 1'b0;
            loss_age_nxt[d]  = '0;
            lost_pend_nxt[d] = 1'b1;
          end
        end
        default: begin
        end
      endcase

      if (walk_fire && (walk_index == DEV_AW'(d))) begin
        send_nxt[d] = 1'b0;
      end

      if (lost_fire && (lost_index_r == DEV_AW'(d))) begin
        lost_pend_nxt[d] = 1'b0;
      end

      // A Sync message of the peer decided in the same cycle wins, because
      // it shows that the peer reaches this device
      if (dec_write && (in_peer == DEV_AW'(d))) begin
        declare[d]       = 1'b0;
        state_nxt[d]     = PEER_SYNCED;
        tx_epoch_nxt[d]  = dec_tx;
        rx_epoch_nxt[d]  = dec_rx;
        guard_nxt[d]     = 1'b1;
        age_nxt[d]       = '0;
        send_nxt[d]      = 1'b0;
        loss_age_nxt[d]  = '0;
        lost_pend_nxt[d] = 1'b0;
      end

      if (!enabled[d]) begin
        state_nxt[d]    = PEER_OFF;
        age_nxt[d]      = '0;
        guard_nxt[d]    = 1'b0;
        tag_nxt[d]      = '0;
        tx_epoch_nxt[d] = '0;
        rx_epoch_nxt[d] = '0;
        send_nxt[d]     = 1'b0;
        loss_age_nxt[d] = '0;
        declare[d]      = 1'b0;
        lost_pend_nxt[d] = 1'b0;
      end

      synced_nxt[d] = (state_nxt[d] == PEER_SYNCED) || (DEV_W'(d) == i_dev_id);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned d = 0; d < DEVICES; d++) begin
        state_r[d] <= PEER_OFF;
      end
      age_r      <= '0;
      guard_r    <= '0;
      tag_r      <= '0;
      tx_epoch_r <= '0;
      rx_epoch_r <= '0;
      send_r     <= '0;
      synced_r   <= '0;
      loss_age_r  <= '0;
      lost_pend_r <= '0;
    end else begin
      state_r    <= state_nxt;
      age_r      <= age_nxt;
      guard_r    <= guard_nxt;
      tag_r      <= tag_nxt;
      tx_epoch_r <= tx_epoch_nxt;
      rx_epoch_r <= rx_epoch_nxt;
      send_r     <= send_nxt;
      synced_r   <= synced_nxt;
      loss_age_r  <= loss_age_nxt;
      lost_pend_r <= lost_pend_nxt;
    end
  end

  assign o_synced   = synced_r;
  assign o_tx_epoch = tx_epoch_r;
  assign o_rx_epoch = rx_epoch_r;

  // ---------------------------------------------------------------------------
  // Traffic state in use
  // ---------------------------------------------------------------------------

  // A peer's flag is set once the packet index toward it or the reorder
  // streams from it may have left their reset value, which needs a credit
  // taken from it or sent to it in a session. It is cleared by core reset
  // and by a restart, and kept by a declaration and by a disable, which
  // leave that state in place. A restart in the cycle of a credit wins,
  // because the credit still carries the old epoch.
  logic [DEVICES-1:0] used_nxt;
  logic               restart;

  assign restart = sync_reset && in_clean;

  always_comb begin
    for (int unsigned d = 0; d < DEVICES; d++) begin
      used_nxt[d] = used_r[d];
      if (synced_r[d] && ((i_taken_valid && (i_taken_dev == DEV_W'(d))) ||
                          (i_credit_valid && (i_credit_dev == DEV_W'(d))))) begin
        used_nxt[d] = 1'b1;
      end
      if (restart && (in_peer == DEV_AW'(d))) begin
        used_nxt[d] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
    end else begin
      used_r <= used_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Peer reset and statistics
  // ---------------------------------------------------------------------------

  // Taking an ack restarts the traffic state toward the answerer as well,
  // which matters when software disabled and enabled the peer again.
  // Declarations wait in lost_pend_r for a cycle without a Sync reset and
  // leave one per cycle, because every receiver of the pulse keeps its own
  // set of devices to reset. A pointer visits one device per cycle, so all
  // peers lost at once are reset within DEVICES cycles plus the waits below.
  //
  // A pulse also waits while a message of its device, taken before the
  // declaration, is still queued for pk_egr_sched or the setup destination.
  // Those units count everything that reaches them after the pulse as the
  // device's next session.
  assign sync_reset = full_sync || take_ack;
  assign lost_fire  = lost_pend_r[lost_index_r] && enabled[lost_index_r] && !sync_reset &&
                      !i_lost_held;
  assign o_lost_dev = DEV_W'(lost_index_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_reset_valid    <= 1'b0;
      o_reset_restart  <= 1'b0;
      o_sync_done      <= 1'b0;
      o_peer_lost      <= 1'b0;
      o_protocol_error <= 1'b0;
      lost_index_r     <= '0;
    end else begin
      o_reset_valid    <= sync_reset || lost_fire;
      o_reset_restart  <= restart;
      o_sync_done      <= sync_reset;
      o_peer_lost      <= lost_fire;
      o_protocol_error <= dec_error;
      if (lost_fire || !lost_pend_r[lost_index_r]) begin
        lost_index_r <= lost_index_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_reset_dev <= sync_reset ? in_r.peer : DEV_W'(lost_index_r);
  end

  // verilator lint_off UNUSEDSIGNAL
  // Enables above the build's device count have no peer, and queue room is
  // taken from the ready output
  logic unused;
  assign unused = ^{i_peer_enable, in_r.msg, out_count};
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Peers that have been in a session since core reset or their enable
  logic [DEVICES-1:0] session_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      session_seen_r <= '0;
    end else begin
      for (int unsigned d = 0; d < DEVICES; d++) begin
        if (!enabled[d]) begin
          session_seen_r[d] <= 1'b0;
        end else if (state_r[d] == PEER_SYNCED) begin
          session_seen_r[d] <= 1'b1;
        end
      end
    end
  end

  a_one_message :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_rx_valid && in_valid_r))
  else $error("pk_ctl_sync: message taken while the previous one is decided");

  a_sync_type :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_valid_r |-> ((in_r.msg.msg_type == MSG_SYNC_REQ) || (in_r.msg.msg_type == MSG_SYNC_ACK)))
  else $error("pk_ctl_sync: message other than Sync");

  a_tx_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_tx_valid && !i_tx_ready) |=> (o_tx_valid && $stable(o_tx)))
  else $error("pk_ctl_sync: Sync message changed while stalled");

  a_restart_clears_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_reset_valid && o_reset_restart) |-> !used_r[o_reset_dev[DEV_AW-1:0]])
  else $error("pk_ctl_sync: traffic state marked in use after a restart");

  a_loss_continues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_peer_lost |-> !o_reset_restart)
  else $error("pk_ctl_sync: peer-loss declaration restarts the packet indexes");

  a_restart_is_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reset_restart |-> o_reset_valid)
  else $error("pk_ctl_sync: restart flag without a peer reset");

  a_reset_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_reset_valid |-> enabled[o_reset_dev[DEV_AW-1:0]])
  else $error("pk_ctl_sync: peer reset for a peer that takes no part");

  for (genvar d = 0; d < DEVICES; d++) begin : g_peer_checks
    a_synced_enabled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_synced[d] |-> ((state_r[d] == PEER_SYNCED) || (DEV_W'(unsigned'(d)) == $past(i_dev_id))))
    else $error("pk_ctl_sync: peer reported synced outside a session");

    a_epochs_reset :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!session_seen_r[d] && (state_r[d] != PEER_SYNCED)) |-> ((tx_epoch_r[d] == '0) && (rx_epoch_r[d] == '0)))
    else $error("pk_ctl_sync: epochs set before the first session since reset or enable");

    a_epochs_change :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((tx_epoch_nxt[d] != tx_epoch_r[d]) || (rx_epoch_nxt[d] != rx_epoch_r[d]))
      |-> ((dec_write && (in_peer == DEV_AW'(unsigned'(d)))) || !enabled[d]))
    else $error("pk_ctl_sync: epochs changed other than by a Sync decision or a disable");

    a_declare_synced :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      declare[d] |-> ((state_r[d] == PEER_SYNCED) && enabled[d] && !i_linked[d]))
    else $error("pk_ctl_sync: peer declared lost outside a session or with a link");

    a_lost_pending_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lost_pend_r[d] |-> (state_r[d] != PEER_SYNCED) || !enabled[d])
    else $error("pk_ctl_sync: loss reset still pending in a new session");

    a_send_in_request :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      send_r[d] |-> (state_r[d] == PEER_REQUEST))
    else $error("pk_ctl_sync: request pending outside the request state");
  end
`endif

endmodule
