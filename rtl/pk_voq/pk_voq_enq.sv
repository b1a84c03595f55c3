// =============================================================================
// pk_voq_enq.sv : enqueue side, replication and enqueued totals
// =============================================================================

module pk_voq_enq
  import pk_pkg::*;
#(
  parameter  build_t      BUILD   = BUILD_DEFAULT,
  parameter  int unsigned INIT_AW = 14,
  localparam int unsigned SLOTS   = BUILD.rsv_flows,
  localparam int unsigned DEVICES = BUILD.devices,
  localparam int unsigned VOQ_AW  = $clog2(BUILD.voqs),
  localparam int unsigned PKTS_W  = 16,
  localparam int unsigned TOT_W   = BAL_W,
  parameter  int unsigned GEN_W   = VOQ_GEN_W
) (
  input logic i_clk,
  input logic i_rst_n,

  // Table clear and table access
  input  logic                   i_init_valid,
  input  logic     [INIT_AW-1:0] i_init_addr,
  input  logic                   i_attr_wr,
  input  logic                   i_group_wr,
  input  logic                   i_member_wr,
  input  logic                   i_group_rd,
  input  logic                   i_member_rd,
  // Table words carry fields of other tables
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic     [       15:0] i_tbl_addr,
  input  logic     [       31:0] i_tbl_wdata,
  /* verilator lint_on UNUSEDSIGNAL */
  output tbl_rsp_t               o_tbl_rsp,

  // Enqueue requests
  input  logic     i_enq_valid,
  output logic     o_enq_ready,
  input  enq_req_t i_enq,

  // Descriptors
  output logic      o_desc_valid,
  input  logic      i_desc_ready,
  output desc_enq_t o_desc,

  // Credit-side copy and its writes in flight (C3 to C6)
  input logic                                 i_cred_wr_en,
  input logic        [VOQ_AW-1:0]             i_cred_wr_addr,
  input logic        [PKTS_W-1:0]             i_cred_wr_deq,
  input logic signed [ BAL_W-1:0]             i_cred_wr_bal,
  input logic        [ GEN_W-1:0]             i_cred_wr_gen,
  // C3 has no values yet, and C6 is matched a cycle earlier as C5
  /* verilator lint_off UNUSEDSIGNAL */
  input logic        [       3:0]             i_cfwd_valid,
  input logic        [       3:0][VOQ_AW-1:0] i_cfwd_voq,
  input logic        [       3:0][PKTS_W-1:0] i_cfwd_deq,
  input logic        [       3:0][ BAL_W-1:0] i_cfwd_bal,
  input logic        [       3:0][ GEN_W-1:0] i_cfwd_gen,
  /* verilator lint_on UNUSEDSIGNAL */

  // Enqueue writes in flight (E2 to E6), and the copy write
  output logic [4:0]             o_efwd_valid,
  output logic [4:0][VOQ_AW-1:0] o_efwd_voq,
  output logic [4:0][PKTS_W-1:0] o_efwd_pkts,
  output logic [4:0][ TOT_W-1:0] o_efwd_bytes,
  output logic [4:0][ GEN_W-1:0] o_efwd_gen,

  // Reserved VOQs and peers
  input logic [  SLOTS-1:0]            i_rsv_valid,
  input logic [  SLOTS-1:0][VOQ_W-1:0] i_rsv_voq,
  input logic [DEVICES-1:0]            i_peer_synced,
  input logic [DEVICES-1:0][GEN_W-1:0] i_peer_gen,

  // Events and flow status, and flow status owed for lack of room
  output logic                   o_evt_valid,
  input  logic                   i_evt_pop,
  output elig_evt_t              o_evt,
  output logic                   o_msg_valid,
  input  logic                   i_msg_pop,
  output peer_msg_t              o_msg,
  output logic       [GEN_W-1:0] o_msg_gen,
  output logic                   o_pend_valid,
  output logic      [VOQ_AW-1:0] o_pend_voq,

  // A wait for credit that an ON starts, for the resend queue
  output logic              o_arm_valid,
  output logic [VOQ_AW-1:0] o_arm_voq,
  output logic [PKTS_W-1:0] o_arm_deq,
  output logic [ GEN_W-1:0] o_arm_gen
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned VOQS = BUILD.voqs;
  localparam int unsigned VOQ_PORTS = BUILD.voq_ports;
  localparam int unsigned GROUPS = BUILD.mc_groups;
  localparam int unsigned MEMBERS = BUILD.mc_members;
  localparam int unsigned VP_AW = $clog2(VOQ_PORTS);
  localparam int unsigned GROUP_AW = $clog2(GROUPS);
  localparam int unsigned MEMBER_AW = $clog2(MEMBERS);
  localparam int unsigned ATTR_W = DEV_W + PORT_W;
  localparam int unsigned GROUP_W = MC_MEMBER_W + MC_REFS_W;
  localparam int unsigned OWN_W = PKTS_W + TOT_W;
  localparam int unsigned COPY_W = PKTS_W + BAL_W + GEN_W;
  localparam int unsigned OUT_DEPTH = 16;
  localparam int unsigned CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned MSG_DEPTH = 4;

  // A packet costs at most its length plus 255, the largest overhead
  localparam int unsigned COST_MARGIN = 256;
  localparam int unsigned LACK_W = BAL_W + 1;

  function automatic logic [VOQ_W-1:0] full_voq(logic [VOQ_AW-1:0] voq);
    full_voq             = '0;
    full_voq[VOQ_AW-1:0] = voq;
  endfunction

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------

  logic                  group_wr_en;
  logic [  GROUP_AW-1:0] group_wr_addr;
  logic [   GROUP_W-1:0] group_wr_data;
  logic                  group_rd_en;
  logic [  GROUP_AW-1:0] group_rd_addr;
  logic [   GROUP_W-1:0] group_rd_data;

  logic                  member_wr_en;
  logic [ MEMBER_AW-1:0] member_wr_addr;
  logic [VOQ_PORT_W-1:0] member_wr_data;
  logic                  member_rd_en;
  logic [ MEMBER_AW-1:0] member_rd_addr;
  logic [VOQ_PORT_W-1:0] member_rd_data;

  logic                  attr_wr_en;
  logic [     VP_AW-1:0] attr_wr_addr;
  logic [    ATTR_W-1:0] attr_wr_data;
  logic [    ATTR_W-1:0] attr_rd_data;

  logic                  own_wr_en;
  logic [    VOQ_AW-1:0] own_wr_addr;
  logic [     OWN_W-1:0] own_wr_data;
  logic [     OWN_W-1:0] own_rd_data;

  logic                  copy_wr_en;
  logic [    VOQ_AW-1:0] copy_wr_addr;
  logic [    COPY_W-1:0] copy_wr_data;
  logic [    COPY_W-1:0] copy_rd_data;

  logic                  e0_valid;
  logic [    VOQ_AW-1:0] e0_voq;

  always_comb begin
    group_wr_en    = i_group_wr;
    group_wr_addr  = i_tbl_addr[GROUP_AW-1:0];
    group_wr_data  = {i_tbl_wdata[16+:MC_REFS_W], i_tbl_wdata[MC_MEMBER_W-1:0]};
    member_wr_en   = i_member_wr;
    member_wr_addr = i_tbl_addr[MEMBER_AW-1:0];
    member_wr_data = i_tbl_wdata[VOQ_PORT_W-1:0];
    attr_wr_en     = i_attr_wr;
    attr_wr_addr   = i_tbl_addr[VP_AW-1:0];
    attr_wr_data   = {i_tbl_wdata[8+:PORT_W], i_tbl_wdata[DEV_W-1:0]};
    copy_wr_en     = i_cred_wr_en;
    copy_wr_addr   = i_cred_wr_addr;
    copy_wr_data   = {i_cred_wr_deq, i_cred_wr_bal, i_cred_wr_gen};
    if (i_init_valid) begin
      group_wr_en    = ({1'b0, i_init_addr} < (INIT_AW + 1)'(GROUPS));
      group_wr_addr  = i_init_addr[GROUP_AW-1:0];
      group_wr_data  = '0;
      member_wr_en   = ({1'b0, i_init_addr} < (INIT_AW + 1)'(MEMBERS));
      member_wr_addr = i_init_addr[MEMBER_AW-1:0];
      member_wr_data = '0;
      attr_wr_en     = ({1'b0, i_init_addr} < (INIT_AW + 1)'(VOQ_PORTS));
      attr_wr_addr   = i_init_addr[VP_AW-1:0];
      attr_wr_data   = '0;
      copy_wr_en     = ({1'b0, i_init_addr} < (INIT_AW + 1)'(VOQS));
      copy_wr_addr   = i_init_addr[VOQ_AW-1:0];
      copy_wr_data   = '0;
    end
  end

  pk_ram_1r1w #(
    .WIDTH(GROUP_W),
    .DEPTH(GROUPS)
  ) u_group (
    .i_clk    (i_clk),
    .i_wr_en  (group_wr_en),
    .i_wr_addr(group_wr_addr),
    .i_wr_data(group_wr_data),
    .i_rd_en  (group_rd_en),
    .i_rd_addr(group_rd_addr),
    .o_rd_data(group_rd_data)
  );

  pk_ram_1r1w #(
    .WIDTH(VOQ_PORT_W),
    .DEPTH(MEMBERS)
  ) u_member (
    .i_clk    (i_clk),
    .i_wr_en  (member_wr_en),
    .i_wr_addr(member_wr_addr),
    .i_wr_data(member_wr_data),
    .i_rd_en  (member_rd_en),
    .i_rd_addr(member_rd_addr),
    .o_rd_data(member_rd_data)
  );

  // Three copies of a small table cost less on macros than in flops
  pk_ram_1r1w #(
    .WIDTH       (ATTR_W),
    .DEPTH       (VOQ_PORTS),
    .FORCE_MACROS(1'b1)
  ) u_attr (
    .i_clk    (i_clk),
    .i_wr_en  (attr_wr_en),
    .i_wr_addr(attr_wr_addr),
    .i_wr_data(attr_wr_data),
    .i_rd_en  (e0_valid),
    .i_rd_addr(e0_voq[VOQ_AW-1:TC_W]),
    .o_rd_data(attr_rd_data)
  );

  pk_ram_1r1w #(
    .WIDTH(OWN_W),
    .DEPTH(VOQS)
  ) u_enqueued (
    .i_clk    (i_clk),
    .i_wr_en  (own_wr_en),
    .i_wr_addr(own_wr_addr),
    .i_wr_data(own_wr_data),
    .i_rd_en  (e0_valid),
    .i_rd_addr(e0_voq),
    .o_rd_data(own_rd_data)
  );

  pk_ram_1r1w #(
    .WIDTH(COPY_W),
    .DEPTH(VOQS)
  ) u_credit_copy (
    .i_clk    (i_clk),
    .i_wr_en  (copy_wr_en),
    .i_wr_addr(copy_wr_addr),
    .i_wr_data(copy_wr_data),
    .i_rd_en  (e0_valid),
    .i_rd_addr(e0_voq),
    .o_rd_data(copy_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Sequencer: one enqueue or one replica per cycle
  // ---------------------------------------------------------------------------

  // A multicast request walks the member list and emits one replica per
  // cycle. Its replica count and member base were read together at
  // admission and travel with the request, so the group table here serves
  // only software reads.
  typedef struct packed {
    logic                   mc;
    logic [VOQ_W-1:0]       voq;
    logic [PAGE_W-1:0]      first_page;
    logic [LEN_W-1:0]       length;
    logic [PORT_W-1:0]      src_port;
    logic [PKT_PAGES_W-1:0] pages;
    logic                   set_refs;
    logic [MC_REFS_W-1:0]   refs;
  } op_t;

  logic                         q_valid_r;
  op_t                          q_req_r;
  op_t                          q_req_in;
  logic       [  MC_REFS_W-1:0] q_count_r;
  logic       [  MC_REFS_W-1:0] q_index_r;
  logic       [MC_MEMBER_W-1:0] q_base_r;
  logic                         q_emit;
  logic                         q_last;
  logic                         q_done;
  logic                         gate;
  logic                         tbl_rd_r;
  logic                         tbl_group_r;
  logic                         take;
  // Member addresses wrap at the table size
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [MC_MEMBER_W-1:0] member_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                         q1_valid;
  op_t                          q1_op;
  logic                         q2_valid;
  op_t                          q2_op;
  logic                         q2_tbl;
  logic                         q1_tbl;
  logic                         q1_tbl_group;
  logic                         q2_tbl_group;
  op_t                          q2_resolved;

  assign q_last         = !q_req_r.mc || (q_index_r == q_count_r - 1'b1);
  assign q_emit         = q_valid_r && gate && !tbl_rd_r;
  assign q_done         = q_emit && q_last;

  assign o_enq_ready    = !i_init_valid && !tbl_rd_r && (!q_valid_r || q_done);
  assign take           = i_enq_valid && o_enq_ready;

  // Table reads borrow the group and member ports for one cycle
  assign member_sum     = q_base_r + MC_MEMBER_W'(q_index_r);
  assign group_rd_en    = tbl_rd_r;
  assign group_rd_addr  = i_tbl_addr[GROUP_AW-1:0];
  assign member_rd_en   = q_emit || tbl_rd_r;
  assign member_rd_addr = tbl_rd_r ? i_tbl_addr[MEMBER_AW-1:0] : member_sum[MEMBER_AW-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_valid_r <= 1'b0;
      q_index_r <= '0;
      tbl_rd_r  <= 1'b0;
    end else begin
      if (i_group_rd || i_member_rd) begin
        tbl_rd_r <= 1'b1;
      end else begin
        tbl_rd_r <= 1'b0;
      end

      if (q_emit) begin
        q_index_r <= q_index_r + 1'b1;
      end

      if (q_done) begin
        q_valid_r <= 1'b0;
      end
      if (take) begin
        q_valid_r <= 1'b1;
        q_index_r <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      q_req_r   <= q_req_in;
      q_count_r <= i_enq.refs;
      q_base_r  <= i_enq.base;
    end
    tbl_group_r  <= i_group_rd;
    q1_tbl_group <= tbl_group_r;
    q2_tbl_group <= q1_tbl_group;
  end

  // Request fields kept for the replicas
  always_comb begin
    q_req_in            = '0;
    q_req_in.mc         = i_enq.mc;
    q_req_in.voq        = i_enq.voq;
    q_req_in.first_page = i_enq.first_page;
    q_req_in.length     = i_enq.length;
    q_req_in.src_port   = i_enq.src_port;
    q_req_in.pages      = i_enq.pages;
  end

  // Q1 and Q2 wait for the member read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q1_valid <= 1'b0;
      q2_valid <= 1'b0;
      q1_tbl   <= 1'b0;
      q2_tbl   <= 1'b0;
    end else begin
      q1_valid <= q_emit;
      q2_valid <= q1_valid;
      q1_tbl   <= tbl_rd_r;
      q2_tbl   <= q1_tbl;
    end
  end

  always_ff @(posedge i_clk) begin
    q1_op          <= q_req_r;
    q1_op.set_refs <= (q_index_r == '0);
    q1_op.refs     <= q_req_r.mc ? q_count_r : MC_REFS_W'(1);
    q2_op          <= q1_op;
  end

  // Replicas take their VOQ port from the member entry
  always_comb begin
    q2_resolved = q2_op;
    if (q2_op.mc) begin
      q2_resolved.voq = full_voq({member_rd_data[VP_AW-1:0], q2_op.voq[TC_W-1:0]});
    end
  end

  // Group and member reads for software
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tbl_rsp <= '0;
    end else begin
      o_tbl_rsp.valid <= q2_tbl;
      o_tbl_rsp.rdata <= '0;
      if (q2_tbl) begin
        if (q2_tbl_group) begin
          o_tbl_rsp.rdata <= {
            5'd0, group_rd_data[GROUP_W-1:MC_MEMBER_W], 2'd0, group_rd_data[MC_MEMBER_W-1:0]
          };
        end else begin
          o_tbl_rsp.rdata <= {22'd0, member_rd_data};
        end
      end
    end
  end


  // ---------------------------------------------------------------------------
  // Enqueued totals, read-modify-write
  // ---------------------------------------------------------------------------

  // E0 reads, E2 adds, E3 writes. E2 takes its own missed writes from E3 to
  // E5 and the credit side's from C4 to C6.
  logic                     e1_valid;
  logic                     e2_valid;
  logic                     e3_valid;
  logic                     e4_valid;
  logic                     e5_valid;
  logic                     e6_valid;
  op_t                      e0_op;
  op_t                      e1_op;
  op_t                      e2_op;
  op_t                      e3_op;
  logic        [VOQ_AW-1:0] e1_voq;
  logic        [VOQ_AW-1:0] e2_voq;
  logic        [VOQ_AW-1:0] e3_voq;
  logic        [VOQ_AW-1:0] e4_voq;
  logic        [VOQ_AW-1:0] e5_voq;
  logic        [VOQ_AW-1:0] e6_voq;
  logic        [       2:0] e2_own_fwd;
  logic        [       2:0] e2_cred_fwd;
  logic        [PKTS_W-1:0] e2_pkts;
  logic        [ TOT_W-1:0] e2_bytes;
  logic        [PKTS_W-1:0] e2_deq;
  logic signed [ BAL_W-1:0] e2_bal;
  logic        [ GEN_W-1:0] e2_gen;
  logic                     e2_stale;
  logic                     e2_rsv;
  logic        [PKTS_W-1:0] e3_pkts;
  logic        [ GEN_W-1:0] e3_gen;
  logic        [ GEN_W-1:0] e4_gen;
  logic        [ GEN_W-1:0] e5_gen;
  logic        [ GEN_W-1:0] e6_gen;
  logic        [ TOT_W-1:0] e3_bytes;
  logic        [PKTS_W-1:0] e4_pkts;
  logic        [ TOT_W-1:0] e4_bytes;
  logic        [PKTS_W-1:0] e5_pkts;
  logic        [ TOT_W-1:0] e5_bytes;
  logic        [PKTS_W-1:0] e6_pkts;
  logic        [ TOT_W-1:0] e6_bytes;
  logic                     e3_was_empty;
  logic                     e3_eligible;
  logic                     e3_on;
  logic                     e3_single;
  logic signed [LACK_W-1:0] e2_lack;
  logic                     e3_wait;
  logic        [PKTS_W-1:0] e3_deq;
  logic                     e3_rsv;
  logic        [ DEV_W-1:0] e3_dev;
  logic        [PORT_W-1:0] e3_port;
  logic                     e3_synced;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e0_valid <= 1'b0;
      e1_valid <= 1'b0;
      e2_valid <= 1'b0;
      e3_valid <= 1'b0;
      e4_valid <= 1'b0;
      e5_valid <= 1'b0;
      e6_valid <= 1'b0;
    end else begin
      e0_valid <= q2_valid;
      e1_valid <= e0_valid;
      e2_valid <= e1_valid;
      e3_valid <= e2_valid;
      e4_valid <= e3_valid;
      e5_valid <= e4_valid;
      e6_valid <= e5_valid;
    end
  end

  assign e0_voq = e0_op.voq[VOQ_AW-1:0];

  always_ff @(posedge i_clk) begin
    e0_op <= q2_resolved;
    e1_op <= e0_op;
    e2_op <= e1_op;
    e3_op <= e2_op;
    e1_voq <= e0_voq;
    e2_voq <= e1_voq;
    e3_voq <= e2_voq;
    e4_voq <= e3_voq;
    e5_voq <= e4_voq;
    e6_voq <= e5_voq;

    e2_own_fwd <= {
      e4_valid && (e4_voq == e1_voq), e3_valid && (e3_voq == e1_voq), e2_valid && (e2_voq == e1_voq)
    };
    e2_cred_fwd <= {
      i_cfwd_valid[2] && (i_cfwd_voq[2] == e1_voq),
      i_cfwd_valid[1] && (i_cfwd_voq[1] == e1_voq),
      i_cfwd_valid[0] && (i_cfwd_voq[0] == e1_voq)
    };
    e2_rsv <= 1'b0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (i_rsv_valid[s] && (i_rsv_voq[s] == e1_op.voq)) begin
        e2_rsv <= 1'b1;
      end
    end

    e4_pkts  <= e3_pkts;
    e4_bytes <= e3_bytes;
    e5_pkts  <= e4_pkts;
    e5_bytes <= e4_bytes;
    e6_pkts  <= e5_pkts;
    e6_bytes <= e5_bytes;
    e4_gen   <= e3_gen;
    e5_gen   <= e4_gen;
    e6_gen   <= e5_gen;
  end

  // Forwarded totals, newest first
  always_comb begin
    {e2_pkts, e2_bytes} = own_rd_data;
    if (e2_own_fwd[2]) begin
      {e2_pkts, e2_bytes} = {e5_pkts, e5_bytes};
    end
    if (e2_own_fwd[1]) begin
      {e2_pkts, e2_bytes} = {e4_pkts, e4_bytes};
    end
    if (e2_own_fwd[0]) begin
      {e2_pkts, e2_bytes} = {e3_pkts, e3_bytes};
    end

    {e2_deq, e2_bal, e2_gen} = copy_rd_data;
    if (e2_cred_fwd[2]) begin
      e2_deq = i_cfwd_deq[3];
      e2_bal = $signed(i_cfwd_bal[3]);
      e2_gen = i_cfwd_gen[3];
    end
    if (e2_cred_fwd[1]) begin
      e2_deq = i_cfwd_deq[2];
      e2_bal = $signed(i_cfwd_bal[2]);
      e2_gen = i_cfwd_gen[2];
    end
    if (e2_cred_fwd[0]) begin
      e2_deq = i_cfwd_deq[1];
      e2_bal = $signed(i_cfwd_bal[1]);
      e2_gen = i_cfwd_gen[1];
    end
  end

  // A balance of an older generation counts as zero, because the credit side
  // writes it off before it acts on the VOQ
  assign e2_stale = (e2_gen != i_peer_gen[attr_rd_data[$clog2(DEVICES)-1:0]]);

  // Credit the new packet lacks, never understated
  assign e2_lack  = $signed(LACK_W'(e2_op.length) + LACK_W'(COST_MARGIN))
                  - (e2_stale ? $signed(LACK_W'(0)) : $signed({e2_bal[BAL_W-1], e2_bal}));

  always_ff @(posedge i_clk) begin
    e3_pkts <= e2_pkts + 1'b1;
    e3_bytes <= e2_bytes + TOT_W'(e2_op.length);
    e3_was_empty <= (e2_pkts == e2_deq);
    e3_gen <= i_peer_gen[attr_rd_data[$clog2(DEVICES)-1:0]];
    e3_eligible <= !e2_stale && (e2_bal > 0);
    e3_on <= e2_stale || (e2_bal <= 0);
    e3_single <= (e2_lack < $signed(LACK_W'(CREDIT_BYTES)));
    e3_wait <= !e2_stale && (e2_bal <= 0);
    e3_deq <= e2_deq;
    e3_rsv <= e2_rsv;
    e3_dev <= attr_rd_data[DEV_W-1:0];
    e3_port <= attr_rd_data[ATTR_W-1:DEV_W];
    e3_synced <= i_peer_synced[attr_rd_data[$clog2(
      DEVICES
    )-1:0]] && ({1'b0, attr_rd_data[DEV_W-1:0]} < (DEV_W + 1)'(DEVICES));
  end

  assign own_wr_en = i_init_valid ? ({1'b0, i_init_addr} < (INIT_AW + 1)'(VOQS)) : e3_valid;
  assign own_wr_addr = i_init_valid ? i_init_addr[VOQ_AW-1:0] : e3_voq;
  assign own_wr_data = i_init_valid ? '0 : {e3_pkts, e3_bytes};

  assign o_efwd_valid = {e6_valid, e5_valid, e4_valid, e3_valid, e2_valid};
  assign o_efwd_voq = {e6_voq, e5_voq, e4_voq, e3_voq, e2_voq};
  assign o_efwd_pkts = {e6_pkts, e5_pkts, e4_pkts, e3_pkts, PKTS_W'(0)};
  assign o_efwd_bytes = {e6_bytes, e5_bytes, e4_bytes, e3_bytes, TOT_W'(0)};
  assign o_efwd_gen = {e6_gen, e5_gen, e4_gen, e3_gen, GEN_W'(0)};

  // ---------------------------------------------------------------------------
  // Descriptors, events and flow status
  // ---------------------------------------------------------------------------

  // The sequencer emits only when the descriptor and event FIFOs have room
  // for all the operations still in the pipeline. Flow status never holds
  // an enqueue: an ON that finds its queue full is owed instead.
  logic      [                CNT_W-1:0] desc_count;
  logic      [                CNT_W-1:0] evt_count;
  // Only fullness matters for the status queue
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [$clog2(MSG_DEPTH + 1)-1:0] msg_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [                      2:0] inflight;
  desc_enq_t                             desc_in;
  elig_evt_t                             evt_in;
  peer_msg_t                             msg_in;
  logic                                  desc_in_ready;
  logic                                  evt_in_ready;
  logic                                  msg_in_ready;
  logic                                  evt_push;
  logic                                  msg_push;

  assign inflight = 3'(q1_valid) + 3'(q2_valid) + 3'(e0_valid) + 3'(e1_valid) + 3'(e2_valid) + 3'(e3_valid);
  assign gate     = ((desc_count + CNT_W'(inflight)) < CNT_W'(OUT_DEPTH))
                 && ((evt_count + CNT_W'(inflight)) < CNT_W'(OUT_DEPTH));

  always_comb begin
    desc_in             = '0;
    desc_in.voq         = e3_op.voq;
    desc_in.first_page  = e3_op.first_page;
    desc_in.length      = e3_op.length;
    desc_in.src_port    = e3_op.src_port;
    desc_in.pages       = e3_op.pages;
    desc_in.mc          = e3_op.mc;
    desc_in.set_refs    = e3_op.set_refs;
    desc_in.refs        = e3_op.refs;

    evt_in              = '0;
    evt_in.voq          = e3_op.voq;
    evt_in.dst_dev      = e3_dev;
    evt_in.eligible     = 1'b1;
    evt_in.reserved     = e3_rsv;
    evt_in.burst_done   = 1'b0;

    msg_in              = '0;
    msg_in.peer         = e3_dev;
    msg_in.msg.msg_type = MSG_FLOW_STATUS;
    msg_in.msg.port     = e3_port;
    msg_in.msg.tc       = e3_op.voq[TC_W-1:0];
    msg_in.msg.on       = 1'b1;
    msg_in.msg.arg[STATUS_ARG_SINGLE] = e3_single;
  end

  // An enqueue to an empty VOQ makes it eligible if it holds credit. It
  // asks for credit only at a balance at or below zero, because a burst
  // that finds the packet too large for a positive balance returns that
  // balance and asks then.
  assign evt_push = e3_valid && e3_was_empty && e3_eligible;
  assign msg_push = e3_valid && e3_was_empty && e3_on && e3_synced;

  // The descriptor is sent after the totals are written, so a burst can never
  // report a packet that the totals do not hold yet
  pk_fifo #(
    .WIDTH($bits(desc_enq_t)),
    .DEPTH(OUT_DEPTH)
  ) u_desc_q (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(e3_valid),
    .o_ready(desc_in_ready),
    .i_data (desc_in),
    .o_valid(o_desc_valid),
    .i_ready(i_desc_ready),
    .o_data (o_desc),
    .o_count(desc_count)
  );

  pk_fifo #(
    .WIDTH($bits(elig_evt_t)),
    .DEPTH(OUT_DEPTH)
  ) u_evt_q (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(evt_push),
    .o_ready(evt_in_ready),
    .i_data (evt_in),
    .o_valid(o_evt_valid),
    .i_ready(i_evt_pop),
    .o_data (o_evt),
    .o_count(evt_count)
  );

  assign o_pend_valid = msg_push && !msg_in_ready;
  assign o_pend_voq   = e3_voq;

  // An ON at or below zero balance starts a wait for credit. A stale word is
  // left to the credit side, which arms the wait when it renews the word.
  assign o_arm_valid  = msg_push && e3_wait;
  assign o_arm_voq    = e3_voq;
  assign o_arm_deq    = e3_deq;
  assign o_arm_gen    = e3_gen;

  // Each ON keeps the generation of its device at its decision, so that
  // the output drops it once a reset of the device has ended that session
  pk_fifo #(
    .WIDTH($bits(peer_msg_t) + $bits(e3_gen)),
    .DEPTH(MSG_DEPTH)
  ) u_msg_q (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(msg_push && msg_in_ready),
    .o_ready(msg_in_ready),
    .i_data ({msg_in, e3_gen}),
    .o_valid(o_msg_valid),
    .i_ready(i_msg_pop),
    .o_data ({o_msg, o_msg_gen}),
    .o_count(msg_count)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_desc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) e3_valid |-> desc_in_ready);

  a_evt_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) evt_push |-> evt_in_ready);

  a_table_read_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_group_rd || i_member_rd) |-> !tbl_rd_r);

  a_desc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_desc_valid && !i_desc_ready) |=> (o_desc_valid && $stable(
    o_desc
  )));
`endif

endmodule
