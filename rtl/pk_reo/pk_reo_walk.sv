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

  // Arrivals for the walked entry, applied to the context in flight
  input  logic                 i_absorb_valid,
  // verilator lint_off UNUSEDSIGNAL
  // List numbers are link width, the build has fewer lists
  input  logic [LINK_W-1:0]    i_absorb_list,
  // verilator lint_on UNUSEDSIGNAL
  input  link_t                i_absorb_link,

  // Context in flight, which stands for the entry's record from the cycle
  // after the load to the cycle after the end
  output logic                 o_own_valid,
  output logic [ENTRY_W-1:0]   o_own_entry,
  output logic                 o_own_walking,
  output list_t [LISTS-1:0]    o_own_lists,
  output logic [SEQ_W-1:0]     o_own_rel_seq,
  output logic [SEQ_W-1:0]     o_own_rel_plus,
  output logic [SEQ_W-1:0]     o_own_rel_jump,
  output logic                 o_advance,
  output logic                 o_jump,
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
  localparam int unsigned LINK_BITS   = $bits(link_t);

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
  logic [$clog2(TOKEN_DEPTH):0] token_count;

  pk_reo_queue #(
    .WIDTH ($bits(token_t)),
    .DEPTH (TOKEN_DEPTH)
  ) u_tokens (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_push  (token_push),
    .i_data  (token),
    .o_valid (o_token_valid),
    .i_pop   (i_token_ready),
    .o_data  (o_token),
    .o_count (token_count)
  );

  assign token_room = (token_count < ($clog2(TOKEN_DEPTH) + 1)'(TOKEN_DEPTH));

  // ---------------------------------------------------------------------------
  // Context in flight
  // ---------------------------------------------------------------------------

  // The walked record lives here during the turn. Each list also keeps the
  // distance of its head from the release point, so a cycle's choice starts
  // from registers and the record goes back to the entry after the turn.
  logic                         copy_valid_r;
  logic [ENTRY_W-1:0]           copy_entry_r;
  list_t [LISTS-1:0]            lists_r;
  logic [SEQ_W-1:0]             rel_r;
  logic [SEQ_W-1:0]             rel_plus_r;
  logic [LISTS-1:0][SEQ_W-1:0]  delta_r;
  logic [LISTS-1:0]             last_r;
  logic                         fresh_r;
  logic                         wb_valid_r;

  list_t [LISTS-1:0]            lists_nxt;
  logic [SEQ_W-1:0]             rel_nxt;
  logic [LISTS-1:0][SEQ_W-1:0]  delta_nxt;
  logic [LISTS-1:0]             last_nxt;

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
  logic               load;
  logic               running;
  turn_e              token_turn;

  // The quota is registered from the configuration port
  always_ff @(posedge i_clk) begin
    quota_slots <= (i_cfg.reo_quota[15:SLOT_SHIFT] == '0) ? USED_W'(1) :
                   USED_W'(i_cfg.reo_quota[15:SLOT_SHIFT]);
  end
  assign flush       = is_flush(i_walk_turn);
  assign token_turn  = as_normal_r ? TURN_NORMAL : i_walk_turn;
  assign load        = i_walk_valid && !copy_valid_r;
  assign running     = i_walk_valid && copy_valid_r && fresh_r;

  // ---------------------------------------------------------------------------
  // Candidates
  // ---------------------------------------------------------------------------

  // A refill landing this cycle is used at once, so one list yields a cell
  // every second cycle. Its head matches on equality alone, and a landed
  // head behind the release point is found a cycle later from its distance.
  logic                  landing;
  logic [LISTS-1:0]      landing_mask;
  link_t                 head          [LISTS];
  logic [LISTS-1:0]      avail;
  logic [LISTS-1:0]      match;
  logic [LISTS-1:0]      behind;
  logic [LISTS-1:0]      candidate;
  logic                  have_candidate;
  logic [LIST_W-1:0]     pick;
  logic                  any_busy;

  assign landing = refill_valid_r[1];

  always_comb begin
    for (int unsigned list = 0; list < LISTS; list++) begin
      landing_mask[list] = landing && (refill_list_r[1] == LIST_W'(list));
      head[list]         = landing_mask[list] ? i_link_rd_data : lists_r[list].head;
      avail[list]        = lists_r[list].busy && (!pending_r[list] || landing_mask[list]);
      match[list]        = avail[list] && (landing_mask[list] ? (i_link_rd_data.seq == rel_r) :
                                                                (delta_r[list] == '0));
      behind[list]       = avail[list] && !landing_mask[list] && delta_r[list][SEQ_W-1];
      candidate[list]    = flush ? avail[list] : (match[list] || behind[list]);
    end

    have_candidate = |candidate;
    any_busy       = 1'b0;
    for (int unsigned list = 0; list < LISTS; list++) begin
      any_busy = any_busy || lists_r[list].busy;
    end
    pick = '0;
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
  logic [LISTS-1:0]  pending_left;
  logic [LISTS-1:0]  pending_next;
  logic [USED_W-1:0] used_next;
  logic              quota_now;

  logic [LISTS-1:0] last_view;

  always_comb begin
    for (int unsigned list = 0; list < LISTS; list++) begin
      last_view[list] = landing_mask[list] ? (i_link_rd_data.location.slot == lists_r[list].tail) :
                                             last_r[list];
    end
    picked       = head[pick].location;
    picked_last  = last_view[pick];
    picked_stale = !flush && !match[pick];
    pending_left = pending_r & ~landing_mask;
    pending_next = pending_left;
    if (!picked_last) begin
      pending_next[pick] = 1'b1;
    end
    used_next = used_r;
    if (!flush && !picked_stale) begin
      used_next = used_r + (picked.two ? USED_W'(2'd2) : USED_W'(2'd1));
    end
    quota_now = !flush && (used_r >= quota_slots) && i_others_waiting;
  end

  logic do_mark;
  logic do_pop;
  logic do_end;
  logic end_ready;
  logic prep_start;
  logic decide_mark;
  logic token_end;
  logic advance;

  logic [SEQ_W-1:0] prep_min_r;
  logic             prep_busy_r;
  logic             prep_filled_r;

  // A turn ends in the first cycle that has nothing to pop and no refill
  // outstanding, or once the quota is spent while others wait.
  always_comb begin
    do_mark      = 1'b0;
    do_pop       = 1'b0;
    do_end       = 1'b0;
    end_ready    = 1'b0;
    prep_start   = 1'b0;
    decide_mark  = 1'b0;
    token_end    = 1'b0;

    if (running && (phase_r == PHASE_RUN)) begin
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
      end else if (pending_left == '0) begin
        do_end    = token_room || !started_r;
        token_end = started_r;
      end
    end

    if (running && (phase_r == PHASE_DECIDE)) begin
      if (!prep_filled_r) begin
        decide_mark = token_room;
        do_end      = token_room && !prep_busy_r;
      end
    end
  end

  assign advance = do_pop && !flush && !picked_stale;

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
      token.kind     = (flush || picked_stale) ? TOKEN_FREE : TOKEN_CELL;
      token.stale    = picked_stale;
      token.location = picked;
      token.last     = 1'b0;
      token_push     = 1'b1;
    end else if (do_end && token_end) begin
      token.kind  = TOKEN_END;
      token.first = 1'b0;
      token.last  = 1'b1;
      token_push  = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Context in flight updates
  // ---------------------------------------------------------------------------

  // The load takes the stored record and any arrival of the same cycle. A
  // walking cycle pops and refills first and appends an arrival after, so
  // a pop of a list's last cell followed by an append leaves the new cell
  // as head. Distances follow the release point; a new head gets its own.
  logic [SEQ_W-1:0] rel_jump;
  logic [SEQ_W-1:0] rel_plus_nxt;
  logic [SEQ_W-1:0] absorb_delta;
  logic [LIST_W-1:0] absorb_list;

  assign absorb_list  = i_absorb_list[LIST_W-1:0];

  assign rel_jump     = rel_r + prep_min_r;
  assign absorb_delta = advance ? i_absorb_link.seq - rel_plus_r : i_absorb_link.seq - rel_r;

  // Every head, tail and busy bit picks one of its sources through a single
  // AND-OR. A landing refill of the list being popped is not taken, and an
  // append goes on top of the pop and the refill.
  logic [LISTS-1:0] refill_take;
  logic [LISTS-1:0] pop_last;
  logic [LISTS-1:0] append;
  logic [LISTS-1:0] kept_busy;
  logic [LISTS-1:0] append_head;
  logic [LISTS-1:0] head_from_refill;
  logic [LISTS-1:0] head_from_copy;

  always_comb begin
    for (int unsigned list = 0; list < LISTS; list++) begin
      refill_take[list] = !load && landing_mask[list] && !(do_pop && (pick == LIST_W'(list)));
      pop_last[list]    = !load && do_pop && picked_last && (pick == LIST_W'(list));
      append[list]      = i_absorb_valid && (absorb_list == LIST_W'(list));
      kept_busy[list]   = load ? i_walk_lists[list].busy : (lists_r[list].busy && !pop_last[list]);
      append_head[list] = append[list] && !kept_busy[list];

      head_from_refill[list] = refill_take[list] && !append_head[list];
      head_from_copy[list]   = !load && !refill_take[list] && !append_head[list];
    end
  end

  always_comb begin
    rel_nxt   = rel_r;
    delta_nxt = delta_r;
    last_nxt  = last_r;

    rel_plus_nxt = rel_plus_r;
    if (load) begin
      rel_nxt      = i_walk_rel_seq;
      rel_plus_nxt = i_walk_rel_seq + 1'b1;
      for (int unsigned list = 0; list < LISTS; list++) begin
        last_nxt[list] = (i_walk_lists[list].head.location.slot == i_walk_lists[list].tail);
      end
    end else begin
      if (decide_mark && prep_busy_r) begin
        rel_nxt      = rel_jump;
        rel_plus_nxt = rel_jump + 1'b1;
      end else if (advance) begin
        rel_nxt      = rel_plus_r;
        rel_plus_nxt = rel_plus_r + 1'b1;
      end
      for (int unsigned list = 0; list < LISTS; list++) begin
        if (refill_take[list]) begin
          last_nxt[list]  = (i_link_rd_data.location.slot == lists_r[list].tail);
          delta_nxt[list] = advance ? i_link_rd_data.seq - rel_plus_r :
                                      i_link_rd_data.seq - rel_r;
        end else if (advance) begin
          delta_nxt[list] = delta_r[list] - 1'b1;
        end
      end
    end

    for (int unsigned list = 0; list < LISTS; list++) begin
      lists_nxt[list].busy = kept_busy[list] || append[list];
      lists_nxt[list].head = link_t'(
        ({LINK_BITS{load && !append_head[list]}} & LINK_BITS'(i_walk_lists[list].head)) |
        ({LINK_BITS{head_from_refill[list]}} & LINK_BITS'(i_link_rd_data)) |
        ({LINK_BITS{head_from_copy[list]}} & LINK_BITS'(lists_r[list].head)) |
        ({LINK_BITS{append_head[list]}} & LINK_BITS'(i_absorb_link)));
      lists_nxt[list].tail =
        ({SLOT_W{load && !append[list]}} & i_walk_lists[list].tail) |
        ({SLOT_W{!load && !append[list]}} & lists_r[list].tail) |
        ({SLOT_W{append[list]}} & i_absorb_link.location.slot);
      if (append[list]) begin
        last_nxt[list] = append_head[list];
        if (append_head[list]) begin
          delta_nxt[list] = absorb_delta;
        end
      end
    end
  end

  // A load or a release point jump leaves the distances to be worked out
  // in a cycle of their own, which keeps the subtraction off the paths
  // from the entry records and from the walk decision.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_valid_r <= 1'b0;
      fresh_r      <= 1'b0;
      wb_valid_r   <= 1'b0;
    end else begin
      wb_valid_r <= do_end;
      if (load) begin
        copy_valid_r <= 1'b1;
        fresh_r      <= 1'b0;
      end else if (do_end) begin
        copy_valid_r <= 1'b0;
      end else if (copy_valid_r) begin
        fresh_r <= !(decide_mark && prep_busy_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      copy_entry_r <= i_walk_entry;
    end
    lists_r    <= lists_nxt;
    rel_r      <= rel_nxt;
    rel_plus_r <= rel_plus_nxt;
    last_r     <= last_nxt;
    if (load || copy_valid_r) begin
      if (copy_valid_r && fresh_r) begin
        delta_r <= delta_nxt;
      end else if (copy_valid_r) begin
        for (int unsigned list = 0; list < LISTS; list++) begin
          delta_r[list] <= lists_nxt[list].head.seq - rel_nxt;
        end
      end
    end
  end

  assign o_own_valid    = copy_valid_r || wb_valid_r;
  assign o_own_entry    = copy_entry_r;
  assign o_own_walking  = copy_valid_r;
  assign o_own_lists    = lists_r;
  assign o_own_rel_seq  = rel_r;
  assign o_own_rel_plus = rel_plus_r;
  assign o_own_rel_jump = rel_jump;
  assign o_advance      = advance;
  assign o_jump         = decide_mark && prep_busy_r;
  assign o_end_valid    = do_end;
  assign o_link_rd_en   = do_pop && !picked_last;
  assign o_link_rd_slot = picked.slot;

  // ---------------------------------------------------------------------------
  // Walk registers
  // ---------------------------------------------------------------------------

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
        end else if ((phase_r == PHASE_DECIDE) && running && (prep_filled_r || decide_mark)) begin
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
        prep_lists_r[list].valid    <= lists_r[list].busy;
        prep_lists_r[list].distance <= delta_r[list];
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
      scan_a_busy_r[list]  <= lists_r[list].busy && !flush;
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) do_end |-> (pending_left == '0))
  else $error("pk_reo_walk: walk ended with a refill in flight");

  a_refill_for_walked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) landing |-> running)
  else $error("pk_reo_walk: refill landed after the walk moved on");

  a_pop_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) do_pop |-> lists_r[pick].busy)
  else $error("pk_reo_walk: pop from an empty list");

  a_flush_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (do_end && flush && started_r) |-> !any_busy)
  else $error("pk_reo_walk: flush ended with cells left");

  a_load_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_walk_valid && copy_valid_r) |-> (i_walk_entry == copy_entry_r))
  else $error("pk_reo_walk: walked entry changed during a turn");

  // The distance kept for each available list matches its head
  for (genvar list = 0; list < LISTS; list++) begin : g_delta_check
    a_delta :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (running && lists_r[list].busy && !pending_r[list]) |->
      (delta_r[list] == lists_r[list].head.seq - rel_r))
    else $error("pk_reo_walk: list distance out of step");
  end
`endif

endmodule
