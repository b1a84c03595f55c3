// =============================================================================
// pk_voq.sv : VOQ state, credits, flow status and replication
// =============================================================================

module pk_voq
  import pk_pkg::*;
#(
  parameter  build_t      BUILD   = BUILD_DEFAULT,
  localparam int unsigned DEVICES = BUILD.devices
) (
  input logic      i_clk,
  input logic      i_rst_n,
  input regs_cfg_t i_cfg,
  // Only the flush command is taken here
  /* verilator lint_off UNUSEDSIGNAL */
  input regs_cmd_t i_cmd,
  /* verilator lint_on UNUSEDSIGNAL */

  // Tables
  input  logic     i_tbl_valid,
  input  tbl_req_t i_tbl_req,
  output tbl_rsp_t o_tbl_rsp,

  // Enqueue requests from pk_ing_rx
  input  logic     i_enq_valid,
  output logic     o_enq_ready,
  input  enq_req_t i_enq,

  // Descriptors to pk_buf
  output logic      o_desc_valid,
  input  logic      i_desc_ready,
  output desc_enq_t o_desc,

  // Bursts
  input  logic       i_burst_req_valid,
  output logic       o_burst_req_ready,
  input  burst_req_t i_burst_req,
  output logic       o_burst_valid,
  input  logic       i_burst_ready,
  output burst_t     o_burst,
  input  logic       i_rpt_valid,
  input  burst_rpt_t i_rpt,

  // Eligibility events to pk_ing_sched
  output logic      o_elig_valid,
  output elig_evt_t o_elig,

  // Control messages
  input  logic      i_ctl_msg_valid,
  output logic      o_ctl_msg_ready,
  input  peer_msg_t i_ctl_msg,
  output logic      o_ctl_msg_valid,
  input  logic      i_ctl_msg_ready,
  output peer_msg_t o_ctl_msg,

  // Reserved flows and peers
  input logic                   i_voq_rsv_valid,
  input voq_rsv_t               i_voq_rsv,
  input logic     [DEVICES-1:0] i_peer_synced,
  input logic                   i_peer_reset_valid,
  input logic     [  DEV_W-1:0] i_peer_reset_dev,

  output voq_stats_t o_stats
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned VOQS = BUILD.voqs;
  localparam int unsigned VOQ_PORTS = BUILD.voq_ports;
  localparam int unsigned SYSPORTS = DEVICES * EGR_PORTS;
  localparam int unsigned GROUPS = BUILD.mc_groups;
  localparam int unsigned MEMBERS = BUILD.mc_members;
  localparam int unsigned SLOTS = BUILD.rsv_flows;
  localparam int unsigned VOQ_AW = $clog2(VOQS);
  localparam int unsigned DEV_AW = $clog2(DEVICES);
  localparam int unsigned SLOT_AW = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned PKTS_W = 16;
  localparam int unsigned TOT_W = BAL_W;

  // Device generations. A VOQ word keeps the generation it was last written
  // in, and six bits take 64 resets of one device to come round, far more
  // than fit in one pass. Bursts carry the low VOQ_GEN_W bits.
  localparam int unsigned GEN_W = VOQ_GEN_W + 3;

  // VOQ_ATTR writes of a VOQ port, counted in each word and carried by its
  // bursts, so that a report of a burst handed out before a write is known
  // as one of the old pair
  localparam int unsigned MOVE_W = 3;

  // Reports that can be outstanding: the burst round trip through pk_buf
  localparam int unsigned RPT_DEPTH = 16;
  localparam int unsigned RPT_CNT_W = $clog2(RPT_DEPTH + 1);
  localparam int unsigned FLUSH_W = $clog2(RPT_DEPTH) + 1;

  function automatic int unsigned max2(int unsigned a, int unsigned b);
    return (a > b) ? a : b;
  endfunction

  // Same clear length as pk_ing_rx, which shares the mapping and group tables
  localparam int unsigned INIT_DEPTH = max2(max2(VOQS, MEMBERS), max2(SYSPORTS, GROUPS));
  localparam int unsigned INIT_AW = $clog2(INIT_DEPTH);

  // ---------------------------------------------------------------------------
  // Table clear after reset
  // ---------------------------------------------------------------------------

  logic               init_r;
  logic [INIT_AW-1:0] init_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r      <= 1'b1;
      init_addr_r <= '0;
    end else if (init_r) begin
      init_addr_r <= init_addr_r + 1'b1;
      if (init_addr_r == INIT_AW'(INIT_DEPTH - 1)) begin
        init_r <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Table requests
  // ---------------------------------------------------------------------------

  // A request is held until the clear has ended. pk_ing_rx answers the
  // mapping table; this unit only writes its copy.
  logic     hold_valid_r;
  tbl_req_t hold_r;
  logic     mine;
  logic     issue;
  logic     map_wr;
  logic     attr_wr;
  logic     attr_same;
  logic     attr_move;
  logic     attr_rd;
  logic     group_wr;
  logic     group_rd;
  logic     member_wr;
  logic     member_rd;
  logic     state_rd;
  logic     wr_rsp_r;
  logic     attr_req;
  logic     attr_held;
  logic     burst_hold_r;
  logic     burst_quiet;
  logic     quiet1_r;
  logic     quiet2_r;
  logic     [DEV_W+PORT_W-1:0] attr_old;
  logic     move_done;
  tbl_rsp_t enq_rsp;
  tbl_rsp_t credit_rsp;
  tbl_rsp_t burst_rsp;

  // A VOQ_ATTR write holds the burst path from its arrival to its answer,
  // and is performed once the burst stages that read the table are empty.
  // Its answer waits for the renewals of the VOQ port's eight VOQs.
  assign mine  = (i_tbl_req.table_id inside {TBL_VOQ_ATTR, TBL_MC_GROUP, TBL_MC_MEMBER, TBL_VOQ_STATE})
              || ((i_tbl_req.table_id == TBL_MAP) && i_tbl_req.write);
  assign attr_req  = i_tbl_valid && mine && (i_tbl_req.table_id == TBL_VOQ_ATTR) && i_tbl_req.write;
  assign attr_held = hold_valid_r && (hold_r.table_id == TBL_VOQ_ATTR) && hold_r.write;
  assign issue = hold_valid_r && !init_r && (!attr_held || quiet2_r);

  assign map_wr = issue && (hold_r.table_id == TBL_MAP);
  assign attr_wr = issue && (hold_r.table_id == TBL_VOQ_ATTR) && hold_r.write;
  assign attr_rd = issue && (hold_r.table_id == TBL_VOQ_ATTR) && !hold_r.write;

  // A write of the pair already held renews nothing and is answered at once,
  // so the credits of the pair stay counted
  assign attr_same = (attr_old == {hold_r.wdata[8+:PORT_W], hold_r.wdata[DEV_W-1:0]});
  assign attr_move = attr_wr && !attr_same;
  assign group_wr = issue && (hold_r.table_id == TBL_MC_GROUP) && hold_r.write;
  assign group_rd = issue && (hold_r.table_id == TBL_MC_GROUP) && !hold_r.write;
  assign member_wr = issue && (hold_r.table_id == TBL_MC_MEMBER) && hold_r.write;
  assign member_rd = issue && (hold_r.table_id == TBL_MC_MEMBER) && !hold_r.write;
  assign state_rd = issue && (hold_r.table_id == TBL_VOQ_STATE) && !hold_r.write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
      wr_rsp_r     <= 1'b0;
      burst_hold_r <= 1'b0;
      quiet1_r     <= 1'b0;
      quiet2_r     <= 1'b0;
    end else begin
      // Two cycles more once the burst stages are empty, so that the burst
      // path's attribute copy has been read at the entry and hands the old
      // pair to the renewals
      quiet1_r <= attr_held && burst_hold_r && burst_quiet;
      quiet2_r <= attr_held && quiet1_r;
      if (issue) begin
        hold_valid_r <= 1'b0;
      end
      if (i_tbl_valid && mine) begin
        hold_valid_r <= 1'b1;
      end
      wr_rsp_r <= (issue && hold_r.write && !(hold_r.table_id inside {TBL_MAP, TBL_VOQ_ATTR}))
               || (attr_wr && attr_same);
      if (move_done || (attr_wr && attr_same)) begin
        burst_hold_r <= 1'b0;
      end
      if (attr_req) begin
        burst_hold_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tbl_valid && mine) begin
      hold_r <= i_tbl_req;
    end
  end

  // The answers are merged into one register, a cycle after the tables
  // give them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tbl_rsp <= '0;
    end else if (wr_rsp_r || move_done) begin
      o_tbl_rsp <= '{valid: 1'b1, default: '0};
    end else begin
      o_tbl_rsp       <= enq_rsp | credit_rsp | burst_rsp;
      o_tbl_rsp.valid <= enq_rsp.valid || credit_rsp.valid || burst_rsp.valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Reserved VOQs and peers
  // ---------------------------------------------------------------------------

  logic [  SLOTS-1:0]            rsv_valid_r;
  logic [  SLOTS-1:0][VOQ_W-1:0] rsv_voq_r;
  logic [  SLOTS-1:0]            rsv_hit;
  logic [SLOT_AW-1:0]            rsv_free_idx;
  logic                          rsv_free;
  logic [DEVICES-1:0]            synced_r;
  logic [DEVICES-1:0][GEN_W-1:0] gen_r;
  logic                          peer_reset;

  always_comb begin
    rsv_free     = 1'b0;
    rsv_free_idx = '0;
    for (int unsigned s = SLOTS; s > 0; s--) begin
      rsv_hit[s-1] = rsv_valid_r[s-1] && (rsv_voq_r[s-1] == i_voq_rsv.voq);
      if (!rsv_valid_r[s-1]) begin
        rsv_free     = 1'b1;
        rsv_free_idx = SLOT_AW'(s - 1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsv_valid_r <= '0;
      synced_r    <= '0;
      gen_r       <= '0;
    end else begin
      synced_r <= i_peer_synced;
      if (peer_reset) begin
        gen_r[i_peer_reset_dev[DEV_AW-1:0]] <= gen_r[i_peer_reset_dev[DEV_AW-1:0]] + 1'b1;
      end
      if (i_voq_rsv_valid) begin
        if (!i_voq_rsv.reserved) begin
          rsv_valid_r <= rsv_valid_r & ~rsv_hit;
        end else if (!(|rsv_hit) && rsv_free) begin
          rsv_valid_r[rsv_free_idx] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_voq_rsv_valid && i_voq_rsv.reserved && !(|rsv_hit) && rsv_free) begin
      rsv_voq_r[rsv_free_idx] <= i_voq_rsv.voq;
    end
  end

  assign peer_reset = i_peer_reset_valid && ({1'b0, i_peer_reset_dev} < (DEV_W + 1)'(DEVICES));

  // ---------------------------------------------------------------------------
  // Enqueue side
  // ---------------------------------------------------------------------------

  logic                                 cred_wr_en;
  logic        [VOQ_AW-1:0]             cred_wr_addr;
  logic        [PKTS_W-1:0]             cred_wr_deq;
  logic signed [ BAL_W-1:0]             cred_wr_bal;
  logic        [FLUSH_W-1:0]             cred_wr_done;
  logic        [ GEN_W-1:0]             cred_wr_gen;
  logic        [MOVE_W-1:0]             cred_wr_moves;
  logic                                 cred_wr_right;
  logic        [       3:0]             cfwd_valid;
  logic        [       3:0][VOQ_AW-1:0] cfwd_voq;
  logic        [       3:0][PKTS_W-1:0] cfwd_deq;
  logic        [       3:0][ BAL_W-1:0] cfwd_bal;
  logic        [       3:0][FLUSH_W-1:0] cfwd_done;
  logic        [       3:0][ GEN_W-1:0] cfwd_gen;
  logic        [       3:0][MOVE_W-1:0] cfwd_moves;
  logic        [       3:0]             cfwd_right;
  logic        [       4:0]             efwd_valid;
  logic        [       4:0][VOQ_AW-1:0] efwd_voq;
  logic        [       4:0][PKTS_W-1:0] efwd_pkts;
  logic        [       4:0][ TOT_W-1:0] efwd_bytes;
  logic        [       4:0][ GEN_W-1:0] efwd_gen;
  logic                                 enq_evt_valid;
  logic                                 enq_evt_pop;
  elig_evt_t                            enq_evt;
  logic                                 enq_msg_valid;
  logic                                 enq_msg_pop;
  peer_msg_t                            enq_msg;
  logic        [ GEN_W-1:0]             enq_msg_gen;
  logic                                 enq_pend_valid;
  logic        [VOQ_AW-1:0]             enq_pend_voq;
  logic                                 enq_arm_valid;
  logic        [VOQ_AW-1:0]             enq_arm_voq;
  logic        [PKTS_W-1:0]             enq_arm_deq;
  logic        [ GEN_W-1:0]             enq_arm_gen;

  // Skids give the input readies from flops. The enqueue stage takes a new
  // request only when the last replica of the previous one issues, and the
  // burst stage only when its report queue has room.
  logic       enq_valid;
  logic       enq_ready;
  enq_req_t   enq;
  logic       burst_req_valid;
  logic       burst_req_ready;
  burst_req_t burst_req;

  pk_skid #(
    .WIDTH($bits(enq_req_t))
  ) u_enq_skid (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_enq_valid),
    .o_ready(o_enq_ready),
    .i_data (i_enq),
    .o_valid(enq_valid),
    .i_ready(enq_ready),
    .o_data (enq)
  );

  pk_skid #(
    .WIDTH($bits(burst_req_t))
  ) u_burst_req_skid (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_burst_req_valid),
    .o_ready(o_burst_req_ready),
    .i_data (i_burst_req),
    .o_valid(burst_req_valid),
    .i_ready(burst_req_ready),
    .o_data (burst_req)
  );

  pk_voq_enq #(
    .BUILD  (BUILD),
    .INIT_AW(INIT_AW),
    .GEN_W  (GEN_W)
  ) u_enq (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_init_valid  (init_r),
    .i_init_addr   (init_addr_r),
    .i_attr_wr     (attr_wr),
    .i_group_wr    (group_wr),
    .i_member_wr   (member_wr),
    .i_group_rd    (group_rd),
    .i_member_rd   (member_rd),
    .i_tbl_addr    (hold_r.addr),
    .i_tbl_wdata   (hold_r.wdata),
    .o_tbl_rsp     (enq_rsp),
    .i_enq_valid   (enq_valid),
    .o_enq_ready   (enq_ready),
    .i_enq         (enq),
    .o_desc_valid  (o_desc_valid),
    .i_desc_ready  (i_desc_ready),
    .o_desc        (o_desc),
    .i_cred_wr_en  (cred_wr_en),
    .i_cred_wr_addr(cred_wr_addr),
    .i_cred_wr_deq (cred_wr_deq),
    .i_cred_wr_bal (cred_wr_bal),
    .i_cred_wr_gen (cred_wr_gen),
    .i_cfwd_valid  (cfwd_valid),
    .i_cfwd_voq    (cfwd_voq),
    .i_cfwd_deq    (cfwd_deq),
    .i_cfwd_bal    (cfwd_bal),
    .i_cfwd_gen    (cfwd_gen),
    .o_efwd_valid  (efwd_valid),
    .o_efwd_voq    (efwd_voq),
    .o_efwd_pkts   (efwd_pkts),
    .o_efwd_bytes  (efwd_bytes),
    .o_efwd_gen    (efwd_gen),
    .i_rsv_valid   (rsv_valid_r),
    .i_rsv_voq     (rsv_voq_r),
    .i_peer_synced (synced_r),
    .i_peer_gen    (gen_r),
    .o_evt_valid   (enq_evt_valid),
    .i_evt_pop     (enq_evt_pop),
    .o_evt         (enq_evt),
    .o_msg_valid   (enq_msg_valid),
    .i_msg_pop     (enq_msg_pop),
    .o_msg         (enq_msg),
    .o_msg_gen     (enq_msg_gen),
    .o_pend_valid  (enq_pend_valid),
    .o_pend_voq    (enq_pend_voq),
    .o_arm_valid   (enq_arm_valid),
    .o_arm_voq     (enq_arm_voq),
    .o_arm_deq     (enq_arm_deq),
    .o_arm_gen     (enq_arm_gen)
  );

  // ---------------------------------------------------------------------------
  // Credit side
  // ---------------------------------------------------------------------------

  logic                      op_valid;
  voq_op_t                   op;
  logic                      idle_push;
  logic      [   VOQ_AW-1:0] idle_voq;
  logic      [   PKTS_W-1:0] idle_snap;
  logic                      cr_arm_valid;
  logic      [   VOQ_AW-1:0] cr_arm_voq;
  logic      [    BAL_W-1:0] cr_arm_amount;
  logic      [   PKTS_W-1:0] cr_arm_snap;
  logic                      cr_evt_valid;
  logic                      cr_evt_pop;
  elig_evt_t                 cr_evt;
  logic                      cr_msg_valid;
  logic                      cr_msg_pop;
  logic      [    DEV_W-1:0] cr_msg_peer;
  logic      [   PORT_W-1:0] cr_msg_port;
  logic      [     TC_W-1:0] cr_msg_tc;
  logic                      cr_msg_status;
  logic                      cr_msg_on;
  logic                      cr_msg_single;
  logic                      cr_msg_ret;
  logic      [    BAL_W-1:0] cr_msg_arg;
  logic                      cr_msg_settle;
  logic      [         31:0] cr_msg_settle_arg;
  logic      [    GEN_W-1:0] cr_msg_gen;
  logic                      cr_msg_room;
  logic                      cr_move_room;
  logic                      cr_pend_valid;
  logic      [   VOQ_AW-1:0] cr_pend_voq;
  logic                      tag_valid;
  logic      [    GEN_W-1:0] tag_gen;
  logic      [   MOVE_W-1:0] tag_moves;
  logic      [RPT_CNT_W-1:0] rpt_outstanding;
  logic                      peer_flush_valid;
  logic      [   VOQ_AW-1:0] peer_flush_voq;
  logic                      peer_flush_room;
  logic                      credit_taken;
  // Credit messages are counted as pk_voq_cin takes them
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      credit_in;
  /* verilator lint_on UNUSEDSIGNAL */
  // Flush completions are counted by pk_buf
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      flush_done;
  /* verilator lint_on UNUSEDSIGNAL */

  pk_voq_cin #(
    .BUILD    (BUILD),
    .INIT_AW  (INIT_AW),
    .RPT_DEPTH(RPT_DEPTH),
    .GEN_W    (GEN_W),
    .MOVE_W   (MOVE_W)
  ) u_cin (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_cfg            (i_cfg),
    .i_init_valid     (init_r),
    .i_init_addr      (init_addr_r),
    .i_map_wr         (map_wr),
    .i_attr_wr        (attr_move),
    .i_move_active    (burst_hold_r),
    .i_attr_old       (attr_old),
    .i_state_rd       (state_rd),
    .i_tbl_addr       (hold_r.addr),
    .i_tbl_wdata      (hold_r.wdata),
    .i_rpt_valid      (i_rpt_valid),
    .i_rpt            (i_rpt),
    .i_ctl_msg_valid  (i_ctl_msg_valid),
    .o_credit_taken   (credit_taken),
    .o_ctl_msg_ready  (o_ctl_msg_ready),
    .i_ctl_msg        (i_ctl_msg),
    .i_peer_gen       (gen_r),
    .i_idle_push      (idle_push),
    .i_idle_voq       (idle_voq),
    .i_idle_snap      (idle_snap),
    .i_arm_cr_valid   (cr_arm_valid),
    .i_arm_cr_voq     (cr_arm_voq),
    .i_arm_cr_amount  (cr_arm_amount),
    .i_arm_cr_snap    (cr_arm_snap),
    .i_arm_enq_valid  (enq_arm_valid),
    .i_arm_enq_voq    (enq_arm_voq),
    .i_arm_enq_deq    (enq_arm_deq),
    .i_arm_enq_gen    (enq_arm_gen),
    .i_tag_valid      (tag_valid),
    .i_tag_gen        (tag_gen),
    .i_tag_moves      (tag_moves),
    .o_rpt_outstanding(rpt_outstanding),
    .i_pend_cr_valid  (cr_pend_valid),
    .i_pend_cr_voq    (cr_pend_voq),
    .i_pend_enq_valid (enq_pend_valid),
    .i_pend_enq_voq   (enq_pend_voq),
    .i_msg_room       (cr_msg_room),
    .i_move_room      (cr_move_room),
    .i_peer_reset     (peer_reset),
    .i_flush_room     (peer_flush_room),
    .o_op_valid       (op_valid),
    .o_op             (op)
  );

  pk_voq_credit #(
    .BUILD    (BUILD),
    .INIT_AW  (INIT_AW),
    .RPT_DEPTH(RPT_DEPTH),
    .GEN_W    (GEN_W),
    .MOVE_W   (MOVE_W)
  ) u_credit (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_init_valid     (init_r),
    .i_init_addr      (init_addr_r),
    .i_attr_wr        (attr_wr),
    .i_move_active    (burst_hold_r),
    .i_tbl_addr       (hold_r.addr),
    .i_tbl_wdata      (hold_r.wdata),
    .i_op_valid       (op_valid),
    .i_op             (op),
    .i_efwd_valid     (efwd_valid),
    .i_efwd_voq       (efwd_voq),
    .i_efwd_pkts      (efwd_pkts),
    .i_efwd_bytes     (efwd_bytes),
    .i_efwd_gen       (efwd_gen),
    .o_cfwd_valid     (cfwd_valid),
    .o_cfwd_voq       (cfwd_voq),
    .o_cfwd_deq       (cfwd_deq),
    .o_cfwd_bal       (cfwd_bal),
    .o_cfwd_done      (cfwd_done),
    .o_cfwd_gen       (cfwd_gen),
    .o_cfwd_moves     (cfwd_moves),
    .o_cfwd_right     (cfwd_right),
    .o_cred_wr_en     (cred_wr_en),
    .o_cred_wr_addr   (cred_wr_addr),
    .o_cred_wr_deq    (cred_wr_deq),
    .o_cred_wr_bal    (cred_wr_bal),
    .o_cred_wr_done   (cred_wr_done),
    .o_cred_wr_gen    (cred_wr_gen),
    .o_cred_wr_moves  (cred_wr_moves),
    .o_cred_wr_right  (cred_wr_right),
    .i_rsv_valid      (rsv_valid_r),
    .i_rsv_voq        (rsv_voq_r),
    .i_peer_synced    (synced_r),
    .i_peer_gen       (gen_r),
    .o_idle_push      (idle_push),
    .o_idle_voq       (idle_voq),
    .o_idle_snap      (idle_snap),
    .o_arm_valid      (cr_arm_valid),
    .o_arm_voq        (cr_arm_voq),
    .o_arm_amount     (cr_arm_amount),
    .o_arm_snap       (cr_arm_snap),
    .o_evt_valid      (cr_evt_valid),
    .i_evt_pop        (cr_evt_pop),
    .o_evt            (cr_evt),
    .o_msg_valid      (cr_msg_valid),
    .i_msg_pop        (cr_msg_pop),
    .o_msg_peer       (cr_msg_peer),
    .o_msg_port       (cr_msg_port),
    .o_msg_tc         (cr_msg_tc),
    .o_msg_status     (cr_msg_status),
    .o_msg_on         (cr_msg_on),
    .o_msg_single     (cr_msg_single),
    .o_msg_ret        (cr_msg_ret),
    .o_msg_arg        (cr_msg_arg),
    .o_msg_settle     (cr_msg_settle),
    .o_msg_settle_arg (cr_msg_settle_arg),
    .o_msg_gen        (cr_msg_gen),
    .o_msg_room       (cr_msg_room),
    .o_move_room      (cr_move_room),
    .o_pend_valid     (cr_pend_valid),
    .o_pend_voq       (cr_pend_voq),
    .o_flush_req_valid(peer_flush_valid),
    .o_flush_req_voq  (peer_flush_voq),
    .o_tbl_rsp        (credit_rsp),
    .o_move_done      (move_done),
    .o_credit_in      (credit_in),
    .o_flush_done     (flush_done)
  );

  // ---------------------------------------------------------------------------
  // Burst path
  // ---------------------------------------------------------------------------

  pk_voq_burst #(
    .BUILD    (BUILD),
    .INIT_AW  (INIT_AW),
    .RPT_DEPTH(RPT_DEPTH),
    .GEN_W    (GEN_W),
    .MOVE_W   (MOVE_W)
  ) u_burst (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_init_valid      (init_r),
    .i_init_addr       (init_addr_r),
    .i_attr_wr         (attr_wr),
    .i_attr_rd         (attr_rd),
    .i_tbl_addr        (hold_r.addr),
    .i_tbl_wdata       (hold_r.wdata),
    .o_tbl_rsp         (burst_rsp),
    .i_burst_req_valid (burst_req_valid),
    .o_burst_req_ready (burst_req_ready),
    .i_burst_req       (burst_req),
    .i_flush_valid     (i_cmd.flush_valid),
    .i_flush_voq       (i_cmd.flush_voq),
    .i_peer_flush_valid(peer_flush_valid),
    .i_peer_flush_voq  (peer_flush_voq),
    .o_peer_flush_room (peer_flush_room),
    .i_hold            (burst_hold_r),
    .o_quiet           (burst_quiet),
    .o_attr_old        (attr_old),
    .i_peer_synced     (synced_r),
    .i_peer_gen        (gen_r),
    .i_cred_wr_en      (cred_wr_en),
    .i_cred_wr_addr    (cred_wr_addr),
    .i_cred_wr_bal     (cred_wr_bal),
    .i_cred_wr_done    (cred_wr_done),
    .i_cred_wr_gen     (cred_wr_gen),
    .i_cred_wr_moves   (cred_wr_moves),
    .i_cred_wr_right   (cred_wr_right),
    .i_cfwd_valid      (cfwd_valid),
    .i_cfwd_voq        (cfwd_voq),
    .i_cfwd_bal        (cfwd_bal),
    .i_cfwd_done       (cfwd_done),
    .i_cfwd_gen        (cfwd_gen),
    .i_cfwd_moves      (cfwd_moves),
    .i_cfwd_right      (cfwd_right),
    .o_burst_valid     (o_burst_valid),
    .i_burst_ready     (i_burst_ready),
    .o_burst           (o_burst),
    .o_tag_valid       (tag_valid),
    .o_tag_gen         (tag_gen),
    .o_tag_moves       (tag_moves),
    .i_rpt_outstanding (rpt_outstanding)
  );

  // ---------------------------------------------------------------------------
  // Eligibility events
  // ---------------------------------------------------------------------------

  // Credit-side events leave first: they cannot wait, and an older OFF or
  // ineligible event then never overtakes a newer enqueue event
  assign cr_evt_pop  = cr_evt_valid;
  assign enq_evt_pop = enq_evt_valid && !cr_evt_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_elig_valid <= 1'b0;
    end else begin
      o_elig_valid <= cr_evt_valid || enq_evt_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_elig <= cr_evt_valid ? cr_evt : enq_evt;
  end

  // ---------------------------------------------------------------------------
  // Control messages
  // ---------------------------------------------------------------------------

  // A credit-side entry may carry a credit return, a flow status and a
  // settle for the same VOQ, which leave in that order. Messages to a peer
  // that is not synced are dropped here, and the walker sends ON again once
  // it is. So are messages of either side decided in a session that a peer
  // reset has ended.
  typedef enum logic [1:0] {
    PART_RET,
    PART_STATUS,
    PART_SETTLE
  } part_e;

  // Credit settle (type 11), which pk_ctl carries to the peer's scheduler

  logic            out_valid_r;
  peer_msg_t       out_r;
  logic      [2:0] sent_r;
  logic      [2:0] parts;
  logic      [2:0] left;
  part_e           part;
  logic            last_part;
  logic            load;
  peer_msg_t       cr_out;
  logic            cr_out_synced;
  logic            enq_out_synced;

  assign load  = !out_valid_r || i_ctl_msg_ready;
  assign parts = {cr_msg_settle, cr_msg_status, cr_msg_ret};
  assign left  = parts & ~sent_r;

  always_comb begin
    part = PART_SETTLE;
    if (left[PART_STATUS]) begin
      part = PART_STATUS;
    end
    if (left[PART_RET]) begin
      part = PART_RET;
    end
    last_part = ((left & ~(3'b001 << part)) == '0);
  end

  always_comb begin
    cr_out          = '0;
    cr_out.peer     = cr_msg_peer;
    cr_out.msg.port = cr_msg_port;
    cr_out.msg.tc   = cr_msg_tc;
    case (part)
      PART_RET: begin
        cr_out.msg.msg_type = MSG_CREDIT_RET;
        // Negative only from the renewal of a VOQ_ATTR write
        cr_out.msg.arg      = $unsigned(32'($signed(cr_msg_arg)));
      end
      PART_STATUS: begin
        cr_out.msg.msg_type = MSG_FLOW_STATUS;
        cr_out.msg.on       = cr_msg_on;
        cr_out.msg.arg[STATUS_ARG_SINGLE] = cr_msg_on && cr_msg_single;
      end
      PART_SETTLE: begin
        cr_out.msg.msg_type = MSG_CREDIT_SETTLE;
        {cr_out.msg.reserved_tc, cr_out.msg.tag} = cr_msg_settle_arg[31-:CREDIT_COUNT_W];
        cr_out.msg.arg      = $unsigned(32'($signed(cr_msg_settle_arg[31-CREDIT_COUNT_W:0])));
      end
      default: begin
      end
    endcase
  end

  assign cr_out_synced  = synced_r[cr_msg_peer[DEV_AW-1:0]] && (cr_msg_gen == gen_r[cr_msg_peer[DEV_AW-1:0]]);
  assign enq_out_synced = synced_r[enq_msg.peer[DEV_AW-1:0]]
                       && (enq_msg_gen == gen_r[enq_msg.peer[DEV_AW-1:0]]);
  assign cr_msg_pop = load && cr_msg_valid && last_part;
  assign enq_msg_pop = load && enq_msg_valid && !cr_msg_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      sent_r      <= '0;
    end else if (load) begin
      if (cr_msg_valid) begin
        out_valid_r <= cr_out_synced;
        sent_r      <= last_part ? '0 : (sent_r | (3'b001 << part));
      end else begin
        out_valid_r <= enq_msg_valid && enq_out_synced;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      out_r <= cr_msg_valid ? cr_out : enq_msg;
    end
  end

  assign o_ctl_msg_valid = out_valid_r;
  assign o_ctl_msg       = out_r;

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------

  logic sent;

  assign sent = o_ctl_msg_valid && i_ctl_msg_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_stats <= '0;
    end else begin
      o_stats.credit_in       <= credit_taken;
      o_stats.credit_returned <= sent && (out_r.msg.msg_type == MSG_CREDIT_RET);
      o_stats.status_on_sent  <= sent && (out_r.msg.msg_type == MSG_FLOW_STATUS) && out_r.msg.on;
      o_stats.status_off_sent <= sent && (out_r.msg.msg_type == MSG_FLOW_STATUS) && !out_r.msg.on;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_one_table_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_tbl_valid && mine) |-> !hold_valid_r);

  // The next table request comes after the answer of a VOQ_ATTR write
  a_no_request_in_move :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_tbl_valid && mine) |-> !burst_hold_r);

  a_move_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) move_done |-> (burst_hold_r && !hold_valid_r));

  a_msg_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ctl_msg_valid && !i_ctl_msg_ready) |=> (o_ctl_msg_valid && $stable(
    o_ctl_msg
  )));

  a_rsv_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_voq_rsv_valid && i_voq_rsv.reserved) |-> ((|rsv_hit) || rsv_free));

  a_voq_ports :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_enq_valid |-> (i_enq.mc || ({1'b0, i_enq.voq} < (VOQ_W + 1)'(VOQ_PORTS * CLASSES))));
`endif

endmodule
