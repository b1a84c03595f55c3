// =============================================================================
// pk_ctl_dst.sv : guaranteed-flow setup, destination side
// =============================================================================

module pk_ctl_dst
  import pk_pkg::*;
#(
  parameter  build_t      BUILD      = BUILD_DEFAULT,
  parameter  int unsigned TOMB_TICKS = 5,
  parameter  int unsigned AGE_W      = 4,
  localparam int unsigned DEVICES    = BUILD.devices,
  localparam int unsigned ENTRIES    = BUILD.rsv_flows
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic             i_guard_tick,

  // Setup and Release from the receive side, issued only while there is room
  input  logic             i_rx_valid,
  output logic             o_rx_ready,
  input  peer_msg_t        i_rx,

  // Peer resets, and whether a message of a device still waits here
  input  logic             i_reset_valid,
  input  logic [DEV_W-1:0] i_reset_dev,
  input  logic [DEV_W-1:0] i_held_dev,
  output logic             o_held,

  // Answers to the transmit side
  output logic             o_tx_valid,
  input  logic             i_tx_ready,
  output peer_msg_t        o_tx,

  // Rate in pk_egr_sched
  output logic             o_rate_rsv_valid,
  output rsv_req_t         o_rate_rsv,
  input  logic             i_rate_rsv_rsp_valid,
  input  rsv_rsp_t         i_rate_rsv_rsp
);

  // ---------------------------------------------------------------------------
  // Sizes and local types
  // ---------------------------------------------------------------------------

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned DEV_AW      = $clog2(DEVICES);
  localparam int unsigned ENTRY_AW    = $clog2(ENTRIES);
  localparam int unsigned RATE_W      = 16;
  localparam int unsigned MIN_W       = PAGE_W + 1;

  localparam logic [AGE_W-1:0] AGE_MAX  = '1;
  localparam logic [AGE_W-1:0] TOMB_AGE = AGE_W'(TOMB_TICKS);

  // A DRAIN entry belonged to a peer that was reset. It matches nothing and
  // keeps its index, which is the pk_egr_sched flow number, out of use for
  // one guard time while pk_egr_sched clears that peer's flows.
  typedef enum logic [1:0] {
    ENTRY_FREE  = 2'd0,
    ENTRY_HELD  = 2'd1,
    ENTRY_TOMB  = 2'd2,
    ENTRY_DRAIN = 2'd3
  } entry_state_e;

  // LOOK holds the registered lookup of the request at the queue head
  typedef enum logic [1:0] {
    ENG_IDLE = 2'd0,
    ENG_LOOK = 2'd1,
    ENG_WAIT = 2'd2
  } eng_state_e;

  // ---------------------------------------------------------------------------
  // Request queue
  // ---------------------------------------------------------------------------

  // The queue is a shift register, so that its entries can be searched for
  // a device before its loss pulse leaves
  logic                               rx_in_ready;
  logic                               rx_valid;
  peer_msg_t                          rx;
  logic                               rx_pop;
  peer_msg_t [QUEUE_DEPTH-1:0]        rx_slots;
  logic      [QUEUE_DEPTH-1:0]        rx_full;

  pk_shift_fifo #(
    .T     (peer_msg_t),
    .DEPTH (QUEUE_DEPTH)
  ) u_rx (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (i_rx_valid && rx_in_ready),
    .o_ready (rx_in_ready),
    .i_data  (i_rx),
    .o_valid (rx_valid),
    .i_ready (rx_pop),
    .o_data  (rx),
    .o_slots (rx_slots),
    .o_full  (rx_full)
  );

  assign o_rx_ready = i_rst_n && rx_in_ready;

  // ---------------------------------------------------------------------------
  // Entry table and lookup
  // ---------------------------------------------------------------------------

  entry_state_e [ENTRIES-1:0]    state_r;
  logic [ENTRIES-1:0][DEV_W-1:0] src_r;
  logic [ENTRIES-1:0][TAG_W-1:0] tag_r;
  logic [ENTRIES-1:0][AGE_W-1:0] age_r;
  logic [DEVICES-1:0]            clean_pend_r;

  logic [ENTRIES-1:0]  match;
  logic                hit;
  logic [ENTRY_AW-1:0] hit_idx;
  entry_state_e        hit_state;
  logic                free_any;
  logic [ENTRY_AW-1:0] free_idx;

  always_comb begin
    hit_idx  = '0;
    free_idx = '0;
    for (int e = int'(ENTRIES) - 1; e >= 0; e--) begin
      match[e] = ((state_r[e] == ENTRY_HELD) || (state_r[e] == ENTRY_TOMB))
              && (src_r[e] == rx.peer) && (tag_r[e] == rx.msg.tag);
      if (match[e]) begin
        hit_idx = ENTRY_AW'(unsigned'(e));
      end
      if (state_r[e] == ENTRY_FREE) begin
        free_idx = ENTRY_AW'(unsigned'(e));
      end
    end
  end

  assign hit       = |match;
  assign hit_state = state_r[hit_idx];

  always_comb begin
    free_any = 1'b0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (state_r[e] == ENTRY_FREE) begin
        free_any = 1'b1;
      end
    end
  end

  // Only the engine claims entries, and the timers only free them, so a
  // lookup held for one cycle stays valid. A tombstone that expires
  // meanwhile is still taken as one, which makes it last longer.
  logic                look_hit_r;
  logic [ENTRY_AW-1:0] look_hit_idx_r;
  entry_state_e        look_hit_state_r;
  logic                look_free_any_r;
  logic [ENTRY_AW-1:0] look_free_idx_r;

  always_ff @(posedge i_clk) begin
    look_hit_r       <= hit;
    look_hit_idx_r   <= hit_idx;
    look_hit_state_r <= hit_state;
    look_free_any_r  <= free_any;
    look_free_idx_r  <= free_idx;
  end

  // ---------------------------------------------------------------------------
  // Engine
  // ---------------------------------------------------------------------------

  eng_state_e          eng_state_r;
  eng_state_e          eng_nxt;
  logic [ENTRY_AW-1:0] eng_entry_r;
  logic                eng_setup_r;
  peer_msg_t           eng_msg_r;

  logic             clean_any_r;
  logic [DEV_W-1:0] clean_pick_r;
  logic [DEV_W-1:0] clean_first;
  logic             clean_fire;
  logic             cancel;

  logic      rate_issue;
  rsv_req_t  rate_req;
  logic      answer;
  msg_type_e answer_type;
  peer_msg_t answer_to;

  logic                entry_wr;
  logic [ENTRY_AW-1:0] entry_wr_idx;
  entry_state_e        entry_wr_state;
  logic                entry_wr_key;
  peer_msg_t           entry_wr_msg;

  always_comb begin
    clean_first = '0;
    for (int d = int'(DEVICES) - 1; d >= 0; d--) begin
      if (clean_pend_r[d]) begin
        clean_first = DEV_W'(unsigned'(d));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clean_any_r <= 1'b0;
    end else begin
      clean_any_r <= |clean_pend_r;
    end
  end

  always_ff @(posedge i_clk) begin
    clean_pick_r <= clean_first;
  end

  // A request whose peer was reset while it waited for pk_egr_sched gets no
  // answer, and its entry drains. No clean is pending when a request is
  // looked up, so only a reset after the lookup cancels, and pk_egr_sched
  // releases exactly those flows itself.
  assign cancel = clean_pend_r[eng_msg_r.peer[DEV_AW-1:0]] ||
                  (i_reset_valid && (i_reset_dev == eng_msg_r.peer));

  always_comb begin
    eng_nxt        = eng_state_r;
    rx_pop         = 1'b0;
    clean_fire     = 1'b0;
    rate_issue     = 1'b0;
    rate_req       = '0;
    answer         = 1'b0;
    answer_type    = MSG_ACCEPT;
    answer_to      = rx;
    entry_wr       = 1'b0;
    entry_wr_idx   = look_hit_idx_r;
    entry_wr_state = ENTRY_TOMB;
    entry_wr_key   = 1'b0;
    entry_wr_msg   = rx;

    case (eng_state_r)
      ENG_WAIT: begin
        answer_to    = eng_msg_r;
        entry_wr_idx = eng_entry_r;
        entry_wr_msg = eng_msg_r;
        if (i_rate_rsv_rsp_valid) begin
          eng_nxt = ENG_IDLE;
          if (eng_setup_r) begin
            entry_wr       = i_rate_rsv_rsp.granted;
            entry_wr_key   = 1'b1;
            entry_wr_state = cancel ? ENTRY_DRAIN : ENTRY_HELD;
            answer         = !cancel;
            answer_type    = i_rate_rsv_rsp.granted ? MSG_ACCEPT : MSG_REFUSE;
          end else begin
            entry_wr       = 1'b1;
            entry_wr_state = cancel ? ENTRY_DRAIN : ENTRY_TOMB;
            answer         = !cancel;
            answer_type    = MSG_RELEASE_ACK;
          end
        end
      end

      // Cleans go first, also those of a reset in this cycle, so that a
      // message looked up after a reset never meets the peer's old entries
      ENG_IDLE: begin
        if (clean_any_r && clean_pend_r[clean_pick_r[DEV_AW-1:0]]) begin
          clean_fire = 1'b1;
        end else if (rx_valid && !i_reset_valid && !(|clean_pend_r)) begin
          eng_nxt = ENG_LOOK;
        end
      end

      // A message of a peer reset in this cycle came before the reset and
      // is dropped
      ENG_LOOK: begin
        rx_pop  = 1'b1;
        eng_nxt = ENG_IDLE;
        if (i_reset_valid && (i_reset_dev == rx.peer)) begin
          answer = 1'b0;
        end else if (rx.msg.msg_type == MSG_SETUP) begin
          if (look_hit_r) begin
            answer      = 1'b1;
            answer_type = (look_hit_state_r == ENTRY_HELD) ? MSG_ACCEPT : MSG_REFUSE;
          end else if (look_free_any_r) begin
            rate_issue         = 1'b1;
            rate_req.flow[ENTRY_AW-1:0] = look_free_idx_r;
            rate_req.voq       = VOQ_W'({rx.msg.port, rx.msg.tc});
            rate_req.peer      = rx.peer;
            rate_req.rate      = rx.msg.arg[RATE_W-1:0];
            rate_req.min_pages = rx.msg.arg[RATE_W+:MIN_W];
            eng_nxt            = ENG_WAIT;
          end else begin
            answer      = 1'b1;
            answer_type = MSG_REFUSE;
          end
        end else begin
          answer      = 1'b1;
          answer_type = MSG_RELEASE_ACK;
          if (look_hit_r && (look_hit_state_r == ENTRY_HELD)) begin
            answer               = 1'b0;
            rate_issue           = 1'b1;
            rate_req.release_flow = 1'b1;
            rate_req.flow[ENTRY_AW-1:0] = look_hit_idx_r;
            rate_req.peer        = rx.peer;
            eng_nxt              = ENG_WAIT;
          end else if (look_hit_r) begin
            entry_wr = 1'b1;
          end else if (look_free_any_r) begin
            entry_wr     = 1'b1;
            entry_wr_idx = look_free_idx_r;
            entry_wr_key = 1'b1;
          end else begin
            answer = 1'b0;
          end
        end
      end

      default: begin
        eng_nxt = ENG_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eng_state_r <= ENG_IDLE;
    end else begin
      eng_state_r <= eng_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rate_issue) begin
      eng_entry_r <= rate_req.flow[ENTRY_AW-1:0];
      eng_setup_r <= !rate_req.release_flow;
      eng_msg_r   <= rx;
    end
  end

  // A message of the device still queued or waiting for pk_egr_sched
  always_comb begin
    o_held = (eng_state_r == ENG_WAIT) && (eng_msg_r.peer == i_held_dev);
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      if (rx_full[i] && (rx_slots[i].peer == i_held_dev)) begin
        o_held = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Table update
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        state_r[e] <= ENTRY_FREE;
      end
      src_r        <= '0;
      tag_r        <= '0;
      age_r        <= '0;
      clean_pend_r <= '0;
    end else begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if ((state_r[e] == ENTRY_TOMB) || (state_r[e] == ENTRY_DRAIN)) begin
          if (age_r[e] >= TOMB_AGE) begin
            state_r[e] <= ENTRY_FREE;
          end else if (i_guard_tick && (age_r[e] != AGE_MAX)) begin
            age_r[e] <= age_r[e] + 1'b1;
          end
        end
        if (clean_fire && (src_r[e] == clean_pick_r)
            && ((state_r[e] == ENTRY_HELD) || (state_r[e] == ENTRY_TOMB))) begin
          state_r[e] <= ENTRY_DRAIN;
          age_r[e]   <= '0;
        end
      end

      if (entry_wr) begin
        state_r[entry_wr_idx] <= entry_wr_state;
        age_r[entry_wr_idx]   <= '0;
        if (entry_wr_key) begin
          src_r[entry_wr_idx] <= entry_wr_msg.peer;
          tag_r[entry_wr_idx] <= entry_wr_msg.msg.tag;
        end
      end

      if (clean_fire) begin
        clean_pend_r[clean_pick_r[DEV_AW-1:0]] <= 1'b0;
      end
      if (i_reset_valid && ({1'b0, i_reset_dev} < (DEV_W + 1)'(DEVICES))) begin
        clean_pend_r[i_reset_dev[DEV_AW-1:0]] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Requests and answers
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rate_rsv_valid <= 1'b0;
    end else begin
      o_rate_rsv_valid <= rate_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rate_issue) begin
      o_rate_rsv <= rate_req;
    end
  end

  // An answer that finds the queue full is dropped, like a lost message.
  // The source repeats its request, so the receive side never waits for
  // the transmit side.
  peer_msg_t              answer_msg;
  logic                   tx_in_ready;
  logic                   tx_out_valid;
  logic [QUEUE_CNT_W-1:0] tx_count;

  always_comb begin
    answer_msg              = '0;
    answer_msg.peer         = answer_to.peer;
    answer_msg.msg.msg_type = answer_type;
    answer_msg.msg.port     = answer_to.msg.port;
    answer_msg.msg.tc       = answer_to.msg.tc;
    answer_msg.msg.tag      = answer_to.msg.tag;
  end

  pk_fifo #(
    .WIDTH ($bits(peer_msg_t)),
    .DEPTH (QUEUE_DEPTH)
  ) u_tx (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (answer && tx_in_ready),
    .o_ready (tx_in_ready),
    .i_data  (answer_msg),
    .o_valid (tx_out_valid),
    .i_ready (i_tx_ready),
    .o_data  (o_tx),
    .o_count (tx_count)
  );

  assign o_tx_valid = i_rst_n && tx_out_valid;

  // verilator lint_off UNUSEDSIGNAL
  // Queue room is taken from the ready outputs
  logic unused;
  assign unused = ^tx_count;
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic rate_outstanding_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rate_outstanding_r <= 1'b0;
    end else if (o_rate_rsv_valid) begin
      rate_outstanding_r <= 1'b1;
    end else if (i_rate_rsv_rsp_valid) begin
      rate_outstanding_r <= 1'b0;
    end
  end

  a_rx_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rx_valid |-> rx_in_ready)
  else $error("pk_ctl_dst: request issued without room");

  a_rx_type :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rx_valid |-> ((rx.msg.msg_type == MSG_SETUP) || (rx.msg.msg_type == MSG_RELEASE)))
  else $error("pk_ctl_dst: message other than Setup or Release");

  a_one_rate_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rate_rsv_valid |-> !rate_outstanding_r)
  else $error("pk_ctl_dst: second rate request before the answer");

  a_rate_answer_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rate_rsv_rsp_valid |-> (eng_state_r == ENG_WAIT))
  else $error("pk_ctl_dst: rate answer without a request");

  a_rate_answer_flow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rate_rsv_rsp_valid |-> (i_rate_rsv_rsp.flow[ENTRY_AW-1:0] == eng_entry_r))
  else $error("pk_ctl_dst: rate answer for another entry");

  a_one_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rx_valid |-> $onehot0(match))
  else $error("pk_ctl_dst: two entries for one source and tag");

  a_tx_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_tx_valid && !i_tx_ready) |=> (o_tx_valid && $stable(o_tx)))
  else $error("pk_ctl_dst: answer changed while stalled");
`endif

endmodule
