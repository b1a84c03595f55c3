// =============================================================================
// pk_reo_walk.sv : in-order cell walk over a context's lists
// =============================================================================

module pk_reo_walk
  import pk_pkg::*;
  import pk_reo_pkg::*;
#(
  parameter  build_t      BUILD = BUILD_DEFAULT,
  localparam int unsigned LISTS = BUILD.links + 1
) (
  input  logic                 i_clk,
  input  logic                 i_rst_n,
  // verilator lint_off UNUSEDSIGNAL
  // Only the turn quota is read here
  input  regs_cfg_t            i_cfg,
  // verilator lint_on UNUSEDSIGNAL
  input  logic [STAMP_W-1:0]   i_now,

  // Entry under walk
  input  logic                 i_walk_valid,
  input  logic [ENTRY_W-1:0]   i_walk_entry,
  input  logic [CTX_W-1:0]     i_walk_ctx,
  input  turn_e                i_walk_turn,
  input  list_t [LISTS-1:0]    i_walk_lists,
  input  logic [SEQ_W-1:0]     i_walk_rel_seq,
  input  logic                 i_others_waiting,

  // Entry updates
  output logic                 o_pop_valid,
  output logic [LINK_W-1:0]    o_pop_list,
  output logic                 o_pop_last,
  output logic                 o_refill_valid,
  output logic [LINK_W-1:0]    o_refill_list,
  output link_t                o_refill_link,
  output logic                 o_rel_seq_valid,
  output logic [SEQ_W-1:0]     o_rel_seq,
  output logic                 o_end_valid,
  output logic                 o_scan_valid,
  output logic [ENTRY_W-1:0]   o_scan_entry,
  output logic                 o_scan_held,
  output logic [STAMP_W-1:0]   o_scan_oldest,
  output logic                 o_scan_ready,

  // Link table read
  output logic                 o_link_rd_en,
  output logic [SLOT_W-1:0]    o_link_rd_slot,
  input  link_t                i_link_rd_data,

  // Tokens to the read side
  output logic                 o_token_valid,
  input  logic                 i_token_ready,
  output token_t               o_token
);

  localparam int unsigned TOKEN_DEPTH = 8;
  localparam int unsigned USED_W      = 10;
  localparam int unsigned TREE        = 4;
  localparam int unsigned LIST_W      = $clog2(LISTS);

  typedef enum logic [1:0] {
    PHASE_RUN    = 2'd0,
    PHASE_PREP_A = 2'd1,
    PHASE_PREP_B = 2'd2,
    PHASE_DECIDE = 2'd3
  } phase_e;

  // ---------------------------------------------------------------------------
  // Token queue
  // ---------------------------------------------------------------------------

  logic   token_push;
  logic   token_room;
  token_t token;

  // verilator lint_off UNUSEDSIGNAL
  // Room is taken from o_ready
  logic [$clog2(TOKEN_DEPTH + 1)-1:0] token_count;
  // verilator lint_on UNUSEDSIGNAL

  pk_fifo #(
    .WIDTH ($bits(token_t)),
    .DEPTH (TOKEN_DEPTH)
  ) u_tokens (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (token_push),
    .o_ready (token_room),
    .i_data  (token),
    .o_valid (o_token_valid),
    .i_ready (i_token_ready),
    .o_data  (o_token),
    .o_count (token_count)
  );

  // ---------------------------------------------------------------------------
  // Walk state
  // ---------------------------------------------------------------------------

  phase_e             phase_r;
  logic               started_r;
  logic               prepared_r;
  logic               as_normal_r;
  logic [USED_W-1:0]  used_r;
  logic [LISTS-1:0]   pending_r;
  logic [1:0]         refill_valid_r;
  logic [LIST_W-1:0]  refill_list_r   [2];

  logic [USED_W-1:0]  quota_slots;
  logic               flush;
  turn_e              token_turn;

  assign quota_slots = (i_cfg.reo_quota[15:SLOT_SHIFT] == '0) ? USED_W'(1) :
                       USED_W'(i_cfg.reo_quota[15:SLOT_SHIFT]);
  assign flush       = (i_walk_turn == TURN_FLUSH);
  assign token_turn  = as_normal_r ? TURN_NORMAL : i_walk_turn;

  // ---------------------------------------------------------------------------
  // Candidates
  // ---------------------------------------------------------------------------

  // A refill landing this cycle is used at once, so one list yields a cell
  // every second cycle.
  logic                  landing;
  logic [LISTS-1:0]      landing_mask;
  link_t                 head          [LISTS];
  logic [LISTS-1:0]      avail;
  logic [SEQ_W-1:0]      distance      [LISTS];
  logic [LISTS-1:0]      match;
  logic [LISTS-1:0]      candidate;
  logic                  have_candidate;
  logic [LIST_W-1:0]     pick;
  logic                  any_busy;

  assign landing = refill_valid_r[1];

  always_comb begin
    landing_mask = '0;
    for (int unsigned list = 0; list < LISTS; list++) begin
      landing_mask[list] = landing && (refill_list_r[1] == LIST_W'(list));
      head[list]         = landing_mask[list] ? i_link_rd_data : i_walk_lists[list].head;
      avail[list]        = i_walk_lists[list].busy && (!pending_r[list] || landing_mask[list]);
      distance[list]     = head[list].seq - i_walk_rel_seq;
      match[list]        = avail[list] && (distance[list] == '0);
      candidate[list]    = flush ? avail[list] : (match[list] || (avail[list] && distance[list][SEQ_W-1]));
    end

    have_candidate = |candidate;
    any_busy       = 1'b0;
    for (int unsigned list = 0; list < LISTS; list++) begin
      any_busy = any_busy || i_walk_lists[list].busy;
    end
    pick           = '0;
    for (int unsigned list = LISTS; list > 0; list--) begin
      if (candidate[list-1]) begin
        pick = LIST_W'(list - 1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pop and end decisions
  // ---------------------------------------------------------------------------

  cell_ref_t         picked;
  logic              picked_last;
  logic              picked_stale;
  logic [SEQ_W-1:0]  rel_seq_next;
  logic [LISTS-1:0]  pending_left;
  logic [LISTS-1:0]  pending_next;
  logic [USED_W-1:0] used_next;
  logic [LISTS-1:0]  next_candidate;
  logic              quota_now;
  logic              quota_after;

  always_comb begin
    picked       = head[pick].location;
    picked_last  = (picked.slot == i_walk_lists[pick].tail);
    picked_stale = !flush && !match[pick];
    rel_seq_next = (flush || picked_stale) ? i_walk_rel_seq : i_walk_rel_seq + 1'b1;
    pending_left = pending_r & ~landing_mask;
    pending_next = pending_left;
    if (!picked_last) begin
      pending_next[pick] = 1'b1;
    end
    used_next = used_r;
    if (!flush && !picked_stale) begin
      used_next = used_r + (picked.two ? USED_W'(2'd2) : USED_W'(2'd1));
    end

    // Whether anything is left to take once this cell is gone
    for (int unsigned list = 0; list < LISTS; list++) begin
      logic [SEQ_W-1:0] ahead;
      ahead                = picked_stale ? distance[list] : distance[list] - 1'b1;
      next_candidate[list] = avail[list] && (LIST_W'(list) != pick) &&
                             (flush || (ahead == '0) || ahead[SEQ_W-1]);
    end

    quota_now   = !flush && (used_r >= quota_slots) && i_others_waiting;
    quota_after = !flush && (used_next >= quota_slots) && i_others_waiting;
  end

  logic running;
  logic do_mark;
  logic do_pop;
  logic do_end;
  logic end_ready;
  logic prep_start;
  logic decide_mark;
  logic token_end;

  logic [SEQ_W-1:0] prep_min_r;
  logic             prep_busy_r;
  logic             prep_filled_r;

  always_comb begin
    running      = i_walk_valid && (phase_r == PHASE_RUN);
    do_mark      = 1'b0;
    do_pop       = 1'b0;
    do_end       = 1'b0;
    end_ready    = 1'b0;
    prep_start   = 1'b0;
    decide_mark  = 1'b0;
    token_end    = 1'b0;

    if (running) begin
      if ((i_walk_turn == TURN_LOSS) && !prepared_r) begin
        prep_start = 1'b1;
      end else if (flush && !started_r) begin
        do_mark = token_room;
        if (!any_busy) begin
          do_end = token_room;
        end
      end else if (quota_now) begin
        if (pending_left == '0) begin
          do_end    = token_room || !started_r;
          token_end = started_r;
          end_ready = have_candidate;
        end
      end else if (have_candidate) begin
        do_pop = token_room;
        if ((pending_next == '0) && (!(|next_candidate) || quota_after)) begin
          do_end    = token_room;
          end_ready = |next_candidate;
        end
      end else if (pending_left == '0) begin
        do_end    = token_room || !started_r;
        token_end = started_r;
      end
    end

    if (i_walk_valid && (phase_r == PHASE_DECIDE)) begin
      if (prep_filled_r) begin
        decide_mark = 1'b0;
      end else begin
        decide_mark  = token_room;
        do_end       = token_room && !prep_busy_r;
      end
    end
  end

  // Flush walks end on their last free without looking at sequence numbers
  logic flush_all_gone;

  always_comb begin
    flush_all_gone = 1'b1;
    for (int unsigned list = 0; list < LISTS; list++) begin
      if (i_walk_lists[list].busy && !(do_pop && (pick == LIST_W'(list)) && picked_last)) begin
        flush_all_gone = 1'b0;
      end
    end
  end

  always_comb begin
    token       = '0;
    token.turn  = token_turn;
    token.ctx   = i_walk_ctx;
    token.first = !started_r;
    token_push  = 1'b0;
    if (do_mark || decide_mark) begin
      token.kind  = TOKEN_MARK;
      token.first = 1'b1;
      token.last  = do_end;
      token_push  = 1'b1;
    end else if (do_pop) begin
      token.kind  = (flush || picked_stale) ? TOKEN_FREE : TOKEN_CELL;
      token.stale = picked_stale;
      token.location  = picked;
      token.last  = do_end;
      token_push  = 1'b1;
    end else if (do_end && token_end) begin
      token.kind  = TOKEN_END;
      token.first = 1'b0;
      token.last  = 1'b1;
      token_push  = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Entry updates and refills
  // ---------------------------------------------------------------------------

  assign o_pop_valid     = do_pop;
  always_comb begin
    o_pop_list                = '0;
    o_pop_list[LIST_W-1:0]    = pick;
    o_refill_list             = '0;
    o_refill_list[LIST_W-1:0] = refill_list_r[1];
  end

  assign o_pop_last      = picked_last;
  assign o_refill_valid  = landing && i_walk_valid && !(do_pop && (pick == refill_list_r[1]));
  assign o_refill_link   = i_link_rd_data;
  assign o_rel_seq_valid = (do_pop && !flush && !picked_stale) || (decide_mark && prep_busy_r);
  assign o_rel_seq       = decide_mark ? i_walk_rel_seq + prep_min_r : rel_seq_next;
  assign o_end_valid     = do_end;
  assign o_link_rd_en    = do_pop && !picked_last;
  assign o_link_rd_slot  = picked.slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r        <= PHASE_RUN;
      started_r      <= 1'b0;
      prepared_r     <= 1'b0;
      as_normal_r    <= 1'b0;
      used_r         <= '0;
      pending_r      <= '0;
      refill_valid_r <= '0;
    end else begin
      refill_valid_r <= {refill_valid_r[0], o_link_rd_en};
      if (do_end) begin
        phase_r     <= PHASE_RUN;
        started_r   <= 1'b0;
        prepared_r  <= 1'b0;
        as_normal_r <= 1'b0;
        used_r      <= '0;
        pending_r   <= '0;
      end else begin
        if (prep_start) begin
          phase_r <= PHASE_PREP_A;
        end else if (phase_r == PHASE_PREP_A) begin
          phase_r <= PHASE_PREP_B;
        end else if (phase_r == PHASE_PREP_B) begin
          phase_r <= PHASE_DECIDE;
        end else if ((phase_r == PHASE_DECIDE) && (prep_filled_r || decide_mark)) begin
          phase_r     <= PHASE_RUN;
          prepared_r  <= 1'b1;
          as_normal_r <= prep_filled_r;
          started_r   <= decide_mark;
        end
        if (do_mark) begin
          started_r <= 1'b1;
        end
        if (do_pop) begin
          started_r <= 1'b1;
          used_r    <= used_next;
          pending_r <= pending_next;
        end else begin
          pending_r <= pending_left;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    refill_list_r[0] <= pick;
    refill_list_r[1] <= refill_list_r[0];
  end

  // ---------------------------------------------------------------------------
  // Loss preparation
  // ---------------------------------------------------------------------------

  // The release point moves to the held cell nearest in sequence. The
  // search over the lists is split across two register stages.
  typedef struct packed {
    logic             valid;
    logic [SEQ_W-1:0] distance;
  } near_t;

  function automatic near_t nearer(near_t a, near_t b);
    if (!a.valid) begin
      return b;
    end else if (!b.valid) begin
      return a;
    end
    return (b.distance < a.distance) ? b : a;
  endfunction

  near_t prep_lists_r [LISTS];
  near_t prep_part_r  [TREE];

  always_ff @(posedge i_clk) begin
    if (prep_start) begin
      prep_filled_r <= |match;
      for (int unsigned list = 0; list < LISTS; list++) begin
        prep_lists_r[list].valid    <= i_walk_lists[list].busy;
        prep_lists_r[list].distance <= distance[list];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned part = 0; part < TREE; part++) begin
      near_t best;
      best = '0;
      for (int unsigned list = part; list < LISTS; list += TREE) begin
        best = nearer(best, prep_lists_r[list]);
      end
      prep_part_r[part] <= best;
    end
  end

  always_ff @(posedge i_clk) begin
    near_t best;
    best = '0;
    for (int unsigned part = 0; part < TREE; part++) begin
      best = nearer(best, prep_part_r[part]);
    end
    if (phase_r == PHASE_PREP_B) begin
      prep_min_r  <= best.distance;
      prep_busy_r <= best.valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Age scan
  // ---------------------------------------------------------------------------

  // At the end of a walk the oldest stamp among the list heads is found for
  // the loss timer. Ages are taken modulo the stamp width.
  typedef struct packed {
    logic               valid;
    logic [STAMP_W-1:0] age;
    logic [STAMP_W-1:0] stamp;
  } aged_t;

  function automatic aged_t older(aged_t a, aged_t b);
    if (!a.valid) begin
      return b;
    end else if (!b.valid) begin
      return a;
    end
    return (b.age > a.age) ? b : a;
  endfunction

  logic               scan_a_valid_r;
  logic [ENTRY_W-1:0] scan_a_entry_r;
  logic               scan_a_ready_r;
  logic [LISTS-1:0]   scan_a_busy_r;
  logic [STAMP_W-1:0] scan_a_stamp_r [LISTS];
  logic               scan_b_valid_r;
  logic [ENTRY_W-1:0] scan_b_entry_r;
  logic               scan_b_ready_r;
  aged_t              scan_b_part_r  [TREE];
  logic               scan_c_valid_r;
  logic [ENTRY_W-1:0] scan_c_entry_r;
  logic               scan_c_ready_r;
  logic               scan_c_held_r;
  logic [STAMP_W-1:0] scan_c_oldest_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_a_valid_r <= 1'b0;
      scan_b_valid_r <= 1'b0;
      scan_c_valid_r <= 1'b0;
    end else begin
      scan_a_valid_r <= do_end;
      scan_b_valid_r <= scan_a_valid_r;
      scan_c_valid_r <= scan_b_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    scan_a_entry_r <= i_walk_entry;
    scan_a_ready_r <= end_ready && !flush;
    for (int unsigned list = 0; list < LISTS; list++) begin
      scan_a_busy_r[list]  <= i_walk_lists[list].busy && !flush &&
                              !(do_pop && (pick == LIST_W'(list)) && picked_last);
      scan_a_stamp_r[list] <= head[list].stamp;
    end

    scan_b_entry_r <= scan_a_entry_r;
    scan_b_ready_r <= scan_a_ready_r;
    for (int unsigned part = 0; part < TREE; part++) begin
      aged_t best;
      aged_t item;
      best = '0;
      for (int unsigned list = part; list < LISTS; list += TREE) begin
        item.valid = scan_a_busy_r[list];
        item.stamp = scan_a_stamp_r[list];
        item.age   = i_now - scan_a_stamp_r[list];
        best       = older(best, item);
      end
      scan_b_part_r[part] <= best;
    end

    scan_c_entry_r <= scan_b_entry_r;
    scan_c_ready_r <= scan_b_ready_r;
    begin
      aged_t best;
      best = '0;
      for (int unsigned part = 0; part < TREE; part++) begin
        best = older(best, scan_b_part_r[part]);
      end
      scan_c_held_r   <= best.valid;
      scan_c_oldest_r <= best.stamp;
    end
  end

  assign o_scan_valid  = scan_c_valid_r;
  assign o_scan_entry  = scan_c_entry_r;
  assign o_scan_held   = scan_c_held_r;
  assign o_scan_oldest = scan_c_oldest_r;
  assign o_scan_ready  = scan_c_ready_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_token_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) token_push |-> token_room)
  else $error("pk_reo_walk: token queue overflow");

  a_end_without_refills :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (do_end && !do_pop) |-> (pending_left == '0))
  else $error("pk_reo_walk: walk ended with a refill in flight");

  a_refill_for_walked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) landing |-> i_walk_valid)
  else $error("pk_reo_walk: refill landed after the walk moved on");

  a_pop_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    do_pop |-> i_walk_lists[pick].busy)
  else $error("pk_reo_walk: pop from an empty list");

  a_flush_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (do_end && flush && started_r) |-> flush_all_gone)
  else $error("pk_reo_walk: flush ended with cells left");
`endif

endmodule
