// =============================================================================
// pk_ctl_src.sv : guaranteed-flow setup, source side
// =============================================================================

module pk_ctl_src
  import pk_pkg::*;
#(
  parameter  build_t      BUILD         = BUILD_DEFAULT,
  parameter  int unsigned QUIET_TICKS   = 9,
  parameter  int unsigned TIMEOUT_TICKS = 5,
  parameter  int unsigned AGE_W         = 4,
  localparam int unsigned DEVICES       = BUILD.devices,
  localparam int unsigned FLOWS         = BUILD.rsv_flows,
  localparam int unsigned TAGS          = 2 * FLOWS
) (
  input  logic               i_clk,
  input  logic               i_rst_n,
  input  logic [DEVICES-1:0] i_synced,
  input  logic               i_guard_tick,
  input  logic               i_setup_tick,

  // Software requests and teardowns
  input  logic               i_cmd_valid,
  input  rsv_req_t           i_cmd,
  input  logic [PORT_W-1:0]  i_cmd_port,

  // Answers from the receive side, issued only while there is room
  input  logic               i_rx_valid,
  output logic               o_rx_ready,
  input  peer_msg_t          i_rx,

  // Peer resets
  input  logic               i_reset_valid,
  input  logic [DEV_W-1:0]   i_reset_dev,

  // Setup and Release to the transmit side
  output logic               o_tx_valid,
  input  logic               i_tx_ready,
  output peer_msg_t          o_tx,

  // Buffer minimum in pk_ing_rx
  output logic               o_buf_rsv_valid,
  output rsv_req_t           o_buf_rsv,
  input  logic               i_buf_rsv_rsp_valid,
  input  rsv_rsp_t           i_buf_rsv_rsp,

  // Reserved VOQs and results
  output logic               o_voq_rsv_valid,
  output voq_rsv_t           o_voq_rsv,
  output logic               o_setup_rsp_valid,
  output rsv_rsp_t           o_setup_rsp,

  output logic               o_refused,
  output logic               o_timeout,
  output logic               o_protocol_error
);

  // ---------------------------------------------------------------------------
  // Sizes and local types
  // ---------------------------------------------------------------------------

  // Software request with the egress port that Setup names
  typedef struct packed {
    rsv_req_t          req;
    logic [PORT_W-1:0] port;
  } cmd_entry_t;

  localparam int unsigned CMD_DEPTH   = 2;
  localparam int unsigned CMD_CNT_W   = $clog2(CMD_DEPTH + 1);
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned DEV_AW      = $clog2(DEVICES);
  localparam int unsigned FLOW_AW     = $clog2(FLOWS);
  localparam int unsigned TAG_AW      = $clog2(TAGS);

  localparam logic [AGE_W-1:0] AGE_MAX     = '1;
  localparam logic [AGE_W-1:0] QUIET_AGE   = AGE_W'(QUIET_TICKS);
  localparam logic [AGE_W-1:0] TIMEOUT_AGE = AGE_W'(TIMEOUT_TICKS);

  typedef enum logic [2:0] {
    TAG_FREE      = 3'd0,
    TAG_WAIT      = 3'd1,
    TAG_ACTIVE    = 3'd2,
    TAG_RELEASING = 3'd3,
    TAG_QUIET     = 3'd4
  } tag_state_e;

  // BUSY waits for the buffer minimum, FREEING for its release
  typedef enum logic [1:0] {
    FLOW_IDLE    = 2'd0,
    FLOW_BUSY    = 2'd1,
    FLOW_LIVE    = 2'd2,
    FLOW_FREEING = 2'd3
  } flow_state_e;

  typedef enum logic [1:0] {
    ENG_IDLE    = 2'd0,
    ENG_RESERVE = 2'd1,
    ENG_RELEASE = 2'd2
  } eng_state_e;

  typedef enum logic [2:0] {
    TAG_OP_NONE     = 3'd0,
    TAG_OP_OPEN     = 3'd1,
    TAG_OP_ACTIVATE = 3'd2,
    TAG_OP_CLOSE    = 3'd3,
    TAG_OP_QUIET    = 3'd4
  } tag_op_e;

  typedef enum logic [2:0] {
    FLOW_OP_NONE   = 3'd0,
    FLOW_OP_LOAD   = 3'd1,
    FLOW_OP_LIVE   = 3'd2,
    FLOW_OP_ACCEPT = 3'd3,
    FLOW_OP_CLOSE  = 3'd4,
    FLOW_OP_SERVE  = 3'd5,
    FLOW_OP_IDLE   = 3'd6
  } flow_op_e;

  // What a flow asks of the destination and of pk_ing_rx, apart from the
  // VOQ and the peer, which are compared over all flows at once
  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [15:0]       rate;
    logic [PAGE_W:0]   min_pages;
  } flow_req_t;

  // ---------------------------------------------------------------------------
  // Input queues
  // ---------------------------------------------------------------------------

  logic                   cmd_in_ready;
  logic                   cmd_valid;
  rsv_req_t               cmd;
  logic [PORT_W-1:0]      cmd_port;
  logic                   cmd_pop;
  logic [CMD_CNT_W-1:0]   cmd_count;
  logic                   rx_in_ready;
  logic                   rx_valid;
  peer_msg_t              rx;
  logic                   rx_pop;
  logic [QUEUE_CNT_W-1:0] rx_count;

  pk_fifo #(
    .WIDTH ($bits(cmd_entry_t)),
    .DEPTH (CMD_DEPTH)
  ) u_cmd (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (i_cmd_valid),
    .o_ready (cmd_in_ready),
    .i_data  ({i_cmd, i_cmd_port}),
    .o_valid (cmd_valid),
    .i_ready (cmd_pop),
    .o_data  ({cmd, cmd_port}),
    .o_count (cmd_count)
  );

  pk_fifo #(
    .WIDTH ($bits(peer_msg_t)),
    .DEPTH (QUEUE_DEPTH)
  ) u_rx (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (i_rx_valid),
    .o_ready (rx_in_ready),
    .i_data  (i_rx),
    .o_valid (rx_valid),
    .i_ready (rx_pop),
    .o_data  (rx),
    .o_count (rx_count)
  );

  assign o_rx_ready = i_rst_n && rx_in_ready;

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------

  tag_state_e [TAGS-1:0]        tag_state_r;
  logic [TAGS-1:0][AGE_W-1:0]   tag_age_r;
  logic [TAGS-1:0]              tag_send_r;
  logic [TAGS-1:0][FLOW_AW-1:0] tag_flow_r;
  logic [TAGS-1:0][DEV_W-1:0]   tag_peer_r;

  flow_state_e [FLOWS-1:0]      flow_state_r;
  logic [FLOWS-1:0][TAG_AW-1:0] flow_tag_r;
  logic [FLOWS-1:0]             flow_active_r;
  logic [FLOWS-1:0]             flow_marked_r;
  logic [FLOWS-1:0]             flow_report_r;
  logic [FLOWS-1:0]             flow_granted_r;
  logic [FLOWS-1:0][VOQ_W-1:0]  flow_voq_r;
  logic [FLOWS-1:0][DEV_W-1:0]  flow_peer_r;

  // Width of the request word in RAM, and of its copy without the port
  localparam int unsigned REQ_W     = $bits(flow_req_t);
  localparam int unsigned RELEASE_W = REQ_W - PORT_W;

  logic [RELEASE_W-1:0] release_word;

  logic [DEVICES-1:0] clean_pend_r;

  // ---------------------------------------------------------------------------
  // Finders
  // ---------------------------------------------------------------------------

  // Each finder registers the lowest candidate. The engine checks the
  // candidate again before it acts, because the tables move on meanwhile.
  logic [TAGS-1:0]    free_vec;
  logic [TAGS-1:0]    timeout_vec;
  logic [FLOWS-1:0]   work_vec;
  logic               free_any_r;
  logic [TAG_AW-1:0]  free_pick_r;
  logic               timeout_any_r;
  logic [TAG_AW-1:0]  timeout_pick_r;
  logic               work_any_r;
  logic [FLOW_AW-1:0] work_pick_r;
  logic               work_any2_r;
  logic [FLOW_AW-1:0] work_pick2_r;
  logic               clean_any_r;
  logic [DEV_W-1:0]   clean_pick_r;
  logic [TAG_AW-1:0]  free_first;
  logic [TAG_AW-1:0]  timeout_first;
  logic [FLOW_AW-1:0] work_first;
  logic [DEV_W-1:0]   clean_first;

  always_comb begin
    for (int unsigned t = 0; t < TAGS; t++) begin
      free_vec[t]    = (tag_state_r[t] == TAG_FREE);
      timeout_vec[t] = (tag_state_r[t] == TAG_WAIT) && (tag_age_r[t] >= TIMEOUT_AGE);
    end
    for (int unsigned f = 0; f < FLOWS; f++) begin
      work_vec[f] = (flow_state_r[f] == FLOW_FREEING) || flow_report_r[f]
                 || (flow_active_r[f] != flow_marked_r[f]);
    end

    free_first    = '0;
    timeout_first = '0;
    for (int t = int'(TAGS) - 1; t >= 0; t--) begin
      if (free_vec[t]) begin
        free_first = TAG_AW'(unsigned'(t));
      end
      if (timeout_vec[t]) begin
        timeout_first = TAG_AW'(unsigned'(t));
      end
    end
    work_first = '0;
    for (int f = int'(FLOWS) - 1; f >= 0; f--) begin
      if (work_vec[f]) begin
        work_first = FLOW_AW'(unsigned'(f));
      end
    end
    clean_first = '0;
    for (int d = int'(DEVICES) - 1; d >= 0; d--) begin
      if (clean_pend_r[d]) begin
        clean_first = DEV_W'(unsigned'(d));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_any_r    <= 1'b0;
      timeout_any_r <= 1'b0;
      work_any_r    <= 1'b0;
      clean_any_r   <= 1'b0;
    end else begin
      free_any_r    <= |free_vec;
      timeout_any_r <= |timeout_vec;
      work_any_r    <= |work_vec;
      work_any2_r   <= work_any_r;
      clean_any_r   <= |clean_pend_r;
    end
  end

  always_ff @(posedge i_clk) begin
    free_pick_r    <= free_first;
    timeout_pick_r <= timeout_first;
    work_pick_r    <= work_first;
    work_pick2_r   <= work_pick_r;
    clean_pick_r   <= clean_first;
  end

  // ---------------------------------------------------------------------------
  // Engine decision
  // ---------------------------------------------------------------------------

  eng_state_e         eng_state_r;
  eng_state_e         eng_nxt;
  logic [FLOW_AW-1:0] eng_flow_r;
  logic [TAG_AW-1:0]  eng_tag_r;
  logic [DEV_W-1:0]   eng_peer_r;

  tag_op_e            tag_op;
  logic [TAG_AW-1:0]  tag_op_idx;
  flow_op_e           flow_op;
  logic [FLOW_AW-1:0] flow_op_idx;
  logic               clean_fire;

  logic     buf_issue;
  rsv_req_t buf_req;
  logic     voq_issue;
  voq_rsv_t voq_req;
  logic     rsp_issue;
  rsv_rsp_t rsp;
  logic     refused;
  logic     timed_out;
  logic     error;

  // Answer fields
  logic [TAG_AW-1:0] rx_tag;
  tag_state_e        rx_state;
  logic              rx_known;

  assign rx_tag   = rx.msg.tag[TAG_AW-1:0];
  assign rx_state = tag_state_r[rx_tag];
  assign rx_known = (rx.msg.tag < TAG_W'(TAGS)) && (rx_state != TAG_FREE)
                 && (tag_peer_r[rx_tag] == rx.peer);

  // Request fields
  logic [FLOW_AW-1:0] cmd_flow;
  logic               cmd_flow_ok;
  logic               cmd_peer_ok;
  logic               cmd_voq_busy;
  logic               cmd_tag_ok;

  assign cmd_flow    = cmd.flow[FLOW_AW-1:0];
  assign cmd_flow_ok = ({1'b0, cmd.flow} < (RSV_FLOW_W + 1)'(FLOWS));
  assign cmd_peer_ok = ({1'b0, cmd.peer} < (DEV_W + 1)'(DEVICES)) && i_synced[cmd.peer[DEV_AW-1:0]];
  assign cmd_tag_ok  = free_any_r && (tag_state_r[free_pick_r] == TAG_FREE);

  always_comb begin
    cmd_voq_busy = 1'b0;
    for (int unsigned f = 0; f < FLOWS; f++) begin
      if ((flow_state_r[f] != FLOW_IDLE) && (flow_voq_r[f] == cmd.voq)) begin
        cmd_voq_busy = 1'b1;
      end
    end
  end

  // Events
  logic ev_clean;
  logic ev_rx;
  logic ev_timeout;
  logic ev_cmd;
  logic ev_work;

  assign ev_clean   = clean_any_r && clean_pend_r[clean_pick_r[DEV_AW-1:0]];
  assign ev_rx      = rx_valid;
  assign ev_timeout = timeout_any_r && (tag_state_r[timeout_pick_r] == TAG_WAIT)
                   && (tag_age_r[timeout_pick_r] >= TIMEOUT_AGE);
  assign ev_cmd     = cmd_valid;
  assign ev_work    = work_any2_r && work_vec[work_pick2_r];

  // One event per cycle in priority order: peer reset, answer, timeout,
  // software request, flow work. Only the buffer handshake waits.
  always_comb begin
    eng_nxt     = eng_state_r;
    tag_op      = TAG_OP_NONE;
    tag_op_idx  = '0;
    flow_op     = FLOW_OP_NONE;
    flow_op_idx = '0;
    clean_fire  = 1'b0;
    rx_pop      = 1'b0;
    cmd_pop     = 1'b0;
    buf_issue   = 1'b0;
    voq_issue   = 1'b0;
    rsp_issue   = 1'b0;
    refused     = 1'b0;
    timed_out   = 1'b0;
    error       = 1'b0;

    buf_req           = '0;
    voq_req           = '0;
    rsp               = '0;

    case (eng_state_r)
      ENG_RESERVE: begin
        flow_op_idx = eng_flow_r;
        if (i_buf_rsv_rsp_valid) begin
          eng_nxt = ENG_IDLE;
          if (i_buf_rsv_rsp.granted) begin
            tag_op     = TAG_OP_OPEN;
            tag_op_idx = eng_tag_r;
            flow_op    = FLOW_OP_LIVE;
          end else begin
            flow_op     = FLOW_OP_IDLE;
            rsp_issue   = 1'b1;
            rsp.flow[FLOW_AW-1:0] = eng_flow_r;
            rsp.granted = 1'b0;
            refused     = 1'b1;
          end
        end
      end

      ENG_RELEASE: begin
        flow_op_idx = eng_flow_r;
        if (i_buf_rsv_rsp_valid) begin
          eng_nxt = ENG_IDLE;
          flow_op = FLOW_OP_IDLE;
        end
      end

      ENG_IDLE: begin
        if (ev_clean) begin
          clean_fire = 1'b1;

        end else if (ev_rx) begin
          rx_pop      = 1'b1;
          tag_op_idx  = rx_tag;
          flow_op_idx = tag_flow_r[rx_tag];
          if (!rx_known) begin
            error = 1'b1;
          end else begin
            if (rx.msg.msg_type == MSG_ACCEPT) begin
              if (rx_state == TAG_WAIT) begin
                tag_op  = TAG_OP_ACTIVATE;
                flow_op = FLOW_OP_ACCEPT;
              end
            end else if (rx.msg.msg_type == MSG_REFUSE) begin
              if (rx_state == TAG_WAIT) begin
                tag_op  = TAG_OP_CLOSE;
                flow_op = FLOW_OP_CLOSE;
                refused = 1'b1;
              end
            end else if (rx_state == TAG_RELEASING) begin
              tag_op = TAG_OP_QUIET;
            end else if (rx_state != TAG_QUIET) begin
              error = 1'b1;
            end
          end

        end else if (ev_timeout) begin
          tag_op      = TAG_OP_CLOSE;
          tag_op_idx  = timeout_pick_r;
          flow_op     = FLOW_OP_CLOSE;
          flow_op_idx = tag_flow_r[timeout_pick_r];
          timed_out   = 1'b1;

        end else if (ev_cmd && cmd.release_flow) begin
          cmd_pop     = 1'b1;
          flow_op_idx = cmd_flow;
          tag_op_idx  = flow_tag_r[cmd_flow];
          if (cmd_flow_ok && (flow_state_r[cmd_flow] == FLOW_LIVE)) begin
            tag_op  = TAG_OP_CLOSE;
            flow_op = FLOW_OP_CLOSE;
          end else begin
            rsp_issue   = 1'b1;
            rsp.flow    = cmd.flow;
            rsp.granted = 1'b0;
          end

        // A request for a live flow changes nothing. An active flow reports
        // itself granted again, and a pending one answers when its Setup does.
        end else if (ev_cmd && cmd_flow_ok && (flow_state_r[cmd_flow] == FLOW_LIVE)) begin
          cmd_pop     = 1'b1;
          rsp_issue   = (tag_state_r[flow_tag_r[cmd_flow]] == TAG_ACTIVE);
          rsp.flow    = cmd.flow;
          rsp.granted = 1'b1;

        end else if (ev_cmd && (cmd_tag_ok || !free_any_r)) begin
          cmd_pop     = 1'b1;
          flow_op_idx = cmd_flow;
          if (!cmd_flow_ok || (flow_state_r[cmd_flow] != FLOW_IDLE) || !cmd_peer_ok
              || cmd_voq_busy || !cmd_tag_ok) begin
            rsp_issue   = 1'b1;
            rsp.flow    = cmd.flow;
            rsp.granted = 1'b0;
            refused     = 1'b1;
          end else begin
            flow_op           = FLOW_OP_LOAD;
            eng_nxt           = ENG_RESERVE;
            buf_issue         = 1'b1;
            buf_req.flow      = cmd.flow;
            buf_req.voq       = cmd.voq;
            buf_req.peer      = cmd.peer;
            buf_req.rate      = cmd.rate;
            buf_req.min_pages = cmd.min_pages;
          end

        end else if (ev_work) begin
          flow_op     = FLOW_OP_SERVE;
          flow_op_idx = work_pick2_r;
          if (flow_active_r[work_pick2_r] != flow_marked_r[work_pick2_r]) begin
            voq_issue        = 1'b1;
            voq_req.voq      = flow_voq_r[work_pick2_r];
            voq_req.reserved = flow_active_r[work_pick2_r];
          end
          if (flow_report_r[work_pick2_r]) begin
            rsp_issue   = 1'b1;
            rsp.flow[FLOW_AW-1:0] = work_pick2_r;
            rsp.granted = flow_granted_r[work_pick2_r];
          end
          if (flow_state_r[work_pick2_r] == FLOW_FREEING) begin
            eng_nxt              = ENG_RELEASE;
            buf_issue            = 1'b1;
            buf_req.release_flow = 1'b1;
            buf_req.flow[FLOW_AW-1:0] = work_pick2_r;
            buf_req.voq          = flow_voq_r[work_pick2_r];
            buf_req.peer         = flow_peer_r[work_pick2_r];
            buf_req.rate         = release_word[RELEASE_W-1-:16];
            buf_req.min_pages    = release_word[PAGE_W:0];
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
    if (flow_op == FLOW_OP_LOAD) begin
      eng_flow_r <= cmd_flow;
      eng_tag_r  <= free_pick_r;
      eng_peer_r <= cmd.peer;
    end else if (eng_nxt == ENG_RELEASE && eng_state_r == ENG_IDLE) begin
      eng_flow_r <= work_pick2_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Request words
  // ---------------------------------------------------------------------------

  // The request word of a flow is written when the flow is loaded and read
  // one flow at a time, by the send walker for Setup and by flow work for
  // the release of the minimum, so each reader has its own copy. A read
  // returns its word two cycles later. A load that meets a read of the same
  // flow in either cycle is forwarded to it.
  // The load is written a cycle after the engine decides it, off the
  // engine's decision path. No reader asks for the flow before its Setup.
  logic               req_wr_en;
  logic [FLOW_AW-1:0] req_wr_addr;
  flow_req_t          req_wr_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_wr_en <= 1'b0;
    end else begin
      req_wr_en <= (flow_op == FLOW_OP_LOAD);
    end
  end

  always_ff @(posedge i_clk) begin
    if (flow_op == FLOW_OP_LOAD) begin
      req_wr_addr <= cmd_flow;
      req_wr_data <= '{port: cmd_port, rate: cmd.rate, min_pages: cmd.min_pages};
    end
  end

  logic               send_rd_en;
  logic [FLOW_AW-1:0] send_rd_addr;
  flow_req_t          send_word;

  pk_ctl_words #(
    .WIDTH  (REQ_W),
    .DEPTH  (FLOWS)
  ) u_send_words (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_wr_en   (req_wr_en),
    .i_wr_addr (req_wr_addr),
    .i_wr_data (req_wr_data),
    .i_rd_en   (send_rd_en),
    .i_rd_addr (send_rd_addr),
    .o_rd_data (send_word)
  );

  // Flow work reads the lowest candidate in every cycle. A release names
  // no port, so this copy leaves it out.
  pk_ctl_words #(
    .WIDTH  (RELEASE_W),
    .DEPTH  (FLOWS)
  ) u_release_words (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_wr_en   (req_wr_en),
    .i_wr_addr (req_wr_addr),
    .i_wr_data (req_wr_data[RELEASE_W-1:0]),
    .i_rd_en   (1'b1),
    .i_rd_addr (work_first),
    .o_rd_data (release_word)
  );

  // ---------------------------------------------------------------------------
  // Send walker
  // ---------------------------------------------------------------------------

  // A tag found by the walker is taken in S0, where its send flag clears,
  // and its message is queued in S2 with the request word. Room in the queue
  // is kept for the messages still in S1 and S2.
  logic                   walk_valid;
  logic                   walk_found;
  logic [TAG_AW-1:0]      walk_index;
  logic [TAG_AW-1:0]      walk_start_r;
  logic                   walk_fire;
  logic                   walk_room;
  logic [FLOW_AW-1:0]     send_flow;
  tag_state_e             send_state;
  logic                   s1_push_r;
  logic                   s2_push_r;
  peer_msg_t              s1_msg_r;
  peer_msg_t              s2_msg_r;
  logic                   send_push;
  peer_msg_t              send_msg;
  logic [QUEUE_CNT_W-1:0] tx_count;

  pk_find_next #(
    .N        (TAGS),
    .PIPELINE (1)
  ) u_walk (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (1'b1),
    .i_vec   (tag_send_r),
    .i_start (walk_start_r),
    .o_valid (walk_valid),
    .o_found (walk_found),
    .o_index (walk_index)
  );

  assign walk_room  = ((QUEUE_CNT_W + 1)'(tx_count) + (QUEUE_CNT_W + 1)'(s1_push_r) +
                       (QUEUE_CNT_W + 1)'(s2_push_r)) < (QUEUE_CNT_W + 1)'(QUEUE_DEPTH);
  assign send_flow  = tag_flow_r[walk_index];
  assign send_state = tag_state_r[walk_index];
  assign walk_fire  = walk_valid && walk_found && tag_send_r[walk_index] && walk_room;

  assign send_rd_en   = walk_fire;
  assign send_rd_addr = send_flow;

  // Release matches on the tag alone, so it carries no port or class
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_push_r <= 1'b0;
      s2_push_r <= 1'b0;
    end else begin
      s1_push_r <= walk_fire && ((send_state == TAG_WAIT) || (send_state == TAG_RELEASING));
      s2_push_r <= s1_push_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_msg_r         <= '0;
    s1_msg_r.peer    <= tag_peer_r[walk_index];
    s1_msg_r.msg.tag <= TAG_W'(walk_index);
    if (send_state == TAG_WAIT) begin
      s1_msg_r.msg.msg_type <= MSG_SETUP;
      s1_msg_r.msg.tc       <= flow_voq_r[send_flow][TC_W-1:0];
    end else begin
      s1_msg_r.msg.msg_type <= MSG_RELEASE;
    end
    s2_msg_r <= s1_msg_r;
  end

  always_comb begin
    send_msg = s2_msg_r;
    if (s2_msg_r.msg.msg_type == MSG_SETUP) begin
      send_msg.msg.port = send_word.port;
      send_msg.msg.arg  = {16'(send_word.min_pages), send_word.rate};
    end
  end

  assign send_push = s2_push_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_start_r <= '0;
    end else if (walk_fire) begin
      walk_start_r <= walk_index + 1'b1;
    end
  end

  logic tx_in_ready;
  logic tx_out_valid;

  pk_fifo #(
    .WIDTH ($bits(peer_msg_t)),
    .DEPTH (QUEUE_DEPTH)
  ) u_tx (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (send_push),
    .o_ready (tx_in_ready),
    .i_data  (send_msg),
    .o_valid (tx_out_valid),
    .i_ready (i_tx_ready),
    .o_data  (o_tx),
    .o_count (tx_count)
  );

  assign o_tx_valid = i_rst_n && tx_out_valid;

  // ---------------------------------------------------------------------------
  // Tag table update
  // ---------------------------------------------------------------------------

  // Setup retries follow the setup tick and Release retries the guard tick.
  // Engine writes come last and win over the timers.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned t = 0; t < TAGS; t++) begin
        tag_state_r[t] <= TAG_FREE;
      end
      tag_age_r   <= '0;
      tag_send_r  <= '0;
      tag_flow_r  <= '0;
      tag_peer_r  <= '0;
    end else begin
      for (int unsigned t = 0; t < TAGS; t++) begin
        case (tag_state_r[t])
          TAG_WAIT: begin
            if (i_setup_tick) begin
              tag_send_r[t] <= 1'b1;
              if (tag_age_r[t] != AGE_MAX) begin
                tag_age_r[t] <= tag_age_r[t] + 1'b1;
              end
            end
          end
          TAG_RELEASING: begin
            if (i_guard_tick) begin
              tag_send_r[t] <= 1'b1;
            end
          end
          TAG_QUIET: begin
            if (tag_age_r[t] >= QUIET_AGE) begin
              tag_state_r[t] <= TAG_FREE;
            end else if (i_guard_tick) begin
              tag_age_r[t] <= tag_age_r[t] + 1'b1;
            end
          end
          TAG_FREE,
          TAG_ACTIVE: begin
          end
          default: begin
          end
        endcase

        if (clean_fire && (tag_peer_r[t] == clean_pick_r)
            && ((tag_state_r[t] == TAG_WAIT) || (tag_state_r[t] == TAG_ACTIVE))) begin
          tag_state_r[t] <= TAG_RELEASING;
          tag_send_r[t]  <= 1'b1;
          tag_age_r[t]   <= '0;
        end

        if (walk_fire && (walk_index == TAG_AW'(t))) begin
          tag_send_r[t] <= 1'b0;
        end

        if (tag_op_idx == TAG_AW'(t)) begin
          case (tag_op)
            TAG_OP_OPEN: begin
              tag_state_r[t] <= TAG_WAIT;
              tag_send_r[t]  <= 1'b1;
              tag_age_r[t]   <= '0;
              tag_flow_r[t]  <= eng_flow_r;
              tag_peer_r[t]  <= eng_peer_r;
            end
            TAG_OP_ACTIVATE: begin
              tag_state_r[t] <= TAG_ACTIVE;
            end
            TAG_OP_CLOSE: begin
              tag_state_r[t] <= TAG_RELEASING;
              tag_send_r[t]  <= 1'b1;
              tag_age_r[t]   <= '0;
            end
            TAG_OP_QUIET: begin
              tag_state_r[t] <= TAG_QUIET;
              tag_send_r[t]  <= 1'b0;
              tag_age_r[t]   <= '0;
            end
            TAG_OP_NONE: begin
            end
            default: begin
            end
          endcase
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Flow table update
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned f = 0; f < FLOWS; f++) begin
        flow_state_r[f] <= FLOW_IDLE;
      end
      flow_tag_r     <= '0;
      flow_active_r  <= '0;
      flow_marked_r  <= '0;
      flow_report_r  <= '0;
      flow_granted_r <= '0;
      flow_voq_r     <= '0;
      flow_peer_r    <= '0;
      clean_pend_r   <= '0;
    end else begin
      for (int unsigned f = 0; f < FLOWS; f++) begin
        if (clean_fire && (flow_state_r[f] == FLOW_LIVE)
            && (flow_peer_r[f] == clean_pick_r)) begin
          flow_state_r[f]   <= FLOW_FREEING;
          flow_active_r[f]  <= 1'b0;
          flow_report_r[f]  <= 1'b1;
          flow_granted_r[f] <= 1'b0;
        end

        if (flow_op_idx == FLOW_AW'(f)) begin
          case (flow_op)
            FLOW_OP_LOAD: begin
              flow_state_r[f] <= FLOW_BUSY;
              flow_tag_r[f]   <= free_pick_r;
              flow_voq_r[f]   <= cmd.voq;
              flow_peer_r[f]  <= cmd.peer;
            end
            FLOW_OP_LIVE: begin
              flow_state_r[f] <= FLOW_LIVE;
            end
            FLOW_OP_ACCEPT: begin
              flow_active_r[f]  <= 1'b1;
              flow_report_r[f]  <= 1'b1;
              flow_granted_r[f] <= 1'b1;
            end
            FLOW_OP_CLOSE: begin
              flow_state_r[f]   <= FLOW_FREEING;
              flow_active_r[f]  <= 1'b0;
              flow_report_r[f]  <= 1'b1;
              flow_granted_r[f] <= 1'b0;
            end
            FLOW_OP_SERVE: begin
              flow_marked_r[f] <= flow_active_r[f];
              flow_report_r[f] <= 1'b0;
            end
            FLOW_OP_IDLE: begin
              flow_state_r[f] <= FLOW_IDLE;
            end
            FLOW_OP_NONE: begin
            end
            default: begin
            end
          endcase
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
  // Outputs
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_buf_rsv_valid   <= 1'b0;
      o_voq_rsv_valid   <= 1'b0;
      o_setup_rsp_valid <= 1'b0;
      o_refused         <= 1'b0;
      o_timeout         <= 1'b0;
      o_protocol_error  <= 1'b0;
    end else begin
      o_buf_rsv_valid   <= buf_issue;
      o_voq_rsv_valid   <= voq_issue;
      o_setup_rsp_valid <= rsp_issue;
      o_refused         <= refused;
      o_timeout         <= timed_out;
      o_protocol_error  <= error;
    end
  end

  always_ff @(posedge i_clk) begin
    if (buf_issue) begin
      o_buf_rsv <= buf_req;
    end
    if (voq_issue) begin
      o_voq_rsv <= voq_req;
    end
    if (rsp_issue) begin
      o_setup_rsp <= rsp;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // The response names the flow that the engine already holds, and queue
  // room is taken from the ready outputs
  logic unused;
  assign unused = ^{i_buf_rsv_rsp.flow, rx.msg, cmd_count, rx_count, tx_in_ready};
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic buf_outstanding_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_outstanding_r <= 1'b0;
    end else if (o_buf_rsv_valid) begin
      buf_outstanding_r <= 1'b1;
    end else if (i_buf_rsv_rsp_valid) begin
      buf_outstanding_r <= 1'b0;
    end
  end

  a_cmd_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid |-> cmd_in_ready)
  else $error("pk_ctl_src: software request lost, the request queue is full");

  a_rx_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rx_valid |-> rx_in_ready)
  else $error("pk_ctl_src: answer issued without room");

  a_one_buffer_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_buf_rsv_valid |-> !buf_outstanding_r)
  else $error("pk_ctl_src: second buffer request before the answer");

  a_buffer_answer_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_buf_rsv_rsp_valid |-> (eng_state_r != ENG_IDLE))
  else $error("pk_ctl_src: buffer answer without a request");

  a_buffer_answer_flow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_buf_rsv_rsp_valid |-> (i_buf_rsv_rsp.flow[FLOW_AW-1:0] == eng_flow_r))
  else $error("pk_ctl_src: buffer answer for another flow");

  a_tx_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_tx_valid && !i_tx_ready) |=> (o_tx_valid && $stable(o_tx)))
  else $error("pk_ctl_src: message changed while stalled");

  // A live flow and its tag agree, and an open tag belongs to a live flow
  for (genvar f = 0; f < FLOWS; f++) begin : g_flow_checks
    a_live_tag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (flow_state_r[f] == FLOW_LIVE) |->
        (((tag_state_r[flow_tag_r[f]] == TAG_WAIT) || (tag_state_r[flow_tag_r[f]] == TAG_ACTIVE))
         && (tag_flow_r[flow_tag_r[f]] == FLOW_AW'(unsigned'(f)))))
    else $error("pk_ctl_src: live flow without an open tag");

    a_active_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flow_active_r[f] |-> (flow_state_r[f] == FLOW_LIVE))
    else $error("pk_ctl_src: reserved VOQ wanted for a flow that is not live");
  end

  for (genvar t = 0; t < TAGS; t++) begin : g_tag_checks
    a_open_tag_flow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((tag_state_r[t] == TAG_WAIT) || (tag_state_r[t] == TAG_ACTIVE)) |->
        ((flow_state_r[tag_flow_r[t]] == FLOW_LIVE) && (flow_tag_r[tag_flow_r[t]] == TAG_AW'(unsigned'(t)))))
    else $error("pk_ctl_src: open tag without its live flow");
  end
`endif

endmodule
