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
  localparam int unsigned PAGES_W = EXP_W - 8 + 2;
  localparam int unsigned CAPACITY = BUILD.egr_pages * PAGE_BYTES;
  localparam int unsigned HOLDERS = 1 << $clog2((CAPACITY + CREDIT_BYTES - 1) / CREDIT_BYTES);
  localparam int unsigned SETTLE_DEPTH = 2 * HOLDERS;
  localparam int unsigned CLEAR_DEPTH = 4;
  localparam int unsigned REO_LOW = BUILD.reo_slots / 16;
  localparam int unsigned TOKEN_W = 18;
  localparam int unsigned DEF_W = 17;
  localparam int unsigned CREDIT_DEPTH = 8;
  localparam int unsigned CREDIT_CNT_W = $clog2(CREDIT_DEPTH + 1);
  localparam int unsigned ISSUE_LATENCY = 8;
  localparam int unsigned RESET_DELAY = 8;
  localparam int unsigned STAMP_W = 16;

  localparam logic [TOKEN_W-1:0] TOKENS_CREDIT = TOKEN_W'(CREDIT_BYTES * 32);
  localparam logic [TOKEN_W-1:0] TOKENS_CAP = TOKEN_W'(2 * CREDIT_BYTES * 32);
  localparam logic [DEF_W-1:0] DEF_CREDIT = DEF_W'(CREDIT_BYTES);

  typedef enum logic [1:0] {
    PICK_NONE     = 2'd0,
    PICK_RESERVED = 2'd1,
    PICK_SHARED   = 2'd2
  } pick_e;

  // One decision after its class is known
  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] port;
    pick_e             pick;
    logic [TC_W-1:0]   tc;
    logic [SRC_W-1:0]  src;
    logic [FLOW_W-1:0] flow;
    logic              fail;
    logic              single;
  } dec_t;

  // DWRR deficits of one port
  typedef struct packed {
    logic [CLASSES-1:0][DEF_W-1:0] deficit;
  } dwrr_t;

  // A settle waiting for its time
  typedef struct packed {
    logic                      generation;
    logic [STAMP_W-1:0]        stamp;
    logic [KEY_W-1:0]          key;
    logic [CREDIT_COUNT_W-1:0] count;
    logic [31:0]               balance;
  } settle_t;

  // ---------------------------------------------------------------------------
  // Sub-units
  // ---------------------------------------------------------------------------

  logic               reset_known;
  logic               b_op_valid;
  logic [  QID_W-1:0] b_op_qid;
  logic [  SRC_W-1:0] b_op_src;
  logic               b_op_write;
  logic               b_op_on;
  logic               b_op_single;
  logic               b_op_walk;
  logic               b_op_clear;
  logic               b_rd_valid;
  logic [  QID_W-1:0] b_rd_qid;
  logic [DEVICES-1:0] b_rd_word;
  logic [DEVICES-1:0] b_rd_single;

  // Conditional clears after credits to sources whose ON said one credit
  // covers the lack
  typedef struct packed {
    logic              generation;
    logic [SRC_W-1:0]  src;
    logic [PORT_W-1:0] port;
    logic [TC_W-1:0]   tc;
  } clear_t;

  clear_t             clear_in;
  clear_t             clear_head;
  logic               clear_push;
  logic               clear_push_ready;
  logic               clear_valid;
  logic               clear_old;
  logic [$clog2(CLEAR_DEPTH+1)-1:0] clear_count;
  logic [ QUEUES-1:0] active;
  logic               evt_valid;
  logic [  QID_W-1:0] evt_qid;
  logic [  SRC_W-1:0] evt_src;
  logic               evt_on;

  pk_egr_sched_bitmap #(
    .BUILD(BUILD)
  ) u_bitmap (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_op_valid   (b_op_valid),
    .i_op_qid     (b_op_qid),
    .i_op_src     (b_op_src),
    .i_op_write   (b_op_write),
    .i_op_on      (b_op_on),
    .i_op_single  (b_op_single),
    .i_op_walk    (b_op_walk),
    .i_op_clear   (b_op_clear),
    .i_reset_valid(reset_known),
    .i_reset_src  (i_peer_reset_dev[SRC_W-1:0]),
    .i_rd_valid   (b_rd_valid),
    .i_rd_qid     (b_rd_qid),
    .o_rd_word    (b_rd_word),
    .o_rd_single  (b_rd_single),
    .o_active     (active),
    .o_evt_valid  (evt_valid),
    .o_evt_qid    (evt_qid),
    .o_evt_src    (evt_src),
    .o_evt_on     (evt_on)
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
    .i_reset_valid  (reset_known),
    .i_reset_dev    (i_peer_reset_dev),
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

  logic                                 issue_slot;
  logic                                 issue_right;
  logic                                 issue_valid;
  logic [         KEY_W-1:0]            issue_key;
  logic                                 issue_done;
  logic                                 issue_ok;
  logic [CREDIT_COUNT_W-1:0]            issue_count;
  logic                                 ret_valid;
  logic                                 ret_ready;
  logic [         KEY_W-1:0]            ret_key;
  logic [              31:0]            ret_bytes;
  logic                                 settle_valid;
  logic                                 settle_ready;
  settle_t                              settle_head;
  logic                                 walk_acct_valid;
  logic                                 walk_acct_ready;
  logic [         KEY_W-1:0]            walk_acct_key;
  logic                                 round_r;
  logic                                 probes_on_r;
  logic                                 probe_ready;
  logic                                 probe_valid;
  logic [         KEY_W-1:0]            probe_key;
  logic [CREDIT_COUNT_W-1:0]            probe_count;
  logic                                 account_ready;
  logic [       DEVICES-1:0]            reset_block_r;
  logic [     EGR_PORTS-1:0][EXP_W-1:0] exposure;
  logic [         EXP_W-1:0]            exposure_total;
  logic                                 settled;
  logic                                 settle_stale;
  logic [              22:0]            settled_bytes;

  pk_egr_sched_account #(
    .BUILD(BUILD)
  ) u_account (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_cfg           (i_cfg),
    .i_arrival_valid (i_arrival_valid),
    .i_arrival       (i_arrival),
    .i_issue_slot    (issue_slot),
    .i_issue_valid   (issue_valid),
    .i_issue_key     (issue_key),
    .i_issue_right   (issue_right),
    .o_issue_done    (issue_done),
    .o_issue_ok      (issue_ok),
    .o_issue_count   (issue_count),
    .i_return_valid  (ret_valid),
    .o_return_ready  (ret_ready),
    .i_return_key    (ret_key),
    .i_return_bytes  (ret_bytes),
    .i_settle_valid  (settle_valid),
    .o_settle_ready  (settle_ready),
    .i_settle_key    (settle_head.key),
    .i_settle_count  (settle_head.count),
    .i_settle_balance(settle_head.balance),
    .i_reset_valid   (walk_acct_valid),
    .o_reset_ready   (walk_acct_ready),
    .i_reset_key     (walk_acct_key),
    .i_block         (reset_block_r),
    .i_probe_round   (round_r),
    .i_probe_enable  (probes_on_r),
    .i_probe_ready   (probe_ready),
    .o_probe_valid   (probe_valid),
    .o_probe_key     (probe_key),
    .o_probe_count   (probe_count),
    .o_init_done     (account_ready),
    .o_exposure      (exposure),
    .o_total         (exposure_total),
    .o_settled       (settled),
    .o_settle_stale  (settle_stale),
    .o_settled_bytes (settled_bytes)
  );

  // ---------------------------------------------------------------------------
  // Control messages
  // ---------------------------------------------------------------------------

  // Messages wait in a two-entry queue, so that the ready output comes from
  // a flop. Each takes its device's reset generation as it enters, so a
  // settle that arrived before a peer reset is dropped as before. An entry
  // is also marked stale by every reset of its device while it waits, and a
  // stale flow status is dropped, because it belongs to the old session.
  typedef struct packed {
    logic      generation;
    peer_msg_t message;
  } msg_entry_t;

  logic       [DEVICES-1:0] generation_r;
  logic                     in_ready_r;
  logic                     in_push;
  logic                     in_hit;
  logic                     head_valid;
  msg_entry_t               head;
  logic                     head_stale;
  logic                     head_pop;
  logic                     head_ready;
  msg_entry_t               in_entry;
  msg_entry_t [        1:0] slot_r;
  msg_entry_t [        1:0] slot_nxt;
  logic       [        1:0] slot_valid_r;
  logic       [        1:0] slot_valid_nxt;
  logic       [        1:0] slot_stale_r;
  logic       [        1:0] slot_stale_nxt;
  logic       [        1:0] slot_hit;

  assign in_entry.generation = generation_r[i_ctl_msg.peer[SRC_W-1:0]];
  assign in_entry.message    = i_ctl_msg;
  assign in_push             = i_ctl_msg_valid && in_ready_r;
  assign in_hit              = reset_known && (i_ctl_msg.peer == i_peer_reset_dev);
  assign slot_hit[0]         = reset_known && (slot_r[0].message.peer == i_peer_reset_dev);
  assign slot_hit[1]         = reset_known && (slot_r[1].message.peer == i_peer_reset_dev);
  assign head                = slot_r[0];
  assign head_valid          = slot_valid_r[0];
  assign head_stale          = slot_stale_r[0];

  always_comb begin
    slot_nxt       = slot_r;
    slot_valid_nxt = slot_valid_r;
    slot_stale_nxt = slot_stale_r | slot_hit;
    if (head_pop) begin
      slot_nxt[0]       = slot_r[1];
      slot_valid_nxt[0] = slot_valid_r[1];
      slot_stale_nxt[0] = slot_stale_r[1] || slot_hit[1];
      slot_valid_nxt[1] = 1'b0;
    end
    if (in_push) begin
      if (!slot_valid_nxt[0]) begin
        slot_nxt[0]       = in_entry;
        slot_valid_nxt[0] = 1'b1;
        slot_stale_nxt[0] = in_hit;
      end else begin
        slot_nxt[1]       = in_entry;
        slot_valid_nxt[1] = 1'b1;
        slot_stale_nxt[1] = in_hit;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
      in_ready_r   <= 1'b1;
    end else begin
      slot_valid_r <= slot_valid_nxt;
      in_ready_r   <= !slot_valid_nxt[1];
    end
  end

  always_ff @(posedge i_clk) begin
    slot_r       <= slot_nxt;
    slot_stale_r <= slot_stale_nxt;
  end

  assign o_ctl_msg_ready = i_rst_n && in_ready_r;

  ctrl_msg_t       msg;
  logic            msg_known;
  logic            msg_flow;
  logic            msg_return;
  logic            msg_settle;
  logic            msg_take;
  logic            ret_push;
  logic            ret_push_ready;
  logic            walk_b;
  logic      [2:0] ret_count;

  assign msg = head.message.msg;
  assign msg_known = ({1'b0, head.message.peer} < (DEV_W + 1)'(DEVICES));
  assign msg_flow = (msg.msg_type == MSG_FLOW_STATUS);
  assign msg_return = (msg.msg_type == MSG_CREDIT_RET);
  assign msg_settle = (msg.msg_type == MSG_CREDIT_SETTLE);

  // Conditional clears go first on the bitmap port, then the reset walker
  // and reserved-flow refreshes. A clear comes at most every other cycle, so
  // a walker step waits one cycle at most. Other message types are not for
  // this unit and are dropped.
  assign refresh_take = refresh_valid && !walk_b && !clear_valid;
  assign head_ready = msg_flow   ? (!walk_b && !refresh_valid && !clear_valid) :
                      msg_return ? ret_push_ready : 1'b1;
  assign head_pop = head_valid && head_ready;
  assign msg_take = head_pop && msg_known;
  assign ret_push = msg_take && msg_return;

  always_comb begin
    b_op_valid = 1'b0;
    b_op_qid   = {msg.port, msg.tc};
    b_op_src   = head.message.peer[SRC_W-1:0];
    b_op_write = 1'b1;
    b_op_on     = msg.on;
    b_op_single = msg.arg[STATUS_ARG_SINGLE];
    b_op_walk   = 1'b0;
    b_op_clear  = 1'b0;
    if (clear_valid) begin
      b_op_valid = !clear_old;
      b_op_qid   = {clear_head.port, clear_head.tc};
      b_op_src   = clear_head.src;
      b_op_on    = 1'b0;
      b_op_clear = 1'b1;
    end else if (walk_b) begin
      b_op_valid = 1'b1;
      b_op_qid   = walk_acct_key[KEY_W-1:SRC_W];
      b_op_src   = walk_dev_r[SRC_W-1:0];
      b_op_on    = 1'b0;
      b_op_walk  = 1'b1;
    end else if (refresh_take) begin
      b_op_valid = 1'b1;
      b_op_qid   = refresh_qid;
      b_op_src   = refresh_src;
      b_op_write = 1'b0;
    end else if (msg_take && msg_flow && !head_stale) begin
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
    .i_data ({msg.port, msg.tc, head.message.peer[SRC_W-1:0], msg.arg}),
    .o_valid(ret_valid),
    .i_ready(ret_ready),
    .o_data ({ret_key, ret_bytes}),
    .o_count(ret_count)
  );

  // ---------------------------------------------------------------------------
  // Settles
  // ---------------------------------------------------------------------------

  // A settle waits settle_wait cycles from its arrival, so that everything
  // its source sent before it has arrived or is lost. A settle of a device
  // reset since its arrival is dropped, and one that finds the queue full is
  // dropped too, because the next probe round asks again.
  //
  // Two resets of one device bring its generation bit back, so the queue
  // also keeps a fence at the latest reset. A queued settle ahead of the
  // fence whose device was reset while the fence stood is dropped as well.
  // A negative credit return sets the fence for its device in the same way.
  // It comes only from a VOQ_ATTR write at the source, and a settle sent
  // before it states a balance that the return has since written off, so
  // applying that settle would take the return back.
  logic [     STAMP_W-1:0] now_r;
  logic [     STAMP_W-1:0] settle_wait_r;
  logic                    settle_push;
  logic                    settle_push_ready;
  settle_t                 settle_in;
  logic                    settle_head_valid;
  logic                    settle_due_r;
  logic                    settle_old;
  logic                    settle_pop;
  logic                    settle_refused;
  logic                    settle_head_fenced;
  logic [$clog2(SETTLE_DEPTH+1)-1:0] settle_count;

  always_ff @(posedge i_clk) begin
    settle_wait_r <= i_cfg.settle_wait;
  end

  assign settle_in.generation = head.generation;
  assign settle_in.stamp      = now_r;
  assign settle_in.key        = {msg.port, msg.tc, head.message.peer[SRC_W-1:0]};
  assign settle_in.count      = {msg.reserved_tc, msg.tag};
  assign settle_in.balance    = msg.arg;
  assign settle_push          = msg_take && msg_settle && probes_on_r;
  assign settle_refused       = (msg_take && msg_settle && !(probes_on_r && settle_push_ready));

  pk_fifo_ram #(
    .WIDTH       ($bits(settle_t)),
    .DEPTH       (SETTLE_DEPTH),
    .FORCE_MACROS(1'b1)
  ) u_settle_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(settle_push),
    .o_ready(settle_push_ready),
    .i_data (settle_in),
    .o_valid(settle_head_valid),
    .i_ready(settle_pop),
    .o_data (settle_head),
    .o_count(settle_count)
  );

  assign settle_old   = (generation_r[settle_head.key[SRC_W-1:0]] != settle_head.generation) ||
                        reset_block_r[settle_head.key[SRC_W-1:0]] || settle_head_fenced;
  assign settle_valid = settle_due_r && !settle_old;
  assign settle_pop   = settle_due_r && (settle_old || settle_ready);

  // The head is found due one cycle after it is at the head
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r        <= '0;
      settle_due_r <= 1'b0;
    end else begin
      now_r        <= now_r + 1'b1;
      settle_due_r <= settle_head_valid && !settle_pop &&
                      ((now_r - settle_head.stamp) >= settle_wait_r);
    end
  end

  // Probe rounds last settle_wait cycles. Without a wait there are no probes
  // and no settles.
  logic [STAMP_W-1:0] round_timer_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      round_r       <= 1'b0;
      round_timer_r <= '0;
      probes_on_r   <= 1'b0;
    end else begin
      probes_on_r <= (settle_wait_r != '0);
      if (round_timer_r >= settle_wait_r) begin
        round_timer_r <= '0;
        round_r       <= !round_r;
      end else begin
        round_timer_r <= round_timer_r + 1'b1;
      end
    end
  end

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

  assign reset_known = i_peer_reset_valid && ({1'b0, i_peer_reset_dev} < (DEV_W + 1)'(DEVICES));
  assign walk_rsv_needed = ({1'b0, walk_step_r} < (QID_W + 1)'(FLOWS));
  assign walk_b = (walk_state_r == WALK_STEP) && !walk_b_done_r && !clear_valid;
  assign walk_acct_valid = (walk_state_r == WALK_STEP) && !walk_acct_done_r;
  assign walk_acct_key = {walk_step_r, walk_dev_r[SRC_W-1:0]};
  assign walk_rsv_valid = (walk_state_r == WALK_STEP) && !walk_rsv_done_r && walk_rsv_needed;
  assign walk_rsv_flow = walk_step_r[FLOW_W-1:0];
  assign walk_step_done  = (walk_state_r == WALK_STEP) && (walk_b_done_r || walk_b) &&
                           (walk_acct_done_r || walk_acct_ready) &&
                           (walk_rsv_done_r || !walk_rsv_needed || walk_rsv_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_state_r     <= WALK_IDLE;
      reset_pending_r  <= '0;
      reset_block_r    <= '0;
      generation_r     <= '0;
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
            // A device reset again during its walk stays blocked until the
            // walk that is still due for it has ended
            if (walk_step_r == QID_W'(QUEUES - 1)) begin
              walk_state_r                         <= WALK_IDLE;
              reset_block_r[walk_dev_r[SRC_W-1:0]] <= reset_pending_r[walk_dev_r[SRC_W-1:0]];
            end
          end else begin
            walk_b_done_r    <= walk_b_done_r || walk_b;
            walk_acct_done_r <= walk_acct_done_r || walk_acct_ready;
            walk_rsv_done_r  <= walk_rsv_done_r || (walk_rsv_valid && walk_rsv_ready);
          end
        end
        default: begin
          walk_state_r <= WALK_IDLE;
        end
      endcase
      if (reset_known) begin
        reset_pending_r[i_peer_reset_dev[SRC_W-1:0]] <= 1'b1;
        reset_block_r[i_peer_reset_dev[SRC_W-1:0]]   <= 1'b1;
        generation_r[i_peer_reset_dev[SRC_W-1:0]]    <= !generation_r[i_peer_reset_dev[SRC_W-1:0]];
      end
    end
  end

  // Settle fence
  localparam int unsigned FENCE_W = $clog2(SETTLE_DEPTH) + 1;

  logic [FENCE_W-1:0] settle_pushed_r;
  logic [FENCE_W-1:0] settle_popped_r;
  logic [FENCE_W-1:0] settle_pushed_nxt;
  logic [FENCE_W-1:0] settle_popped_nxt;
  logic [FENCE_W-1:0] settle_fence_r;
  logic               settle_fence_on_r;
  logic [DEVICES-1:0] settle_fenced_r;
  logic               debt_return;

  assign debt_return        = ret_push && msg.arg[31];
  assign settle_pushed_nxt  = settle_pushed_r + FENCE_W'(settle_push && settle_push_ready);
  assign settle_popped_nxt  = settle_popped_r + FENCE_W'(settle_pop);
  assign settle_head_fenced = settle_fence_on_r && settle_fenced_r[settle_head.key[SRC_W-1:0]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_pushed_r   <= '0;
      settle_popped_r   <= '0;
      settle_fence_r    <= '0;
      settle_fence_on_r <= 1'b0;
      settle_fenced_r   <= '0;
    end else begin
      settle_pushed_r <= settle_pushed_nxt;
      settle_popped_r <= settle_popped_nxt;
      if (reset_known || debt_return) begin
        settle_fence_r    <= settle_pushed_nxt;
        settle_fence_on_r <= (settle_pushed_nxt != settle_popped_nxt);
        if (!settle_fence_on_r) begin
          settle_fenced_r <= '0;
        end
        if (reset_known) begin
          settle_fenced_r[i_peer_reset_dev[SRC_W-1:0]] <= 1'b1;
        end
        if (debt_return) begin
          settle_fenced_r[head.message.peer[SRC_W-1:0]] <= 1'b1;
        end
      end else if (settle_fence_on_r && (settle_popped_nxt == settle_fence_r)) begin
        settle_fence_on_r <= 1'b0;
        settle_fenced_r   <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Clearing of the DWRR and pointer tables after reset
  // ---------------------------------------------------------------------------

  logic             table_init_r;
  logic [QID_W-1:0] table_addr_r;
  logic             init_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_init_r <= 1'b1;
      table_addr_r <= '0;
    end else if (table_init_r) begin
      table_addr_r <= table_addr_r + 1'b1;
      if (table_addr_r == QID_W'(QUEUES - 1)) begin
        table_init_r <= 1'b0;
      end
    end
  end

  assign init_done = account_ready && !table_init_r;

  // ---------------------------------------------------------------------------
  // Port shapers and eligibility
  // ---------------------------------------------------------------------------

  logic [   EGR_PORTS-1:0][TOKEN_W-1:0] tokens_r;
  logic [   EGR_PORTS-1:0]              busy_r;
  logic [   EGR_PORTS-1:0]              eligible_r;
  logic [   EGR_PORTS-1:0]              room_r;
  logic [       EXP_W-1:0]              charge_r;
  logic [       EXP_W+7:0]              credit_scaled;
  logic [     PAGES_W-1:0]              global_limit_r;
  logic [     PAGES_W-1:0]              charge_pages_r;
  logic [     PAGES_W-1:0]              margin_pages_r;
  logic [   EGR_PORTS-1:0][OCC_W-9:0]   occ_in;
  logic [            15:0][OCC_W-8:0]   occ_pair_r;
  logic [             3:0][OCC_W-6:0]   occ_octet_r;
  logic [     PAGES_W-1:0]              occ_sum_r;
  logic [     PAGES_W-1:0]              claimed_r;
  logic [       EXP_W-1:0]              pend_r;
  logic [CREDIT_CNT_W-1:0]              inflight_r;
  logic [CREDIT_CNT_W-1:0]              credit_count;
  logic                                 global_ok_r;
  logic                                 reo_ok_r;
  dec_t                                 done_dec;
  logic                                 release_valid_r;
  logic [      PORT_W-1:0]              release_port_r;
  logic                                 done_ok;

  // A credit can add at most K x 2,048 plus one largest packet to its port's
  // charge. Checks count in pages and round the occupancy and the charge up
  // by a page each. The global limit keeps a second charge because its
  // inputs can lag one decision.
  assign credit_scaled = ((EXP_W + 8)'(CREDIT_BYTES) << (i_cfg.page_factor[2:0] + 3'd3)) +
                         (i_cfg.page_factor[8] ?
                          ((EXP_W + 8)'(CREDIT_BYTES) << (i_cfg.page_factor[6:4] + 3'd3)) : '0);

  always_ff @(posedge i_clk) begin
    charge_r       <= EXP_W'(credit_scaled >> 3) + EXP_W'(MAX_PKT_BYTES);
    charge_pages_r <= PAGES_W'(charge_r[EXP_W-1:8]) + PAGES_W'(1'b1);
    margin_pages_r <= charge_pages_r + PAGES_W'(2'd2);
    global_limit_r <= PAGES_W'(CAPACITY / PAGE_BYTES) - (charge_pages_r << 1) -
                      PAGES_W'(EGR_PORTS + 2);
  end

  // Port shapers. Four fill lanes each serve eight ports in turn, adding
  // eight times the port's rate, so four adders serve all ports and the
  // rates are registered first. Tokens count 1/32 bytes, so a fill adds the
  // 8.8 rate as it is and a credit only lowers the top two bits. A credit
  // is only marked spent at its commit, and the port's next fill takes it
  // off, so every token register has a single writer. Eligibility counts a
  // spent credit as already taken.
  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_PORTS = EGR_PORTS / LANES;

  // The turn is one-hot, for the write enables of the shapers and for the
  // AND-OR reads of each lane
  logic [LANE_PORTS-1:0]                   fill_turn_r;
  logic [LANE_PORTS-1:0]                   fill_next;
  logic [     LANES-1:0][            15:0] fill_rate_r;
  logic [     LANES-1:0][            15:0] fill_rate_next;
  logic [     LANES-1:0][     TOKEN_W-1:0] fill_value;
  logic [ EGR_PORTS-1:0]                   spent_r;
  logic [ EGR_PORTS-1:0]                   tokens_ok;

  assign fill_next = {fill_turn_r[LANE_PORTS-2:0], fill_turn_r[LANE_PORTS-1]};

  // Fill of each lane
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [TOKEN_W-1:0] current;
      logic               spent;
      logic [TOKEN_W:0]   sum;
      current              = '0;
      spent                = 1'b0;
      fill_rate_next[lane] = '0;
      for (int unsigned turn = 0; turn < LANE_PORTS; turn++) begin
        current              = current | (tokens_r[turn*LANES+lane] & {TOKEN_W{fill_turn_r[turn]}});
        spent                = spent | (spent_r[turn*LANES+lane] && fill_turn_r[turn]);
        fill_rate_next[lane] = fill_rate_next[lane] |
                               (i_cfg.port_rate[turn*LANES+lane] & {16{fill_next[turn]}});
      end
      current[TOKEN_W-1-:2] = current[TOKEN_W-1-:2] - {1'b0, spent};
      sum              = (TOKEN_W + 1)'(current) + (TOKEN_W + 1)'(fill_rate_r[lane]);
      fill_value[lane] = (sum > (TOKEN_W + 1)'(TOKENS_CAP)) ? TOKENS_CAP : TOKEN_W'(sum);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tokens_r    <= '0;
      spent_r     <= '0;
      fill_turn_r <= LANE_PORTS'(1);
      fill_rate_r <= '0;
    end else begin
      fill_turn_r <= fill_next;
      fill_rate_r <= fill_rate_next;
      for (int unsigned port = 0; port < EGR_PORTS; port++) begin
        if (fill_turn_r[port/LANES]) begin
          tokens_r[port] <= fill_value[port%LANES];
          spent_r[port]  <= 1'b0;
        end
        if (done_ok && (done_dec.port == PORT_W'(port))) begin
          spent_r[port] <= 1'b1;
        end
      end
    end
  end

  // A credit of tokens, less a spent one. The cap is two credits.
  always_comb begin
    for (int unsigned port = 0; port < EGR_PORTS; port++) begin
      tokens_ok[port] = tokens_r[port][TOKEN_W-1] || (tokens_r[port][TOKEN_W-2] && !spent_r[port]);
    end
  end

  // The occupancy comes from flops in the egress buffer, whole pages only
  always_comb begin
    for (int unsigned port = 0; port < EGR_PORTS; port++) begin
      occ_in[port] = i_port_occupancy[port][OCC_W-1:8];
    end
  end

  // Eligibility, buffer total and reorder space
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eligible_r  <= '0;
      occ_pair_r  <= '0;
      occ_octet_r <= '0;
      occ_sum_r   <= '0;
      claimed_r   <= '0;
      global_ok_r <= 1'b0;
      reo_ok_r    <= 1'b0;
    end else begin
      for (int unsigned port = 0; port < EGR_PORTS; port++) begin
        eligible_r[port] <= !busy_r[port] && tokens_ok[port] &&
                            (rsv_port_ready[port] || (|active[port*CLASSES+:CLASSES])) &&
                            room_r[port];
      end
      // The first stage adds pairs only, to leave room for the input delay
      for (int unsigned pair = 0; pair < 16; pair++) begin
        occ_pair_r[pair] <= (OCC_W - 7)'(occ_in[pair*2]) + (OCC_W - 7)'(occ_in[pair*2+1]);
      end
      for (int unsigned octet = 0; octet < 4; octet++) begin
        occ_octet_r[octet] <= (OCC_W - 5)'(occ_pair_r[octet*4]) +
                              (OCC_W - 5)'(occ_pair_r[octet*4+1]) +
                              (OCC_W - 5)'(occ_pair_r[octet*4+2]) +
                              (OCC_W - 5)'(occ_pair_r[octet*4+3]);
      end
      occ_sum_r <= PAGES_W'(occ_octet_r[0]) + PAGES_W'(occ_octet_r[1]) +
                   PAGES_W'(occ_octet_r[2]) + PAGES_W'(occ_octet_r[3]);
      claimed_r <= PAGES_W'((exposure_total + pend_r) >> 8);
      reo_ok_r <= (i_reo_free_slots >= (SLOT_W + 1)'(REO_LOW));
      global_ok_r <= init_done && reo_ok_r &&
                     ((credit_count + inflight_r) < CREDIT_CNT_W'(CREDIT_DEPTH)) &&
                     ((occ_sum_r + claimed_r) <= global_limit_r);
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

  // Pause rule, one port per cycle in two stages. Between two decisions of a
  // port its occupancy plus charge never grows, so a port's room stays true
  // until its next decision, which clears it. A released port is checked
  // first, once its commit has reached the charge, and otherwise the next
  // port without room that is not busy. A check is written only for a port
  // that was not busy in either stage, because a busy port's charge may
  // still lack its decision.
  logic [   PORT_W-1:0] check_next_r;
  logic [EGR_PORTS-1:0] check_next_sel_r;
  logic                 rel1_valid_r;
  logic [EGR_PORTS-1:0] rel1_sel_r;
  logic [EGR_PORTS-1:0] check_sel;
  logic [EGR_PORTS-1:0] check_sel_r;
  logic [  PAGES_W-1:0] check_occ_r;
  logic [  PAGES_W-1:0] check_claim_r;
  logic [  PAGES_W-1:0] check_limit_r;
  logic                 check_busy_r;
  logic [EGR_PORTS-1:0] check_want;
  logic                 check_want_valid;
  logic                 check_found;
  logic [   PORT_W-1:0] check_found_port;
  logic [  OCC_W-9:0]   check_occ;
  logic [EXP_W-9:0]     check_claim;
  logic [  OCC_W-9:0]   check_limit;

  // The port checked is kept one-hot as well, so that the three words it
  // reads are selected by AND-OR
  assign check_sel  = rel1_valid_r ? rel1_sel_r : check_next_sel_r;
  assign check_want = ~room_r & ~busy_r;

  pk_find_next #(
    .N       (EGR_PORTS),
    .PIPELINE(0)
  ) u_check_find (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(1'b1),
    .i_vec  (check_want),
    .i_start(check_next_r + 1'b1),
    .o_valid(check_want_valid),
    .o_found(check_found),
    .o_index(check_found_port)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel1_valid_r     <= 1'b0;
      check_next_r     <= '0;
      check_next_sel_r <= EGR_PORTS'(1);
      room_r           <= '0;
    end else begin
      rel1_valid_r <= release_valid_r;
      if (!rel1_valid_r) begin
        check_next_r     <= check_found ? check_found_port : (check_next_r + 1'b1);
        check_next_sel_r <= check_found ? (EGR_PORTS'(1'b1) << check_found_port) :
                            {check_next_sel_r[EGR_PORTS-2:0], check_next_sel_r[EGR_PORTS-1]};
      end
      for (int unsigned port = 0; port < EGR_PORTS; port++) begin
        if (check_sel_r[port] && !check_busy_r && !busy_r[port]) begin
          room_r[port] <= ((check_occ_r + check_claim_r) <= check_limit_r);
        end
      end
      if (start) begin
        room_r[arb_index] <= 1'b0;
      end
    end
  end

  always_comb begin
    check_occ   = '0;
    check_claim = '0;
    check_limit = '0;
    for (int unsigned port = 0; port < EGR_PORTS; port++) begin
      check_occ   = check_occ | (occ_in[port] & {(OCC_W - 8){check_sel[port]}});
      check_claim = check_claim | (exposure[port][EXP_W-1:8] & {(EXP_W - 8){check_sel[port]}});
      check_limit = check_limit |
                    (i_cfg.pause_threshold[port][OCC_W-1:8] & {(OCC_W - 8){check_sel[port]}});
    end
  end

  always_ff @(posedge i_clk) begin
    rel1_sel_r    <= EGR_PORTS'(1'b1) << release_port_r;
    check_sel_r   <= check_sel;
    check_busy_r  <= |(busy_r & check_sel);
    check_occ_r   <= PAGES_W'(check_occ);
    check_claim_r <= PAGES_W'(check_claim) + margin_pages_r;
    check_limit_r <= PAGES_W'(check_limit);
  end

  // The accounting applies a credit's charge one cycle after its answer, so
  // the port and its reserved charge are released one cycle later too
  always_ff @(posedge i_clk) begin
    release_port_r <= done_dec.port;
  end

  // ---------------------------------------------------------------------------
  // Class choice
  // ---------------------------------------------------------------------------

  // The port's deficits are read in D1 and arrive in D3. Its class pointer
  // is kept in flops, so D2 finds the next active class after it. D3
  // selects the two deficits, applies a refund and forms both outcomes of
  // the quantum add. D4 picks the class and writes the deficits back.
  // Reserved flows of the port with a credit of tokens go first and leave
  // the state as it was. A port has one decision in flight, so its next
  // decision sees the write.
  logic                                  d1_valid_r;
  logic [    PORT_W-1:0]                 d1_port_r;
  logic                                  d2_valid_r;
  logic [    PORT_W-1:0]                 d2_port_r;
  logic [ EGR_PORTS-1:0]                 d1_sel_r;
  logic [ EGR_PORTS-1:0]                 d2_sel_r;
  logic                                  d2_refund;
  logic [      TC_W-1:0]                 d2_refund_tc;
  logic [ EGR_PORTS-1:0][      TC_W-1:0] dwrr_ptr_r;
  logic [   CLASSES-1:0]                 d2_act;
  logic [      TC_W-1:0]                 d2_ptr;
  logic [      TC_W-1:0]                 d2_next;

  logic                                  d3_valid_r;
  logic [    PORT_W-1:0]                 d3_port_r;
  logic [   CLASSES-1:0]                 d3_act_r;
  logic [      TC_W-1:0]                 d3_ptr_r;
  logic [      TC_W-1:0]                 d3_next_r;
  logic [     FLOWS-1:0]                 d3_rsv_mask_r;
  logic [    FLOW_W-1:0]                 rsv_ptr_r;
  dwrr_t                                 dwrr_rd_data;
  logic [ EGR_PORTS-1:0]                 refund_r;
  logic [ EGR_PORTS-1:0][      TC_W-1:0] refund_tc_r;
  logic                                  d3_refund_r;
  logic [      TC_W-1:0]                 d3_refund_tc_r;
  dwrr_t                                 d3_word;
  logic [     DEF_W-1:0]                 d3_cur_def;
  logic [     DEF_W-1:0]                 d3_next_def;
  logic                                  d3_cur_refund;
  logic                                  d3_next_refund;

  logic                                  d4_valid_r;
  logic [    PORT_W-1:0]                 d4_port_r;
  dwrr_t                                 d4_word_r;
  logic [      TC_W-1:0]                 d4_ptr_r;
  logic                                  d4_cur_ok_r;
  logic [     DEF_W-1:0]                 d4_cur_less_r;
  logic                                  d4_moved_r;
  logic [      TC_W-1:0]                 d4_next_r;
  logic [     DEF_W-1:0]                 d4_next_def_r;
  logic [          15:0]                 d4_quantum_r;
  logic [     DEF_W-1:0]                 d4_quantum_less_r;
  logic                                  d4_rsv_found_r;
  logic [    FLOW_W-1:0]                 d4_rsv_flow_r;
  logic                                  rsv_found;
  logic [    FLOW_W-1:0]                 rsv_flow;
  logic                                  rsv_search_valid;

  logic                                  dwrr_pick;
  logic [      TC_W-1:0]                 dwrr_tc;
  dwrr_t                                 dwrr_new;
  logic                                  dwrr_wr_en;
  logic [    PORT_W-1:0]                 dwrr_wr_addr;
  dwrr_t                                 dwrr_wr_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d1_valid_r <= 1'b0;
      d2_valid_r <= 1'b0;
      d3_valid_r <= 1'b0;
      d4_valid_r <= 1'b0;
    end else begin
      d1_valid_r <= start;
      d2_valid_r <= d1_valid_r;
      d3_valid_r <= d2_valid_r;
      d4_valid_r <= d3_valid_r;
    end
  end

  // Next active class after the pointer, the pointer itself last. The port
  // is also carried one-hot from the arbiter's grant, which selects the
  // port's flags by AND-OR.
  always_comb begin
    d2_act       = '0;
    d2_ptr       = '0;
    d2_refund    = 1'b0;
    d2_refund_tc = '0;
    for (int unsigned port = 0; port < EGR_PORTS; port++) begin
      d2_act       = d2_act | (active[port*CLASSES+:CLASSES] & {CLASSES{d2_sel_r[port]}});
      d2_ptr       = d2_ptr | (dwrr_ptr_r[port] & {TC_W{d2_sel_r[port]}});
      d2_refund    = d2_refund | (refund_r[port] && d2_sel_r[port]);
      d2_refund_tc = d2_refund_tc | (refund_tc_r[port] & {TC_W{d2_sel_r[port]}});
    end
    d2_next = d2_ptr;
    for (int unsigned step = CLASSES; step >= 1; step--) begin
      if (d2_act[TC_W'(d2_ptr + TC_W'(step))]) begin
        d2_next = TC_W'(d2_ptr + TC_W'(step));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    d1_port_r      <= arb_index;
    d1_sel_r       <= arb_grant;
    d2_port_r      <= d1_port_r;
    d2_sel_r       <= d1_sel_r;
    d3_port_r      <= d2_port_r;
    d3_act_r       <= d2_act;
    d3_ptr_r       <= d2_ptr;
    d3_next_r      <= d2_next;
    d3_refund_r    <= d2_refund;
    d3_refund_tc_r <= d2_refund_tc;
    for (int unsigned flow = 0; flow < FLOWS; flow++) begin
      d3_rsv_mask_r[flow] <= flow_ready[flow] && (flow_qid[flow][QID_W-1-:PORT_W] == d2_port_r);
    end
  end

  pk_ram_1r1w #(
    .WIDTH       ($bits(dwrr_t)),
    .DEPTH       (EGR_PORTS),
    .FORCE_MACROS(1'b1)
  ) u_dwrr_ram (
    .i_clk    (i_clk),
    .i_wr_en  (dwrr_wr_en),
    .i_wr_addr(dwrr_wr_addr),
    .i_wr_data(dwrr_wr_data),
    .i_rd_en  (d1_valid_r),
    .i_rd_addr(d1_port_r),
    .o_rd_data(dwrr_rd_data)
  );

  pk_find_next #(
    .N       (FLOWS),
    .PIPELINE(0)
  ) u_rsv_find (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(d3_valid_r),
    .i_vec  (d3_rsv_mask_r),
    .i_start(rsv_ptr_r),
    .o_valid(rsv_search_valid),
    .o_found(rsv_found),
    .o_index(rsv_flow)
  );

  // A refund from the port's last decision goes back to its class first,
  // and classes without active sources lose their deficit. A refund of the
  // class at the pointer covers its credit at once, so that class is served
  // with its deficit unchanged.
  always_comb begin
    d3_word = dwrr_rd_data;
    for (int unsigned tc = 0; tc < CLASSES; tc++) begin
      if (!d3_act_r[tc]) begin
        d3_word.deficit[tc] = '0;
      end else if (d3_refund_r && (d3_refund_tc_r == TC_W'(tc))) begin
        d3_word.deficit[tc] = dwrr_rd_data.deficit[tc] + DEF_CREDIT;
      end
    end
    d3_cur_refund  = d3_refund_r && (d3_refund_tc_r == d3_ptr_r);
    d3_next_refund = d3_refund_r && (d3_refund_tc_r == d3_next_r);
    d3_cur_def     = dwrr_rd_data.deficit[d3_ptr_r];
    d3_next_def    = dwrr_rd_data.deficit[d3_next_r] + (d3_next_refund ? DEF_CREDIT : '0);
  end

  always_ff @(posedge i_clk) begin
    d4_port_r         <= d3_port_r;
    d4_word_r         <= d3_word;
    d4_ptr_r          <= d3_ptr_r;
    d4_cur_ok_r       <= d3_act_r[d3_ptr_r] && (d3_cur_refund || (d3_cur_def >= DEF_CREDIT));
    d4_cur_less_r     <= d3_cur_refund ? d3_cur_def : (d3_cur_def - DEF_CREDIT);
    d4_moved_r        <= |d3_act_r;
    d4_next_r         <= d3_next_r;
    d4_next_def_r     <= d3_next_def;
    d4_quantum_r      <= i_cfg.quantum[d3_next_r];
    d4_quantum_less_r <= DEF_W'(i_cfg.quantum[d3_next_r]) - DEF_CREDIT;
    d4_rsv_found_r    <= rsv_found;
    d4_rsv_flow_r     <= rsv_flow;
  end

  // The class at the pointer is served while its deficit covers a credit.
  // Otherwise the next active class gains its quantum and is served if that
  // covers a credit. The credit is taken from the deficit here, also for a
  // decision that fails later. Both sums are formed at once, and the sign
  // of the one less a credit picks.
  always_comb begin
    logic [DEF_W-1:0] sum;
    logic [  DEF_W:0] sum_less;
    sum       = d4_next_def_r + DEF_W'(d4_quantum_r);
    sum_less  = {1'b0, d4_next_def_r} + {d4_quantum_less_r[DEF_W-1], d4_quantum_less_r};
    dwrr_new  = d4_word_r;
    dwrr_pick = 1'b0;
    dwrr_tc   = d4_ptr_r;
    if (d4_cur_ok_r) begin
      dwrr_pick                  = 1'b1;
      dwrr_new.deficit[d4_ptr_r] = d4_cur_less_r;
    end else if (d4_moved_r) begin
      dwrr_tc                     = d4_next_r;
      dwrr_pick                   = !sum_less[DEF_W];
      dwrr_new.deficit[d4_next_r] = sum_less[DEF_W] ? sum : sum_less[DEF_W-1:0];
    end
  end

  assign dwrr_wr_en   = table_init_r || (d4_valid_r && !d4_rsv_found_r);

  // The pointer moves with the decision that took the class
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dwrr_ptr_r <= '0;
    end else if (d4_valid_r && !d4_rsv_found_r && !d4_cur_ok_r && d4_moved_r) begin
      dwrr_ptr_r[d4_port_r] <= d4_next_r;
    end
  end

  // A shared decision that fails after D4 gives its class the credit back.
  // The port's next decision adds it in D3, because the word may only be
  // written by the decision that holds the port.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refund_r    <= '0;
      refund_tc_r <= '0;
    end else begin
      if (d4_valid_r && !d4_rsv_found_r) begin
        refund_r[d4_port_r] <= 1'b0;
      end
      if (done_dec.valid && (done_dec.pick == PICK_SHARED) && !done_ok) begin
        refund_r[done_dec.port]    <= 1'b1;
        refund_tc_r[done_dec.port] <= done_dec.tc;
      end
    end
  end

  assign dwrr_wr_addr = table_init_r ? table_addr_r[PORT_W-1:0] : d4_port_r;
  assign dwrr_wr_data = table_init_r ? '0 : dwrr_new;

  // ---------------------------------------------------------------------------
  // Source choice
  // ---------------------------------------------------------------------------

  dec_t               d5_r;
  dec_t               d6_r;
  dec_t               d7_r;
  dec_t               d8_r;
  dec_t               d8;
  dec_t               tail_r    [ISSUE_LATENCY];
  logic               src_valid;
  logic               src_found;
  logic [  SRC_W-1:0] src_index;
  logic [  SRC_W-1:0] rr_rd_data;
  logic               rr_wr_en;
  logic [  QID_W-1:0] rr_wr_addr;
  logic [  SRC_W-1:0] rr_wr_data;

  always_ff @(posedge i_clk) begin
    d5_r.valid <= d4_valid_r;
    d5_r.port  <= d4_port_r;
    d5_r.flow  <= d4_rsv_flow_r;
    d5_r.fail  <= 1'b0;
    d5_r.single <= 1'b0;
    if (d4_rsv_found_r) begin
      d5_r.pick <= PICK_RESERVED;
      d5_r.tc   <= flow_qid[d4_rsv_flow_r][TC_W-1:0];
      d5_r.src  <= flow_src[d4_rsv_flow_r];
    end else begin
      d5_r.pick <= dwrr_pick ? PICK_SHARED : PICK_NONE;
      d5_r.tc   <= dwrr_tc;
      d5_r.src  <= '0;
    end
    d6_r <= d5_r;
    d7_r <= d6_r;
    d8_r <= d7_r;
    if (!i_rst_n) begin
      d5_r.valid <= 1'b0;
      d6_r.valid <= 1'b0;
      d7_r.valid <= 1'b0;
      d8_r.valid <= 1'b0;
    end
  end

  assign b_rd_valid = d5_r.valid && (d5_r.pick == PICK_SHARED);
  assign b_rd_qid   = {d5_r.port, d5_r.tc};

  // Round-robin pointer per port and class
  pk_ram_1r1w #(
    .WIDTH       (SRC_W),
    .DEPTH       (QUEUES),
    .FORCE_MACROS(1'b1)
  ) u_rr_ram (
    .i_clk    (i_clk),
    .i_wr_en  (rr_wr_en),
    .i_wr_addr(rr_wr_addr),
    .i_wr_data(rr_wr_data),
    .i_rd_en  (b_rd_valid),
    .i_rd_addr(b_rd_qid),
    .o_rd_data(rr_rd_data)
  );

  pk_find_next #(
    .N       (DEVICES),
    .PIPELINE(1)
  ) u_src_find (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(d7_r.valid),
    .i_vec  (b_rd_word),
    .i_start(rr_rd_data),
    .o_valid(src_valid),
    .o_found(src_found),
    .o_index(src_index)
  );

  // A device between its reset and the end of its walk gets no credit, so
  // nothing issued to it escapes the write-off
  always_comb begin
    d8 = d8_r;
    if (d8_r.pick == PICK_SHARED) begin
      d8.src  = src_index;
      d8.fail = !src_found;
    end else if (d8_r.pick == PICK_NONE) begin
      d8.fail = 1'b1;
    end
    if (reset_block_r[d8.src]) begin
      d8.fail = 1'b1;
    end
    d8.single = 1'b0;
  end

  // Single bits of the word searched. The bit of the source found is taken
  // a cycle after the search, from flops, and tells the accounting whether
  // the credit carries the overdraft right. A reserved credit always does.
  logic [DEVICES-1:0] d8_single_r;
  logic [DEVICES-1:0] d9_single_r;

  always_ff @(posedge i_clk) begin
    d8_single_r <= b_rd_single;
    d9_single_r <= d8_single_r;
  end

  assign issue_right = !tail_r[1].single;

  // A decision with a class takes its slot in the operation pipeline before
  // its source is known, so that the search stays off the table enables
  assign issue_slot  = d8_r.valid && (d8_r.pick != PICK_NONE);
  assign issue_valid = d8.valid && !d8.fail;
  assign issue_key   = {d8.port, d8.tc, d8.src};

  // ---------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    tail_r[0] <= d8;
    for (int unsigned stage = 1; stage < ISSUE_LATENCY; stage++) begin
      tail_r[stage] <= tail_r[stage-1];
    end
    tail_r[1].single <= (tail_r[0].pick == PICK_SHARED) && d9_single_r[tail_r[0].src];
    if (!i_rst_n) begin
      for (int unsigned stage = 0; stage < ISSUE_LATENCY; stage++) begin
        tail_r[stage].valid <= 1'b0;
      end
    end
  end

  // The accounting answers exactly when the decision reaches the end
  assign done_dec = tail_r[ISSUE_LATENCY-1];
  assign done_ok = done_dec.valid && !done_dec.fail && issue_ok;

  // A credit without the right clears the source's bit, unless a flow status
  // has rewritten the single bit since the read
  assign clear_push = done_ok && (done_dec.pick == PICK_SHARED) && done_dec.single;
  assign clear_in   = '{generation: generation_r[done_dec.src], src: done_dec.src, port: done_dec.port,
                        tc: done_dec.tc};

  pk_fifo #(
    .WIDTH($bits(clear_t)),
    .DEPTH(CLEAR_DEPTH)
  ) u_clear_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(clear_push),
    .o_ready(clear_push_ready),
    .i_data (clear_in),
    .o_valid(clear_valid),
    .i_ready(1'b1),
    .o_data (clear_head),
    .o_count(clear_count)
  );

  // A clear of a session that its device has since ended is dropped, so it
  // cannot clear an ON of the new session
  assign clear_old = made_before_reset(clear_head.src, clear_head.generation, reset_block_r, generation_r,
                                       reset_known, i_peer_reset_dev[SRC_W-1:0]);

  assign consume_valid = done_ok && (done_dec.pick == PICK_RESERVED);
  assign consume_flow = done_dec.flow;

  assign rr_wr_en   = table_init_r || (done_ok && (done_dec.pick == PICK_SHARED));
  assign rr_wr_addr = table_init_r ? table_addr_r : {done_dec.port, done_dec.tc};
  assign rr_wr_data = table_init_r ? '0 : done_dec.src + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsv_ptr_r <= '0;
    end else if (consume_valid) begin
      rsv_ptr_r <= done_dec.flow + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Credit output
  // ---------------------------------------------------------------------------

  // Credits queue behind their decisions. A probe waits in its own register
  // and goes out only when no credit waits. Both carry the VOQ's credit count,
  // and the queues hold only the fields that vary.
  //
  // A credit or probe made before a reset of its device is dropped here.
  // pk_ctl stamps the epoch as a message enters it, so one handed over in
  // or after the pulse cycle would carry the new session's epoch with the
  // old session's count, and the walk then restarts the count at zero. A
  // waiting one is old when the generation of its device has changed or the
  // device is blocked, and the output register is withdrawn in the pulse
  // cycle itself.
  typedef struct packed {
    logic                      probe;
    logic                      right;
    logic                      generation;
    logic [SRC_W-1:0]          src;
    logic [PORT_W-1:0]         port;
    logic [TC_W-1:0]           tc;
    logic [CREDIT_COUNT_W-1:0] count;
  } out_t;

  out_t       credit;
  out_t       credit_head;
  out_t       probe;
  out_t       probe_r;
  out_t       out_r;
  logic       credit_push_ready;
  logic       credit_head_valid;
  logic       probe_wait_r;
  logic       probe_same_voq;
  logic       out_valid_r;
  logic       out_load;
  logic       credit_pop;
  logic       probe_pop;
  logic       credit_old;
  logic       probe_old;
  logic       probe_take;
  logic       out_dropped;

  function automatic logic made_before_reset(logic [SRC_W-1:0] src, logic generation,
                                             logic [DEVICES-1:0] blocked,
                                             logic [DEVICES-1:0] generations, logic pulse,
                                             logic [SRC_W-1:0] pulse_src);
    return blocked[src] || (generations[src] != generation) || (pulse && (pulse_src == src));
  endfunction

  assign credit = '{probe: 1'b0, right: !done_dec.single, generation: generation_r[done_dec.src],
                    src: done_dec.src, port: done_dec.port, tc: done_dec.tc, count: issue_count};
  assign probe  = '{probe: 1'b1, right: 1'b0, generation: generation_r[probe_key[SRC_W-1:0]],
                    src: probe_key[SRC_W-1:0], port: probe_key[KEY_W-1-:PORT_W],
                    tc: probe_key[SRC_W+:TC_W], count: probe_count};

  pk_fifo #(
    .WIDTH($bits(out_t)),
    .DEPTH(CREDIT_DEPTH)
  ) u_credit_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(done_ok),
    .o_ready(credit_push_ready),
    .i_data (credit),
    .o_valid(credit_head_valid),
    .i_ready(credit_pop),
    .o_data (credit_head),
    .o_count(credit_count)
  );

  // A credit of the waiting probe's VOQ committed after the probe leaves
  // before it, so the probe takes that credit's count. Its count then never
  // falls behind a credit sent earlier.
  assign probe_ready    = !probe_wait_r;
  assign probe_take     = probe_valid &&
                          !made_before_reset(probe.src, probe.generation, reset_block_r,
                                             generation_r, reset_known,
                                             i_peer_reset_dev[SRC_W-1:0]);
  assign probe_same_voq = (probe_r.src == done_dec.src) && (probe_r.port == done_dec.port) &&
                          (probe_r.tc == done_dec.tc);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      probe_wait_r <= 1'b0;
    end else if (probe_take) begin
      probe_wait_r <= 1'b1;
    end else if (probe_pop) begin
      probe_wait_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (probe_take) begin
      probe_r <= probe;
    end else if (probe_wait_r && done_ok && probe_same_voq) begin
      probe_r.count <= issue_count;
    end
  end

  // Old entries leave their queue without reaching the output
  assign credit_old  = made_before_reset(credit_head.src, credit_head.generation, reset_block_r,
                                         generation_r, reset_known, i_peer_reset_dev[SRC_W-1:0]);
  assign probe_old   = made_before_reset(probe_r.src, probe_r.generation, reset_block_r,
                                         generation_r, reset_known, i_peer_reset_dev[SRC_W-1:0]);
  assign out_dropped = out_valid_r && reset_known && (i_peer_reset_dev[SRC_W-1:0] == out_r.src);
  assign out_load    = !out_valid_r || i_credit_ready || out_dropped;
  assign credit_pop  = credit_head_valid && (out_load || credit_old);
  assign probe_pop   = probe_wait_r && ((out_load && !credit_head_valid) || probe_old);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (out_load) begin
      out_valid_r <= credit_head_valid ? !credit_old : (probe_wait_r && !probe_old);
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load) begin
      out_r <= credit_head_valid ? credit_head : probe_r;
    end
  end

  // Credit message
  always_comb begin
    o_credit                                   = '0;
    o_credit.peer[SRC_W-1:0]                   = out_r.src;
    o_credit.msg.msg_type                      = MSG_CREDIT;
    o_credit.msg.port                          = out_r.port;
    o_credit.msg.tc                            = out_r.tc;
    o_credit.msg.on                            = out_r.right && !out_r.probe;
    {o_credit.msg.reserved_tc, o_credit.msg.tag} = out_r.count;
    o_credit.msg.arg                           = {31'd0, !out_r.probe};
  end

  // Taken from the reset pulse as well as the flop, so that no message of
  // the old session enters pk_ctl in the cycle its epoch changes
  assign o_credit_valid = out_valid_r && i_rst_n && !out_dropped;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_stats <= '0;
    end else begin
      o_stats.credit_issued   <= done_ok;
      o_stats.credit_returned <= ret_push;
      o_stats.credit_settled  <= settled;
      o_stats.settle_dropped  <= settle_refused || settle_stale ||
                                 (settle_due_r && settle_old);
      o_stats.settled_bytes   <= settled_bytes;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // The configuration carries every unit's fields, and this unit reads only
  // its own. The search valids repeat the stage valids.
  logic unused;
  assign unused = ^{i_cfg, msg, clear_count, rsv_search_valid, src_valid, check_want_valid, ret_count,
                    settle_count, out_r.generation};
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_clear_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clear_push |-> clear_push_ready)
  else $error("pk_egr_sched: clear queue overflow");

  // A credit clears a bit only when it was sent without the overdraft right
  a_clear_unflagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clear_push |-> !credit.right)
  else $error("pk_egr_sched: clear queued for a credit with the overdraft right");

  a_credit_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_ok |-> credit_push_ready)
  else $error("pk_egr_sched: credit FIFO overflow");

  a_issue_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_valid |-> issue_slot)
  else $error("pk_egr_sched: credit outside the slot of its decision");

  a_issue_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (done_dec.valid && !done_dec.fail) |-> issue_done)
  else $error("pk_egr_sched: accounting answer out of step with the decision");

  a_one_decision_per_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !busy_r[arb_index])
  else $error("pk_egr_sched: second decision for a busy port");

  a_tokens_cover_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_ok |-> ((tokens_r[done_dec.port] >= TOKENS_CREDIT) && !spent_r[done_dec.port]))
  else $error("pk_egr_sched: credit issued beyond the port rate");

  a_probe_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) probe_valid |-> !probe_wait_r)
  else $error("pk_egr_sched: probe sent while one waits");

  a_credit_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_credit_valid && !i_credit_ready) |=> (out_dropped || (o_credit_valid && $stable(
      o_credit
  ))))
  else $error("pk_egr_sched: credit message changed before it was taken");

  a_credit_session :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_valid_r |-> (!reset_block_r[out_r.src] && (generation_r[out_r.src] == out_r.generation)))
  else $error("pk_egr_sched: credit message of an ended session at the output");

  a_message_queue_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!slot_valid_r[1] || slot_valid_r[0]) && (in_ready_r == !slot_valid_r[1]))
  else $error("pk_egr_sched: message queue out of order");

  a_message_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_ctl_msg_valid && !o_ctl_msg_ready) |=> (i_ctl_msg_valid && $stable(
      i_ctl_msg
  )))
  else $error("pk_egr_sched: control message changed while waiting");
`endif

endmodule
