// =============================================================================
// pk_egr_sched.sv : egress credit scheduler
// =============================================================================

module pk_egr_sched
  import pk_pkg::*;
#(
  parameter build_t BUILD = BUILD_DEFAULT
) (
  input  logic                                        i_clk,
  input  logic                                        i_rst_n,
  input  regs_cfg_t                                   i_cfg,
  input  logic             [EGR_PORTS-1:0][OCC_W-1:0] i_port_occupancy,
  input  logic             [     SLOT_W:0]            i_reo_free_slots,
  input  logic                                        i_arrival_valid,
  input  egr_arrival_t                                i_arrival,
  input  logic                                        i_ctl_msg_valid,
  output logic                                        o_ctl_msg_ready,
  input  peer_msg_t                                   i_ctl_msg,
  output logic                                        o_credit_valid,
  input  logic                                        i_credit_ready,
  output peer_msg_t                                   o_credit,
  input  logic                                        i_rsv_valid,
  input  rsv_req_t                                    i_rsv,
  output logic                                        o_rsv_rsp_valid,
  output rsv_rsp_t                                    o_rsv_rsp,
  input  logic                                        i_peer_reset_valid,
  input  logic             [    DEV_W-1:0]            i_peer_reset_dev,
  output egr_sched_stats_t                            o_stats
);

  localparam int unsigned DEVICES = BUILD.devices;
  localparam int unsigned SRC_W = $clog2(DEVICES);
  localparam int unsigned QID_W = PORT_W + TC_W;
  localparam int unsigned QUEUES = EGR_PORTS * CLASSES;
  localparam int unsigned KEY_W = QID_W + SRC_W;
  localparam int unsigned FLOWS = BUILD.rsv_flows;
  localparam int unsigned FLOW_W = $clog2(FLOWS);
  localparam int unsigned EXP_W = OCC_W + 3;
  localparam int unsigned SUM_W = EXP_W + 2;
  localparam int unsigned CAPACITY = BUILD.egr_pages * PAGE_BYTES;
  localparam int unsigned REO_LOW = BUILD.reo_slots / 16;
  localparam int unsigned TOKEN_W = 21;
  localparam int unsigned DEF_W = 17;
  localparam int unsigned CREDIT_DEPTH = 8;
  localparam int unsigned CREDIT_CNT_W = $clog2(CREDIT_DEPTH + 1);
  localparam int unsigned ISSUE_LATENCY = 5;
  localparam int unsigned RESET_DELAY = 8;

  localparam logic [TOKEN_W-1:0] TOKENS_CREDIT = TOKEN_W'(CREDIT_BYTES * 256);
  localparam logic [TOKEN_W-1:0] TOKENS_CAP = TOKEN_W'(2 * CREDIT_BYTES * 256);
  localparam logic [DEF_W-1:0] DEF_CREDIT = DEF_W'(CREDIT_BYTES);

  typedef enum logic [1:0] {
    PICK_NONE     = 2'd0,
    PICK_RESERVED = 2'd1,
    PICK_SHARED   = 2'd2
  } pick_e;

  // One decision after its class is known
  typedef struct packed {
    logic                    valid;
    logic [PORT_W-1:0]       port;
    pick_e                   pick;
    logic [TC_W-1:0]         tc;
    logic [SRC_W-1:0]        src;
    logic [FLOW_W-1:0] flow;
    logic                    fail;
  } dec_t;

  // ---------------------------------------------------------------------------
  // Sub-units
  // ---------------------------------------------------------------------------

  logic               b_op_valid;
  logic [  QID_W-1:0] b_op_qid;
  logic [  SRC_W-1:0] b_op_src;
  logic               b_op_write;
  logic               b_op_on;
  logic               b_rd_valid;
  logic [  QID_W-1:0] b_rd_qid;
  logic [DEVICES-1:0] b_rd_word;
  logic [ QUEUES-1:0] active;
  logic               evt_valid;
  logic [  QID_W-1:0] evt_qid;
  logic [  SRC_W-1:0] evt_src;
  logic               evt_on;

  pk_egr_sched_bitmap #(
    .BUILD(BUILD)
  ) u_bitmap (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_op_valid (b_op_valid),
    .i_op_qid   (b_op_qid),
    .i_op_src   (b_op_src),
    .i_op_write (b_op_write),
    .i_op_on    (b_op_on),
    .i_rd_valid (b_rd_valid),
    .i_rd_qid   (b_rd_qid),
    .o_rd_word  (b_rd_word),
    .o_active   (active),
    .o_evt_valid(evt_valid),
    .o_evt_qid  (evt_qid),
    .o_evt_src  (evt_src),
    .o_evt_on   (evt_on)
  );

  logic                            walk_rsv_valid;
  logic                            walk_rsv_ready;
  logic [   FLOW_W-1:0]            walk_rsv_flow;
  logic [    DEV_W-1:0]            walk_dev_r;
  logic                            refresh_valid;
  logic                            refresh_take;
  logic [    QID_W-1:0]            refresh_qid;
  logic [    SRC_W-1:0]            refresh_src;
  logic [    FLOWS-1:0]            flow_ready;
  logic [    FLOWS-1:0][QID_W-1:0] flow_qid;
  logic [    FLOWS-1:0][SRC_W-1:0] flow_src;
  logic [EGR_PORTS-1:0]            rsv_port_ready;
  logic                            consume_valid;
  logic [   FLOW_W-1:0]            consume_flow;

  pk_egr_sched_rsv #(
    .BUILD(BUILD)
  ) u_rsv (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_cfg          (i_cfg),
    .i_rsv_valid    (i_rsv_valid),
    .i_rsv          (i_rsv),
    .o_rsv_rsp_valid(o_rsv_rsp_valid),
    .o_rsv_rsp      (o_rsv_rsp),
    .i_walk_valid   (walk_rsv_valid),
    .o_walk_ready   (walk_rsv_ready),
    .i_walk_flow    (walk_rsv_flow),
    .i_walk_dev     (walk_dev_r),
    .i_evt_valid    (evt_valid),
    .i_evt_qid      (evt_qid),
    .i_evt_src      (evt_src),
    .i_evt_on       (evt_on),
    .o_refresh_valid(refresh_valid),
    .i_refresh_ready(refresh_take),
    .o_refresh_qid  (refresh_qid),
    .o_refresh_src  (refresh_src),
    .o_flow_ready   (flow_ready),
    .o_flow_qid     (flow_qid),
    .o_flow_src     (flow_src),
    .o_port_ready   (rsv_port_ready),
    .i_consume_valid(consume_valid),
    .i_consume_flow (consume_flow)
  );

  logic                            issue_valid;
  logic [    KEY_W-1:0]            issue_key;
  logic                            issue_done;
  logic                            issue_ok;
  logic                            ret_valid;
  logic                            ret_ready;
  logic [    KEY_W-1:0]            ret_key;
  logic [         31:0]            ret_bytes;
  logic                            walk_acct_valid;
  logic                            walk_acct_ready;
  logic [    KEY_W-1:0]            walk_acct_key;
  logic                            init_done;
  logic [  DEVICES-1:0]            reset_block_r;
  logic [EGR_PORTS-1:0][EXP_W-1:0] exposure;
  logic [    EXP_W-1:0]            exposure_total;

  pk_egr_sched_account #(
    .BUILD(BUILD)
  ) u_account (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_cfg          (i_cfg),
    .i_arrival_valid(i_arrival_valid),
    .i_arrival      (i_arrival),
    .i_issue_valid  (issue_valid),
    .i_issue_key    (issue_key),
    .o_issue_done   (issue_done),
    .o_issue_ok     (issue_ok),
    .i_return_valid (ret_valid),
    .o_return_ready (ret_ready),
    .i_return_key   (ret_key),
    .i_return_bytes (ret_bytes),
    .i_reset_valid  (walk_acct_valid),
    .o_reset_ready  (walk_acct_ready),
    .i_reset_key    (walk_acct_key),
    .i_block        (reset_block_r),
    .o_init_done    (init_done),
    .o_exposure     (exposure),
    .o_total        (exposure_total)
  );

  // ---------------------------------------------------------------------------
  // Control messages
  // ---------------------------------------------------------------------------

  ctrl_msg_t       msg;
  logic            msg_known;
  logic            msg_flow;
  logic            msg_return;
  logic            msg_take;
  logic            ret_push;
  logic            ret_push_ready;
  logic            walk_b;
  logic      [2:0] ret_count;

  assign msg = i_ctl_msg.msg;
  assign msg_known = ({1'b0, i_ctl_msg.peer} < (DEV_W + 1)'(DEVICES));
  assign msg_flow = (msg.msg_type == MSG_FLOW_STATUS);
  assign msg_return = (msg.msg_type == MSG_CREDIT_RET);

  // The reset walker and reserved-flow refreshes go first on the bitmap port.
  // Other message types are not for this unit and are dropped.
  assign refresh_take = refresh_valid && !walk_b;
  assign o_ctl_msg_ready = i_rst_n && (msg_flow   ? (!walk_b && !refresh_valid) :
                                       msg_return ? ret_push_ready : 1'b1);
  assign msg_take = i_ctl_msg_valid && o_ctl_msg_ready && msg_known;
  assign ret_push = msg_take && msg_return;

  always_comb begin
    b_op_valid = 1'b0;
    b_op_qid   = {msg.port, msg.tc};
    b_op_src   = i_ctl_msg.peer[SRC_W-1:0];
    b_op_write = 1'b1;
    b_op_on    = msg.on;
    if (walk_b) begin
      b_op_valid = 1'b1;
      b_op_qid   = walk_acct_key[KEY_W-1:SRC_W];
      b_op_src   = walk_dev_r[SRC_W-1:0];
      b_op_on    = 1'b0;
    end else if (refresh_take) begin
      b_op_valid = 1'b1;
      b_op_qid   = refresh_qid;
      b_op_src   = refresh_src;
      b_op_write = 1'b0;
    end else if (msg_take && msg_flow) begin
      b_op_valid = 1'b1;
    end
  end

  // Credit returns
  pk_fifo #(
    .WIDTH(KEY_W + 32),
    .DEPTH(4)
  ) u_return_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(ret_push),
    .o_ready(ret_push_ready),
    .i_data ({msg.port, msg.tc, i_ctl_msg.peer[SRC_W-1:0], msg.arg}),
    .o_valid(ret_valid),
    .i_ready(ret_ready),
    .o_data ({ret_key, ret_bytes}),
    .o_count(ret_count)
  );

  // ---------------------------------------------------------------------------
  // Peer reset walker
  // ---------------------------------------------------------------------------

  // After a short delay, so that arrivals already reported have landed, the
  // walker clears the device's bit in every bitmap, writes off its credit per
  // port and class, and releases its reserved flows.
  typedef enum logic [1:0] {
    WALK_IDLE = 2'd0,
    WALK_WAIT = 2'd1,
    WALK_STEP = 2'd2
  } walk_e;

  walk_e               walk_state_r;
  logic  [DEVICES-1:0] reset_pending_r;
  logic  [  QID_W-1:0] walk_step_r;
  logic  [        3:0] walk_wait_r;
  logic                walk_b_done_r;
  logic                walk_acct_done_r;
  logic                walk_rsv_done_r;
  logic                walk_rsv_needed;
  logic                walk_step_done;
  logic                pending_found;
  logic  [  DEV_W-1:0] pending_dev;

  // Next device to walk
  always_comb begin
    pending_found = |reset_pending_r;
    pending_dev   = '0;
    for (int dev = int'(DEVICES) - 1; dev >= 0; dev--) begin
      if (reset_pending_r[dev]) begin
        pending_dev = DEV_W'(unsigned'(dev));
      end
    end
  end

  assign walk_rsv_needed = ({1'b0, walk_step_r} < (QID_W + 1)'(FLOWS));
  assign walk_b = (walk_state_r == WALK_STEP) && !walk_b_done_r;
  assign walk_acct_valid = (walk_state_r == WALK_STEP) && !walk_acct_done_r;
  assign walk_acct_key = {walk_step_r, walk_dev_r[SRC_W-1:0]};
  assign walk_rsv_valid = (walk_state_r == WALK_STEP) && !walk_rsv_done_r && walk_rsv_needed;
  assign walk_rsv_flow = walk_step_r[FLOW_W-1:0];
  assign walk_step_done  = (walk_state_r == WALK_STEP) &&
                           (walk_acct_done_r || walk_acct_ready) &&
                           (walk_rsv_done_r || !walk_rsv_needed || walk_rsv_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_state_r     <= WALK_IDLE;
      reset_pending_r  <= '0;
      reset_block_r    <= '0;
      walk_step_r      <= '0;
      walk_wait_r      <= '0;
      walk_dev_r       <= '0;
      walk_b_done_r    <= 1'b0;
      walk_acct_done_r <= 1'b0;
      walk_rsv_done_r  <= 1'b0;
    end else begin
      case (walk_state_r)
        WALK_IDLE: begin
          if (pending_found) begin
            walk_state_r                            <= WALK_WAIT;
            walk_dev_r                              <= pending_dev;
            walk_wait_r                             <= 4'(RESET_DELAY);
            reset_pending_r[pending_dev[SRC_W-1:0]] <= 1'b0;
          end
        end
        WALK_WAIT: begin
          walk_wait_r <= walk_wait_r - 1'b1;
          if (walk_wait_r == '0) begin
            walk_state_r     <= WALK_STEP;
            walk_step_r      <= '0;
            walk_b_done_r    <= 1'b0;
            walk_acct_done_r <= 1'b0;
            walk_rsv_done_r  <= 1'b0;
          end
        end
        WALK_STEP: begin
          if (walk_step_done) begin
            walk_b_done_r    <= 1'b0;
            walk_acct_done_r <= 1'b0;
            walk_rsv_done_r  <= 1'b0;
            walk_step_r      <= walk_step_r + 1'b1;
            if (walk_step_r == QID_W'(QUEUES - 1)) begin
              walk_state_r                         <= WALK_IDLE;
              reset_block_r[walk_dev_r[SRC_W-1:0]] <= 1'b0;
            end
          end else begin
            walk_b_done_r    <= 1'b1;
            walk_acct_done_r <= walk_acct_done_r || walk_acct_ready;
            walk_rsv_done_r  <= walk_rsv_done_r || (walk_rsv_valid && walk_rsv_ready);
          end
        end
        default: begin
          walk_state_r <= WALK_IDLE;
        end
      endcase
      if (i_peer_reset_valid && ({1'b0, i_peer_reset_dev} < (DEV_W + 1)'(DEVICES))) begin
        reset_pending_r[i_peer_reset_dev[SRC_W-1:0]] <= 1'b1;
        reset_block_r[i_peer_reset_dev[SRC_W-1:0]]   <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Port shapers and eligibility
  // ---------------------------------------------------------------------------

  logic [   EGR_PORTS-1:0][TOKEN_W-1:0] tokens_r;
  logic [   EGR_PORTS-1:0]              busy_r;
  logic [   EGR_PORTS-1:0]              eligible_r;
  logic [       EXP_W-1:0]              charge_r;
  logic [   EGR_PORTS-1:0][  SUM_W-1:0] limit_r;
  logic [   EGR_PORTS-1:0]              limit_ok_r;
  logic [       SUM_W-1:0]              global_limit_r;
  logic [   EGR_PORTS-1:0][  OCC_W-1:0] occ_in_r;
  logic [             7:0][  OCC_W+1:0] occ_quad_r;
  logic [             1:0][  OCC_W+3:0] occ_half_r;
  logic [       EXP_W-1:0]              occ_sum_r;
  logic [       SUM_W-1:0]              claimed_r;
  logic [       EXP_W-1:0]              pend_r;
  logic [CREDIT_CNT_W-1:0]              inflight_r;
  logic [CREDIT_CNT_W-1:0]              credit_count;
  logic                                 global_ok_r;
  logic                                 reo_ok_r;
  dec_t                                 done_dec;
  logic                                 release_valid_r;
  logic [      PORT_W-1:0]              release_port_r;
  logic                                 done_ok;

  // A credit is charged at its own size plus one worst-case packet, which is
  // the most it can add to a source's exposure. The charge and the limits
  // follow the static configuration through registers. The global limit
  // keeps a second charge because its inputs can lag one decision.
  always_ff @(posedge i_clk) begin
    charge_r       <= EXP_W'(CREDIT_BYTES + MAX_PKT_BYTES - 1) + EXP_W'(i_cfg.pkt_overhead);
    global_limit_r <= SUM_W'(CAPACITY) - (SUM_W'(charge_r) << 1);
    for (int unsigned port = 0; port < EGR_PORTS; port++) begin
      limit_ok_r[port] <= (SUM_W'(i_cfg.pause_threshold[port]) >= SUM_W'(charge_r));
      limit_r[port]    <= SUM_W'(i_cfg.pause_threshold[port]) - SUM_W'(charge_r);
    end
  end

  // Port shapers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tokens_r <= '0;
    end else begin
      for (int unsigned port = 0; port < EGR_PORTS; port++) begin
        logic [  TOKEN_W:0] sum;
        logic [TOKEN_W-1:0] filled;
        sum    = (TOKEN_W + 1)'(tokens_r[port]) + (TOKEN_W + 1)'(i_cfg.port_rate[port]);
        filled = (sum > (TOKEN_W + 1)'(TOKENS_CAP)) ? TOKENS_CAP : TOKEN_W'(sum);
        if (done_ok && (done_dec.port == PORT_W'(port))) begin
          filled = filled - TOKENS_CREDIT;
        end
        tokens_r[port] <= filled;
      end
    end
  end

  // Eligibility, buffer total and reorder space
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eligible_r  <= '0;
      occ_in_r    <= '0;
      occ_quad_r  <= '0;
      occ_half_r  <= '0;
      occ_sum_r   <= '0;
      claimed_r   <= '0;
      global_ok_r <= 1'b0;
      reo_ok_r    <= 1'b0;
    end else begin
      occ_in_r <= i_port_occupancy;
      for (int unsigned port = 0; port < EGR_PORTS; port++) begin
        eligible_r[port] <= !busy_r[port] && (tokens_r[port] >= TOKENS_CREDIT) &&
                            (rsv_port_ready[port] || (|active[port*CLASSES+:CLASSES])) &&
                            limit_ok_r[port] &&
                            ((SUM_W'(occ_in_r[port]) + SUM_W'(exposure[port])) <= limit_r[port]);
      end
      for (int unsigned quad = 0; quad < 8; quad++) begin
        occ_quad_r[quad] <= (OCC_W + 2)'(occ_in_r[quad*4]) + (OCC_W + 2)'(occ_in_r[quad*4+1]) +
                            (OCC_W + 2)'(occ_in_r[quad*4+2]) + (OCC_W + 2)'(occ_in_r[quad*4+3]);
      end
      for (int unsigned half = 0; half < 2; half++) begin
        occ_half_r[half] <= (OCC_W + 4)'(occ_quad_r[half*4]) + (OCC_W + 4)'(occ_quad_r[half*4+1]) +
                            (OCC_W + 4)'(occ_quad_r[half*4+2]) + (OCC_W + 4)'(occ_quad_r[half*4+3]);
      end
      occ_sum_r <= EXP_W'(occ_half_r[0]) + EXP_W'(occ_half_r[1]);
      claimed_r <= SUM_W'(exposure_total) + SUM_W'(pend_r);
      reo_ok_r <= (i_reo_free_slots >= (SLOT_W + 1)'(REO_LOW));
      global_ok_r <= init_done && reo_ok_r &&
                     ((credit_count + inflight_r) < CREDIT_CNT_W'(CREDIT_DEPTH)) &&
                     ((SUM_W'(occ_sum_r) + claimed_r) <= global_limit_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Port choice
  // ---------------------------------------------------------------------------

  // A decision starts at most every other cycle, so the registered checks
  // above always include the decision before it.
  logic                 arb_valid;
  logic [EGR_PORTS-1:0] arb_grant;
  logic [   PORT_W-1:0] arb_index;
  logic                 start;
  logic                 start_last_r;

  pk_rr_arb #(
    .N(EGR_PORTS)
  ) u_port_arb (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_req    (eligible_r & ~busy_r),
    .i_advance(start),
    .o_valid  (arb_valid),
    .o_grant  (arb_grant),
    .o_index  (arb_index)
  );

  assign start = arb_valid && global_ok_r && !start_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_last_r    <= 1'b0;
      busy_r          <= '0;
      pend_r          <= '0;
      inflight_r      <= '0;
      release_valid_r <= 1'b0;
    end else begin
      start_last_r <= start;
      release_valid_r <= done_dec.valid;
      if (release_valid_r) begin
        busy_r[release_port_r] <= 1'b0;
      end
      if (start) begin
        busy_r[arb_index] <= 1'b1;
      end
      pend_r     <= pend_r + (start ? charge_r : '0) - (release_valid_r ? charge_r : '0);
      inflight_r <= inflight_r + CREDIT_CNT_W'(start) - CREDIT_CNT_W'(release_valid_r);
    end
  end

  // The accounting applies a credit's charge one cycle after its answer, so
  // the port and its reserved charge are released one cycle later too
  always_ff @(posedge i_clk) begin
    release_port_r <= done_dec.port;
  end

  // ---------------------------------------------------------------------------
  // Class choice
  // ---------------------------------------------------------------------------

  // Reserved flows of the port with a credit of tokens go first. Otherwise
  // DWRR over the active classes: the class at the pointer is served while
  // its deficit covers a credit, and moving on adds the next class's quantum.
  logic [EGR_PORTS-1:0][CLASSES-1:0][DEF_W-1:0] deficit_r;
  logic [EGR_PORTS-1:0][   TC_W-1:0]            ptr_r;
  logic [   FLOW_W-1:0]                         rsv_ptr_r;

  logic                                         d1_valid_r;
  logic [   PORT_W-1:0]                         d1_port_r;
  logic                                         d2_valid_r;
  logic [   PORT_W-1:0]                         d2_port_r;
  logic [  CLASSES-1:0]                         d2_act_r;
  logic [  CLASSES-1:0][  DEF_W-1:0]            d2_def_r;
  logic [     TC_W-1:0]                         d2_ptr_r;
  logic [    FLOWS-1:0]                         d2_rsv_mask_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d1_valid_r <= 1'b0;
      d2_valid_r <= 1'b0;
    end else begin
      d1_valid_r <= start;
      d2_valid_r <= d1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    d1_port_r <= arb_index;
    d2_port_r <= d1_port_r;
    d2_act_r  <= active[d1_port_r*CLASSES+:CLASSES];
    d2_def_r  <= deficit_r[d1_port_r];
    d2_ptr_r  <= ptr_r[d1_port_r];
    for (int unsigned flow = 0; flow < FLOWS; flow ++) begin
      d2_rsv_mask_r[flow] <= flow_ready[flow] && (flow_qid[flow][QID_W-1-:PORT_W] == d1_port_r);
    end
  end

  logic                          rsv_found;
  logic [ FLOW_W-1:0]            rsv_flow;
  logic                          rsv_search_valid;
  logic                          dwrr_pick;
  logic [   TC_W-1:0]            dwrr_tc;
  logic [   TC_W-1:0]            dwrr_ptr;
  logic [CLASSES-1:0][DEF_W-1:0] dwrr_def;

  pk_find_next #(
    .N       (FLOWS),
    .PIPELINE(0)
  ) u_rsv_find (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(d2_valid_r),
    .i_vec  (d2_rsv_mask_r),
    .i_start(rsv_ptr_r),
    .o_valid(rsv_search_valid),
    .o_found(rsv_found),
    .o_index(rsv_flow)
  );

  always_comb begin
    logic             moved;
    logic [ TC_W-1:0] next_tc;
    logic [ TC_W-1:0] candidate;
    logic [DEF_W-1:0] sum;

    dwrr_pick = 1'b0;
    dwrr_tc   = d2_ptr_r;
    dwrr_ptr  = d2_ptr_r;
    dwrr_def  = d2_def_r;
    moved     = 1'b0;
    next_tc   = d2_ptr_r;
    candidate = d2_ptr_r;
    sum       = '0;

    for (int unsigned tc = 0; tc < CLASSES; tc++) begin
      if (!d2_act_r[tc]) begin
        dwrr_def[tc] = '0;
      end
    end

    if (d2_act_r[d2_ptr_r] && (d2_def_r[d2_ptr_r] >= DEF_CREDIT)) begin
      dwrr_pick = 1'b1;
    end else if (|d2_act_r) begin
      // Next active class after the pointer, the pointer itself last
      for (int unsigned step = CLASSES; step >= 1; step--) begin
        candidate = d2_ptr_r + TC_W'(step);
        if (d2_act_r[candidate]) begin
          next_tc = candidate;
          moved   = 1'b1;
        end
      end
      sum               = dwrr_def[next_tc] + DEF_W'(i_cfg.quantum[next_tc]);
      dwrr_def[next_tc] = sum;
      dwrr_ptr          = next_tc;
      dwrr_tc           = next_tc;
      dwrr_pick         = moved && (sum >= DEF_CREDIT);
    end
  end

  // ---------------------------------------------------------------------------
  // Source choice
  // ---------------------------------------------------------------------------

  logic [QUEUES-1:0][SRC_W-1:0] rr_r;
  dec_t                         d3_r;
  dec_t                         d4_r;
  dec_t                         d5_r;
  logic [ SRC_W-1:0]            d4_rr_r;
  logic [ SRC_W-1:0]            d5_rr_r;
  dec_t                         d6_r;
  dec_t                         d6;
  dec_t                         tail_r    [ISSUE_LATENCY];
  logic                         src_valid;
  logic                         src_found;
  logic [ SRC_W-1:0]            src_index;

  always_ff @(posedge i_clk) begin
    d3_r.valid <= d2_valid_r;
    d3_r.port  <= d2_port_r;
    d3_r.flow  <= rsv_flow;
    d3_r.fail  <= 1'b0;
    if (rsv_found) begin
      d3_r.pick <= PICK_RESERVED;
      d3_r.tc   <= flow_qid[rsv_flow][TC_W-1:0];
      d3_r.src  <= flow_src[rsv_flow];
    end else begin
      d3_r.pick <= dwrr_pick ? PICK_SHARED : PICK_NONE;
      d3_r.tc   <= dwrr_tc;
      d3_r.src  <= '0;
    end
    d4_r    <= d3_r;
    d4_rr_r <= rr_r[{d3_r.port, d3_r.tc}];
    d5_r    <= d4_r;
    d5_rr_r <= d4_rr_r;
    d6_r    <= d5_r;
    if (!i_rst_n) begin
      d3_r.valid <= 1'b0;
      d4_r.valid <= 1'b0;
      d5_r.valid <= 1'b0;
      d6_r.valid <= 1'b0;
    end
  end

  assign b_rd_valid = d3_r.valid && (d3_r.pick == PICK_SHARED);
  assign b_rd_qid   = {d3_r.port, d3_r.tc};

  pk_find_next #(
    .N       (DEVICES),
    .PIPELINE(1)
  ) u_src_find (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(d5_r.valid),
    .i_vec  (b_rd_word),
    .i_start(d5_rr_r),
    .o_valid(src_valid),
    .o_found(src_found),
    .o_index(src_index)
  );

  // A device between its reset and the end of its walk gets no credit, so
  // nothing issued to it escapes the write-off
  always_comb begin
    d6 = d6_r;
    if (d6_r.pick == PICK_SHARED) begin
      d6.src  = src_index;
      d6.fail = !src_found;
    end else if (d6_r.pick == PICK_NONE) begin
      d6.fail = 1'b1;
    end
    if (reset_block_r[d6.src]) begin
      d6.fail = 1'b1;
    end
  end

  assign issue_valid = d6.valid && !d6.fail;
  assign issue_key   = {d6.port, d6.tc, d6.src};

  // ---------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    tail_r[0] <= d6;
    for (int unsigned stage = 1; stage < ISSUE_LATENCY; stage++) begin
      tail_r[stage] <= tail_r[stage-1];
    end
    if (!i_rst_n) begin
      for (int unsigned stage = 0; stage < ISSUE_LATENCY; stage++) begin
        tail_r[stage].valid <= 1'b0;
      end
    end
  end

  // The accounting answers exactly when the decision reaches the end
  assign done_dec = tail_r[ISSUE_LATENCY-1];
  assign done_ok = done_dec.valid && !done_dec.fail && issue_ok;

  assign consume_valid = done_ok && (done_dec.pick == PICK_RESERVED);
  assign consume_flow = done_dec.flow;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deficit_r <= '0;
      ptr_r     <= '0;
      rsv_ptr_r <= '0;
    end else begin
      if (d2_valid_r && !rsv_found) begin
        deficit_r[d2_port_r] <= dwrr_def;
        ptr_r[d2_port_r]     <= dwrr_ptr;
      end
      if (done_ok && (done_dec.pick == PICK_SHARED)) begin
        deficit_r[done_dec.port][done_dec.tc] <= deficit_r[done_dec.port][done_dec.tc] - DEF_CREDIT;
      end
      if (consume_valid) begin
        rsv_ptr_r <= done_dec.flow + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_r <= '0;
    end else if (done_ok && (done_dec.pick == PICK_SHARED)) begin
      rr_r[{done_dec.port, done_dec.tc}] <= done_dec.src + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Credit output
  // ---------------------------------------------------------------------------

  peer_msg_t credit;
  logic      credit_valid;
  logic      credit_push_ready;

  // Credit message
  always_comb begin
    credit                 = '0;
    credit.peer[SRC_W-1:0] = done_dec.src;
    credit.msg.msg_type    = MSG_CREDIT;
    credit.msg.port        = done_dec.port;
    credit.msg.tc          = done_dec.tc;
    credit.msg.arg         = 32'd1;
  end

  pk_fifo #(
    .WIDTH($bits(peer_msg_t)),
    .DEPTH(CREDIT_DEPTH)
  ) u_credit_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(done_ok),
    .o_ready(credit_push_ready),
    .i_data (credit),
    .o_valid(credit_valid),
    .i_ready(i_credit_ready && i_rst_n),
    .o_data (o_credit),
    .o_count(credit_count)
  );

  assign o_credit_valid = credit_valid && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_stats <= '0;
    end else begin
      o_stats.credit_issued   <= done_ok;
      o_stats.credit_returned <= ret_push;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // The configuration carries every unit's fields, and this unit reads only
  // its own. The search valids repeat the stage valids.
  logic unused;
  assign unused = ^{i_cfg, msg, rsv_search_valid, src_valid, arb_grant, ret_count};
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_credit_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_ok |-> credit_push_ready)
  else $error("pk_egr_sched: credit FIFO overflow");

  a_issue_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (done_dec.valid && !done_dec.fail) |-> issue_done)
  else $error("pk_egr_sched: accounting answer out of step with the decision");

  a_one_decision_per_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !busy_r[arb_index])
  else $error("pk_egr_sched: second decision for a busy port");

  a_tokens_cover_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_ok |-> (tokens_r[done_dec.port] >= TOKENS_CREDIT))
  else $error("pk_egr_sched: credit issued beyond the port rate");

  a_deficit_covers_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (done_ok && (done_dec.pick == PICK_SHARED)) |-> (deficit_r[done_dec.port][done_dec.tc] >= DEF_CREDIT))
  else $error("pk_egr_sched: shared credit issued without deficit");

  a_credit_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_credit_valid && !i_credit_ready) |=> (o_credit_valid && $stable(
      o_credit
  )))
  else $error("pk_egr_sched: credit message changed before it was taken");

  a_message_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_ctl_msg_valid && !o_ctl_msg_ready) |=> (i_ctl_msg_valid && $stable(
      i_ctl_msg
  )))
  else $error("pk_egr_sched: control message changed while waiting");
`endif

endmodule
