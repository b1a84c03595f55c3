// =============================================================================
// pk_ing_rx_pool.sv : shared pool, thresholds and reserved minimums
// =============================================================================

module pk_ing_rx_pool
  import pk_pkg::*;
#(
  parameter  build_t      BUILD = BUILD_DEFAULT,
  localparam int unsigned SLOTS = BUILD.rsv_flows
) (
  input logic      i_clk,
  input logic      i_rst_n,
  // The configuration carries fields of other units
  /* verilator lint_off UNUSEDSIGNAL */
  input regs_cfg_t i_cfg,
  /* verilator lint_on UNUSEDSIGNAL */

  // Buffer state
  input logic [     PAGE_W:0] i_free_pages,
  input logic [     DESC_W:0] i_free_descs,
  input logic [MC_REFS_W-1:0] i_max_group,

  // Pages admitted but not yet taken by pk_buf
  input logic i_page_inc,
  input logic i_page_dec,

  // Slot page counts
  input logic                          i_adm_valid,
  input logic        [      SLOTS-1:0] i_adm_slot,
  input logic signed [            7:0] i_adm_delta,
  input logic                          i_rel_valid,
  input logic        [      SLOTS-1:0] i_rel_slot,
  input logic        [     PAGE_W+2:0] i_rel_step,
  input logic        [     PAGE_W+2:0] i_rel_step_up,
  input logic        [     PAGE_W+2:0] i_rel_step_down,

  // Committed slots, seen by admission
  output logic [SLOTS-1:0]            o_slot_valid,
  output logic [SLOTS-1:0][VOQ_W-1:0] o_slot_voq,
  output logic [SLOTS-1:0][ PAGE_W:0] o_slot_min,
  output logic [SLOTS-1:0]            o_slot_changed,

  // Admission limits
  output logic        [CLASSES-1:0][PAGE_W:0] o_thr,
  output logic        [   PAGE_W:0]           o_free_shared,
  output logic        [   PAGE_W:0]           o_free_room,
  output logic signed [ DESC_W+1:0]           o_desc_base,

  // Reservations from pk_ctl
  input  logic     i_rsv_valid,
  // Peer and rate are for the egress scheduler
  /* verilator lint_off UNUSEDSIGNAL */
  input  rsv_req_t i_rsv,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic     o_rsv_rsp_valid,
  output rsv_rsp_t o_rsv_rsp,

  // TBL_VOQ_MIN
  input  logic     i_tbl_valid,
  // The table id has been decoded already
  /* verilator lint_off UNUSEDSIGNAL */
  input  tbl_req_t i_tbl_req,
  /* verilator lint_on UNUSEDSIGNAL */
  output tbl_rsp_t o_tbl_rsp
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned CNT_W = PAGE_W + 1;
  localparam int unsigned SLOT_AW = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned TREE_LVLS = SLOT_AW;
  localparam int unsigned TREE_N = 2 ** TREE_LVLS;
  localparam int unsigned ASIDE_W = CNT_W + 1 + TREE_LVLS;
  localparam int unsigned SHARED_W = ASIDE_W + 2;

  // A slot sets aside its minimum plus the rest of one maximum packet
  localparam int unsigned RSV_EXTRA = MAX_PKT_PAGES - 1;

  // Global headroom of one maximum packet, plus the pages that the threshold
  // pipeline can admit before it sees them
  localparam int unsigned ADMIT_SLACK = 8;
  localparam int unsigned HEADROOM = MAX_PKT_PAGES + ADMIT_SLACK;

  // pk_buf shows an allocation in o_free_pages at most BUF_LAG cycles after it
  // accepts the beat. The free count is delayed as long as a release takes to
  // reach the set-aside sum: the release register, the slot count, the
  // reserve and the tree.
  localparam int unsigned BUF_LAG = 4;
  localparam int unsigned TREE_LAT = 3 + TREE_LVLS;
  localparam int unsigned DEC_DELAY = BUF_LAG + TREE_LAT;

  // Descriptors held back for one largest group and the enqueue pipeline
  localparam int unsigned DESC_SLACK = 32;

  // A granted increase is held outside the tree until the tree has it, and
  // the slot is committed once the thresholds have it
  localparam int unsigned EXTRA_HOLD = TREE_LVLS + 2;
  localparam int unsigned COMMIT_DELAY = 5;
  localparam int unsigned WAIT_W = $clog2(EXTRA_HOLD + COMMIT_DELAY + 1);

  // ---------------------------------------------------------------------------
  // Slots
  // ---------------------------------------------------------------------------

  // used: allocated; valid: committed and usable by admission. aside is the
  // minimum counted in the set-aside, which runs ahead of min while a request
  // is being checked.
  logic [  SLOTS-1:0]            used_r;
  logic [  SLOTS-1:0]            valid_r;
  logic [  SLOTS-1:0][VOQ_W-1:0] voq_r;
  logic [  SLOTS-1:0][CNT_W-1:0] min_r;
  logic [  SLOTS-1:0][  CNT_W:0] aside_r;
  logic [  SLOTS-1:0][  CNT_W:0] count_r;
  logic [  SLOTS-1:0][  CNT_W:0] reserve_r;

  logic                          slot_wr;
  logic [  SLOTS-1:0]            slot_wr_oh;
  logic                          slot_wr_used;
  logic                          slot_wr_valid;
  logic [  VOQ_W-1:0]            slot_wr_voq;
  logic [  CNT_W-1:0]            slot_wr_min;
  logic [    CNT_W:0]            slot_wr_aside;

  assign o_slot_valid = valid_r;
  assign o_slot_voq   = voq_r;
  assign o_slot_min   = min_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r         <= '0;
      valid_r        <= '0;
      o_slot_changed <= '0;
    end else begin
      o_slot_changed <= slot_wr ? slot_wr_oh : '0;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (slot_wr && slot_wr_oh[s]) begin
          used_r[s]  <= slot_wr_used;
          valid_r[s] <= slot_wr_valid;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (slot_wr && slot_wr_oh[s]) begin
        voq_r[s]   <= slot_wr_voq;
        min_r[s]   <= slot_wr_min;
        aside_r[s] <= slot_wr_aside;
      end
    end
  end

  // Pages held by each slot since it was allocated. Pages admitted before the
  // reservation are not counted, and the count stops at zero, so it never
  // exceeds the VOQ's real count and the set-aside errs on the large side.
  // The release side brings the combined steps, so that each slot needs a
  // single adder.
  logic signed [CNT_W+1:0] adm_step;
  logic signed [CNT_W+1:0] both_step;
  logic                    clear_fresh;
  logic        [SLOTS-1:0] target_oh_r;

  assign adm_step  = (CNT_W + 2)'(i_adm_delta);
  assign both_step = $signed(i_adm_delta[7] ? i_rel_step_down : i_rel_step_up);

  for (genvar s = 0; s < SLOTS; s++) begin : g_count
    logic                    adm_hit;
    logic                    rel_hit;
    logic signed [CNT_W+1:0] step;
    logic signed [CNT_W+1:0] next;
    logic signed [CNT_W+1:0] spare;

    assign adm_hit = i_adm_valid && i_adm_slot[s];
    assign rel_hit = i_rel_valid && i_rel_slot[s];

    always_comb begin
      case ({adm_hit, rel_hit})
        2'b11:   step = both_step;
        2'b10:   step = adm_step;
        2'b01:   step = $signed(i_rel_step);
        default: step = '0;
      endcase
      next  = $signed({1'b0, count_r[s]}) + step;
      spare = $signed({1'b0, aside_r[s]}) - $signed({1'b0, count_r[s]});
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_r[s]   <= '0;
        reserve_r[s] <= '0;
      end else begin
        if (clear_fresh && target_oh_r[s]) begin
          count_r[s] <= '0;
        end else if (next[CNT_W+1]) begin
          count_r[s] <= '0;
        end else begin
          count_r[s] <= next[CNT_W:0];
        end

        if (!used_r[s] || spare[CNT_W+1] || (spare == '0)) begin
          reserve_r[s] <= '0;
        end else begin
          reserve_r[s] <= spare[CNT_W:0];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Set-aside sum, two slots per stage
  // ---------------------------------------------------------------------------

  logic [ TREE_N-1:0][CNT_W:0] leaf;
  logic [ASIDE_W-1:0]          aside_sum;

  always_comb begin
    leaf = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      leaf[s] = reserve_r[s];
    end
  end

  // Level l holds TREE_N >> (l + 1) sums, each one bit wider than its inputs
  for (genvar l = 0; l < TREE_LVLS; l++) begin : g_tree
    localparam int unsigned NODES = TREE_N >> (l + 1);
    localparam int unsigned SUM_W = CNT_W + 2 + l;

    logic [NODES-1:0][SUM_W-1:0] sum_r;

    if (l == 0) begin : g_leaf
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          sum_r <= '0;
        end else begin
          for (int unsigned k = 0; k < NODES; k++) begin
            sum_r[k] <= SUM_W'(leaf[2*k]) + SUM_W'(leaf[2*k+1]);
          end
        end
      end
    end else begin : g_node
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          sum_r <= '0;
        end else begin
          for (int unsigned k = 0; k < NODES; k++) begin
            sum_r[k] <= SUM_W'(g_tree[l-1].sum_r[2*k]) + SUM_W'(g_tree[l-1].sum_r[2*k+1]);
          end
        end
      end
    end
  end

  assign aside_sum = g_tree[TREE_LVLS-1].sum_r[0];

  // ---------------------------------------------------------------------------
  // Shared pool and thresholds
  // ---------------------------------------------------------------------------

  // Free count delayed to line up with the set-aside. The pending count drops
  // only once pk_buf has had time to show the allocation, so the estimate is
  // low rather than high.
  logic        [ TREE_LAT-1:0][   CNT_W-1:0] free_pipe_r;
  logic        [DEC_DELAY-1:0]               dec_pipe_r;
  logic        [    CNT_W-1:0]               pending_r;
  logic signed [ SHARED_W-1:0]               avail_r;
  logic        [    ASIDE_W:0]               held_r;
  logic signed [ SHARED_W-1:0]               shared_r;
  logic signed [ SHARED_W-1:0]               room_r;
  logic        [     DESC_W:0]               free_descs_r;
  logic        [     DESC_W:0]               desc_hold_r;
  logic        [  CLASSES-1:0][SHARED_W-1:0] scaled;
  logic        [    ASIDE_W:0]               extra_r;
  logic        [   WAIT_W-1:0]               extra_wait_r;

  always_comb begin
    for (int unsigned c = 0; c < CLASSES; c++) begin
      scaled[c] = $unsigned(shared_r) >> i_cfg.alpha[c];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_pipe_r  <= '0;
      dec_pipe_r   <= '0;
      pending_r    <= '0;
      avail_r      <= '0;
      held_r       <= '0;
      shared_r     <= '0;
      room_r       <= '0;
      free_descs_r <= '0;
      desc_hold_r  <= '0;
      o_desc_base  <= '0;
      o_thr        <= '0;
      o_free_shared <= '0;
      o_free_room   <= '0;
    end else begin
      free_pipe_r[0] <= i_free_pages;
      for (int unsigned k = 1; k < TREE_LAT; k++) begin
        free_pipe_r[k] <= free_pipe_r[k-1];
      end
      dec_pipe_r <= {dec_pipe_r[DEC_DELAY-2:0], i_page_dec};
      pending_r <= pending_r + CNT_W'(i_page_inc) - CNT_W'(dec_pipe_r[DEC_DELAY-1]);

      avail_r <= $signed(SHARED_W'(free_pipe_r[TREE_LAT-1])) - $signed(SHARED_W'(pending_r));
      // extra_r carries the headroom as well, so the held count is one add
      held_r <= (ASIDE_W + 1)'(aside_sum) + extra_r;
      shared_r <= avail_r - $signed(SHARED_W'(held_r));

      // The rooms of the device share count the unused part of every
      // reservation as free, because a reserved VOQ's own pages are in the
      // device and port counts and the class threshold still keeps the
      // set-aside
      room_r <= avail_r - $signed(SHARED_W'(HEADROOM));
      if (room_r <= 0) begin
        o_free_room <= '0;
      end else if (|room_r[SHARED_W-1:CNT_W]) begin
        o_free_room <= '1;
      end else begin
        o_free_room <= room_r[CNT_W-1:0];
      end

      if (shared_r <= 0) begin
        o_free_shared <= '0;
      end else if (|shared_r[SHARED_W-1:CNT_W]) begin
        o_free_shared <= '1;
      end else begin
        o_free_shared <= shared_r[CNT_W-1:0];
      end

      for (int unsigned c = 0; c < CLASSES; c++) begin
        if (shared_r <= 0) begin
          o_thr[c] <= '0;
        end else if (|scaled[c][SHARED_W-1:CNT_W]) begin
          o_thr[c] <= '1;
        end else begin
          o_thr[c] <= scaled[c][CNT_W-1:0];
        end
      end

      free_descs_r <= i_free_descs;
      desc_hold_r  <= (DESC_W + 1)'(i_max_group) + (DESC_W + 1)'(DESC_SLACK);
      o_desc_base  <= $signed({1'b0, free_descs_r}) - $signed({1'b0, desc_hold_r});
    end
  end

  // ---------------------------------------------------------------------------
  // Reservation engine
  // ---------------------------------------------------------------------------

  // Requests are taken one at a time. A larger minimum is checked against the
  // shared count at once and answered, then held in extra_r until the
  // set-aside sum includes it. The slot becomes usable by admission only after
  // the thresholds have seen the new set-aside.
  typedef struct packed {
    logic                        from_tbl;
    logic                        release_req;
    logic [RSV_FLOW_W-1:0] flow;
    logic [VOQ_W-1:0]            voq;
    logic [CNT_W-1:0]            pages;
  } rsv_op_t;

  typedef enum logic [2:0] {
    ENG_IDLE,
    ENG_SELECT,
    ENG_LOOKUP,
    ENG_CHECK,
    ENG_COMMIT
  } eng_state_e;

  logic                     rsv_q_valid;
  logic                     rsv_q_ready;
  logic                     rsv_q_in_ready;
  // Space is checked through o_ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [        2:0] rsv_q_count;
  /* verilator lint_on UNUSEDSIGNAL */
  rsv_op_t                  rsv_q_data;
  rsv_op_t                  rsv_in;
  logic                     tbl_op_valid_r;
  rsv_op_t                  tbl_op_r;

  eng_state_e               state_r;
  rsv_op_t                  op_r;
  logic       [  SLOTS-1:0] hit_r;
  logic       [  SLOTS-1:0] free_oh_r;
  logic       [  CNT_W-1:0] hit_min;
  logic                     hit_any_r;
  logic                     free_any_r;
  logic                     hit_valid_r;
  logic                     shrink_r;
  logic       [  CNT_W-1:0] hit_min_r;
  logic       [    CNT_W:0] aside_new_r;
  logic       [  ASIDE_W:0] aside_extra_r;
  logic       [  ASIDE_W:0] pages_extra_r;
  logic       [  SLOTS-1:0] unused_next;
  logic                     target_hit_r;
  logic                     target_valid_r;
  logic       [  CNT_W-1:0] old_min_r;
  logic       [    CNT_W:0] delta_r;
  logic       [  ASIDE_W:0] delta_extra_r;
  logic       [ WAIT_W-1:0] wait_r;

  logic                     lookup_done;
  logic                     lookup_granted;
  logic                     check_granted;

  always_comb begin
    rsv_in             = '0;
    rsv_in.release_req = i_rsv.release_flow || (i_rsv.min_pages == '0);
    rsv_in.flow        = i_rsv.flow;
    rsv_in.voq         = i_rsv.voq;
    rsv_in.pages       = i_rsv.min_pages;
  end

  pk_fifo #(
    .WIDTH($bits(rsv_op_t)),
    .DEPTH(4)
  ) u_rsv_q (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_rsv_valid),
    .o_ready(rsv_q_in_ready),
    .i_data (rsv_in),
    .o_valid(rsv_q_valid),
    .i_ready(rsv_q_ready),
    .o_data (rsv_q_data),
    .o_count(rsv_q_count)
  );

  // Table writes go ahead of queued pk_ctl requests
  assign rsv_q_ready = (state_r == ENG_IDLE) && !tbl_op_valid_r;

  // A VOQ holds at most one slot, so the minimum of the match is an OR
  always_comb begin
    hit_min = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      hit_min = hit_min | (hit_r[s] ? min_r[s] : '0);
    end
  end

  // Lowest unused slot, one-hot
  assign unused_next = ~used_r & (used_r + 1'b1);

  // Release, decrease, or no slot left: answered at lookup
  assign lookup_done = (state_r == ENG_LOOKUP) &&
      (op_r.release_req || (hit_any_r && shrink_r) || !(hit_any_r || free_any_r));
  assign lookup_granted = op_r.release_req || hit_any_r;
  assign check_granted = (shared_r >= $signed(SHARED_W'(delta_r)));
  assign clear_fresh = (state_r == ENG_CHECK) && check_granted && !target_hit_r;

  always_comb begin
    slot_wr       = 1'b0;
    slot_wr_oh    = target_oh_r;
    slot_wr_used  = 1'b1;
    slot_wr_valid = target_valid_r;
    slot_wr_voq   = op_r.voq;
    slot_wr_min   = old_min_r;
    slot_wr_aside = aside_new_r;

    unique case (state_r)
      ENG_IDLE, ENG_SELECT: begin
      end

      ENG_LOOKUP: begin
        slot_wr_oh = hit_r;
        if (op_r.release_req) begin
          slot_wr       = hit_any_r;
          slot_wr_used  = 1'b0;
          slot_wr_valid = 1'b0;
          slot_wr_min   = '0;
          slot_wr_aside = '0;
        end else if (hit_any_r && shrink_r) begin
          slot_wr       = 1'b1;
          slot_wr_valid = 1'b1;
          slot_wr_min   = op_r.pages;
        end
      end

      ENG_CHECK: begin
        slot_wr = check_granted;
      end

      ENG_COMMIT: begin
        slot_wr       = (wait_r == '0);
        slot_wr_valid = 1'b1;
        slot_wr_min   = op_r.pages;
      end
    endcase
  end

  // A VOQ holds at most one slot, so the matches are ORed
  logic [CNT_W-1:0] min_read;

  always_comb begin
    min_read = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (used_r[s] && (voq_r[s] == i_tbl_req.addr[VOQ_W-1:0])) begin
        min_read = min_read | min_r[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= ENG_IDLE;
      tbl_op_valid_r  <= 1'b0;
      wait_r          <= '0;
      extra_r         <= (ASIDE_W + 1)'(HEADROOM);
      extra_wait_r    <= '0;
      o_rsv_rsp_valid <= 1'b0;
      o_tbl_rsp       <= '0;
    end else begin
      o_rsv_rsp_valid <= 1'b0;
      o_tbl_rsp       <= '0;

      if (extra_wait_r != '0) begin
        extra_wait_r <= extra_wait_r - 1'b1;
      end else begin
        extra_r <= (ASIDE_W + 1)'(HEADROOM);
      end

      unique case (state_r)
        ENG_IDLE: begin
          if (tbl_op_valid_r || rsv_q_valid) begin
            state_r        <= ENG_SELECT;
            tbl_op_valid_r <= 1'b0;
          end
        end

        ENG_SELECT: begin
          state_r <= ENG_LOOKUP;
        end

        ENG_LOOKUP: begin
          state_r <= lookup_done ? ENG_IDLE : ENG_CHECK;
        end

        ENG_CHECK: begin
          state_r <= check_granted ? ENG_COMMIT : ENG_IDLE;
          wait_r  <= WAIT_W'(COMMIT_DELAY);
          if (check_granted) begin
            extra_r      <= delta_extra_r;
            extra_wait_r <= WAIT_W'(EXTRA_HOLD);
          end
        end

        ENG_COMMIT: begin
          wait_r <= wait_r - 1'b1;
          if (wait_r == '0) begin
            state_r <= ENG_IDLE;
          end
        end
      endcase

      if (i_tbl_valid && i_tbl_req.write) begin
        tbl_op_valid_r <= 1'b1;
      end

      // Answers
      if (lookup_done || (state_r == ENG_CHECK)) begin
        if (op_r.from_tbl) begin
          o_tbl_rsp.valid <= 1'b1;
          o_tbl_rsp.error <= !(lookup_done ? lookup_granted : check_granted);
          if (lookup_done) begin
            o_tbl_rsp.rdata <= {
              lookup_granted && !op_r.release_req,
              16'd0,
              (lookup_granted && !op_r.release_req) ? op_r.pages : CNT_W'(0)
            };
          end else begin
            o_tbl_rsp.rdata <= {check_granted, 16'd0, check_granted ? op_r.pages : old_min_r};
          end
        end else begin
          o_rsv_rsp_valid <= 1'b1;
        end
      end

      // Minimum reads need no engine
      if (i_tbl_valid && !i_tbl_req.write) begin
        o_tbl_rsp.valid <= 1'b1;
        o_tbl_rsp.rdata <= 32'(min_read);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (lookup_done || (state_r == ENG_CHECK)) begin
      o_rsv_rsp.flow    <= op_r.flow;
      o_rsv_rsp.granted <= lookup_done ? lookup_granted : check_granted;
    end

    if (i_tbl_valid && i_tbl_req.write) begin
      tbl_op_r.from_tbl    <= 1'b1;
      tbl_op_r.release_req <= (i_tbl_req.wdata[CNT_W-1:0] == '0);
      tbl_op_r.flow        <= '0;
      tbl_op_r.voq         <= i_tbl_req.addr[VOQ_W-1:0];
      tbl_op_r.pages       <= i_tbl_req.wdata[CNT_W-1:0];
    end

    if (state_r == ENG_IDLE) begin
      op_r      <= tbl_op_valid_r ? tbl_op_r : rsv_q_data;
      free_oh_r <= unused_next;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        hit_r[s] <= used_r[s] && (voq_r[s] == (tbl_op_valid_r ? tbl_op_r.voq : rsv_q_data.voq));
      end
    end

    // The match and its minimum are registered before the lookup decides
    if (state_r == ENG_SELECT) begin
      hit_any_r     <= |hit_r;
      free_any_r    <= |free_oh_r;
      hit_valid_r   <= |(hit_r & valid_r);
      hit_min_r     <= hit_min;
      shrink_r      <= (op_r.pages <= hit_min);
      aside_new_r   <= (CNT_W + 1)'(op_r.pages) + (CNT_W + 1)'(RSV_EXTRA);
      aside_extra_r <= (ASIDE_W + 1)'(op_r.pages) + (ASIDE_W + 1)'(RSV_EXTRA + HEADROOM);
      pages_extra_r <= (ASIDE_W + 1)'(op_r.pages) + (ASIDE_W + 1)'(HEADROOM);
    end

    // The increase is bounded by the new minimum less the old one, or by the
    // whole new set-aside for a fresh slot. The held copy adds the headroom.
    if (state_r == ENG_LOOKUP) begin
      target_oh_r    <= hit_any_r ? hit_r : free_oh_r;
      target_hit_r   <= hit_any_r;
      target_valid_r <= hit_any_r && hit_valid_r;
      old_min_r      <= hit_any_r ? hit_min_r : '0;
      delta_r        <= hit_any_r ? (CNT_W + 1)'(op_r.pages - hit_min_r) : aside_new_r;
      delta_extra_r  <= hit_any_r ? pages_extra_r - (ASIDE_W + 1)'(hit_min_r) : aside_extra_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [$clog2(BUF_LAG + 1)-1:0] recent_pages;

  always_comb begin
    recent_pages = '0;
    for (int unsigned k = 0; k < BUF_LAG; k++) begin
      recent_pages = recent_pages + $bits(recent_pages)'(dec_pipe_r[k]);
    end
  end

  a_rsv_q_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsv_valid |-> rsv_q_in_ready);

  a_one_table_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_tbl_valid && i_tbl_req.write) |-> !tbl_op_valid_r);

  a_extra_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ENG_CHECK) |-> (extra_wait_r == '0));

  a_valid_is_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (valid_r & ~used_r) == '0);

  a_one_slot_per_voq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == ENG_SELECT) |-> $onehot0(hit_r));

  // An admitted packet never meets an empty allocator: every page handed to
  // pk_buf finds a free page beyond those taken in the last BUF_LAG cycles
  a_page_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_page_dec |-> (i_free_pages > CNT_W'(recent_pages)));
`endif

endmodule
