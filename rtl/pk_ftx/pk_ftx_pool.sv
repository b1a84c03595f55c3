// =============================================================================
// pk_ftx_pool.sv : pool placement, link pool moves and device ready bits
// =============================================================================

module pk_ftx_pool
  import pk_pkg::*;
#(
  parameter  build_t      BUILD      = BUILD_DEFAULT,
  localparam int unsigned LINKS      = BUILD.links,
  localparam int unsigned DEVICES    = BUILD.devices,
  localparam int unsigned LINK_IDX_W = $clog2(LINKS),
  localparam int unsigned SIDE_CNT_W = $clog2(LINK_POOL_CELLS + 1)
) (
  input logic i_clk,
  input logic i_rst_n,

  input logic [DEV_W-1:0] i_dev_id,

  // Link state
  input logic [DEVICES-1:0][LINKS-1:0] i_dev_links,
  input logic [  LINKS-1:0]            i_active,
  input logic [  LINKS-1:0]            i_starved,
  input logic [  LINKS-1:0]            i_stalled,
  input logic [  LINKS-1:0]            i_live,

  // Side queues: cells queued, head included, and pops
  input logic [LINKS-1:0][SIDE_CNT_W-1:0] i_side_count,
  input logic [LINKS-1:0]                 i_side_pop,
  input logic [LINKS-1:0]                 i_side_start,

  // Pool state from pk_buf
  input logic [MAX_POOLS-1:0]                  i_pool_open,
  input logic [MAX_POOLS-1:0]                  i_pool_idle,
  // verilator lint_off UNUSEDSIGNAL
  // Only the link pools are read
  input logic [MAX_POOLS-1:0][POOL_ROOM_W-1:0] i_pool_room,
  // verilator lint_on UNUSEDSIGNAL

  output logic [  DEVICES-1:0][POOL_W-1:0] o_dev_pool,
  output logic [MAX_POOLS-1:0]             o_pool_live,
  output logic [  DEVICES-1:0]             o_dev_ready
);

  localparam int unsigned GROUPS = BUILD.groups;
  localparam bit MESH = BUILD.mesh != 0;
  localparam int unsigned POOLS = cell_pools(BUILD);
  localparam int unsigned DEV_IDX_W = $clog2(DEVICES);

  // Move rule, see doc/pk_ftx.rst section 3.3
  localparam int unsigned MOVE_MARGIN = 1;
  localparam int unsigned SKEW_CELLS = 11;
  localparam int unsigned NEAR_SLACK = 2;
  localparam int unsigned REFILL_LEVEL = LINK_POOL_CELLS - PKT_CELLS_MAX + 2;
  localparam int unsigned SENT_CYCLES = 16;
  localparam int unsigned SENT_W = $clog2(SENT_CYCLES + 1);
  localparam int unsigned SIDE_LOW = 8;
  localparam int unsigned SETTLE_CYCLES = 8;
  localparam int unsigned COOL_CYCLES = 32;
  localparam int unsigned LEAVE_CYCLES = 64;
  localparam int unsigned LEAVE_W = $clog2(LEAVE_CYCLES);
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);
  localparam int unsigned COOL_W = $clog2(COOL_CYCLES);

  localparam logic [POOL_W-1:0] NO_POOL = POOL_W'(POOL_NONE);
  localparam logic [POOL_W-1:0] LB_POOL = POOL_W'(POOL_LOOPBACK);

  localparam logic [MAX_POOLS-1:0] BUILD_POOLS = {MAX_POOLS{1'b1}} >> (MAX_POOLS - POOLS);

  // Pool bits of the links. The mesh build has no link pools and reads none
  // of these, so its index stays inside the port.
  localparam int unsigned LINK_POOL_BASE = MESH ? 0 : 1 + GROUPS;

  typedef logic [LINKS-1:0] link_mask_t;

  typedef link_mask_t [GROUPS-1:0] group_masks_t;

  typedef logic [LINK_IDX_W-1:0] link_index_t;

  // Links of each spray group
  function automatic group_masks_t make_group_links();
    group_masks_t masks;
    masks = '0;
    for (int unsigned l = 0; l < LINKS; l++) begin
      masks[link_group(BUILD, l)][l] = 1'b1;
    end
    return masks;
  endfunction

  localparam group_masks_t GROUP_LINKS = make_group_links();

  // Each device starts its link search at its own number, so devices placed
  // in one cycle spread over the links
  typedef link_index_t [DEVICES-1:0] dev_links_t;

  function automatic dev_links_t make_first_links();
    dev_links_t first;
    for (int unsigned d = 0; d < DEVICES; d++) begin
      first[d] = link_index_t'(d % LINKS);
    end
    return first;
  endfunction

  localparam dev_links_t FIRST_LINK = make_first_links();

  function automatic link_index_t pick_from(link_mask_t vec, link_index_t start);
    link_index_t pick;
    pick = start;
    for (int unsigned k = 0; k < LINKS; k++) begin
      int unsigned at;
      at = LINKS - 1 - k + 32'(start);
      if (at >= LINKS) begin
        at = at - LINKS;
      end
      if (vec[at]) begin
        pick = link_index_t'(at);
      end
    end
    return pick;
  endfunction

  // ---------------------------------------------------------------------------
  // Link pool occupancy
  // ---------------------------------------------------------------------------

  // Occupancy is what pk_buf has handed out of the pool: cells queued here,
  // cells reserved and not yet arrived, and surplus and returns on their way
  // back, which only overstate it
  logic       [LINKS-1:0][SIDE_CNT_W-1:0] occ_r;
  link_mask_t [LINKS-1:0]                 better_r;
  link_mask_t [LINKS-1:0]                 safe_r;
  link_mask_t [LINKS-1:0]                 near_r;
  link_mask_t                             better_any_r;
  link_mask_t [LINKS-1:0]                 fewer_r;
  logic       [LINKS-1:0][SIDE_CNT_W-1:0] ahead_r;
  logic       [LINKS-1:0][SIDE_CNT_W-1:0] occ;

  always_comb begin
    for (int unsigned l = 0; l < LINKS; l++) begin
      occ[l] = MESH ? '0 : SIDE_CNT_W'(POOL_ROOM_W'(LINK_POOL_CELLS) - i_pool_room[LINK_POOL_BASE+l]);
    end
  end

  // better_r[l][m]: pool m holds MOVE_MARGIN cells fewer than pool l and
  // its link has had data credit lately, as an empty queue on a link without
  // credit only looks short. Both pools count their reserved cells, so a pool
  // that a device has just filled does not look short before the cells
  // arrive. safe_r[l][m]: a device held off link l may move to m, as at most
  // SKEW_CELLS more cells are ahead of its last one on l than are queued on
  // m. near_r[l][m]: the same already holds for all of pool l with
  // NEAR_SLACK cells to spare, and pool m takes bursts, so that a hold toward
  // m ends after its settle. Both read the cells queued on m, because cells
  // reserved there for another device can still be popped after the mover's.
  // fewer_r[l][m]: pool m holds fewer cells than pool l.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_r        <= '0;
      better_r     <= '0;
      safe_r       <= '0;
      near_r       <= '0;
      better_any_r <= '0;
      fewer_r      <= '0;
    end else begin
      occ_r <= occ;
      for (int unsigned l = 0; l < LINKS; l++) begin
        for (int unsigned m = 0; m < LINKS; m++) begin
          better_r[l][m] <= !MESH && m != l && i_active[m] && !i_starved[m]
                            && 32'(occ[m]) + MOVE_MARGIN <= 32'(occ[l]);
          safe_r[l][m] <= 32'(ahead_r[l]) <= 32'(i_side_count[m]) + SKEW_CELLS;
          near_r[l][m] <= !MESH && i_pool_open[LINK_POOL_BASE+m]
                          && 32'(occ[l]) + NEAR_SLACK <= 32'(i_side_count[m]) + SKEW_CELLS;
          fewer_r[l][m] <= occ[m] < occ[l];
        end
        better_any_r[l] <= better_r[l] != '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Link state
  // ---------------------------------------------------------------------------

  // Placement works on the link state of the cycle before, registered here
  // once for all devices. The pool live bits come from the same registers,
  // so that a device is never ready on a pool that is not live.
  link_mask_t active_r;
  link_mask_t moving_r;
  link_mask_t live_r;
  link_mask_t open_r;
  link_mask_t low_r;
  link_mask_t refill_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= '0;
      moving_r <= '0;
      live_r   <= '0;
      open_r   <= '0;
      low_r    <= '0;
      refill_r <= '0;
    end else begin
      active_r <= i_active;
      moving_r <= i_active & ~i_stalled;
      live_r   <= i_live;
      for (int unsigned l = 0; l < LINKS; l++) begin
        open_r[l]   <= !MESH && i_pool_open[LINK_POOL_BASE+l];
        low_r[l]    <= 32'(i_side_count[l]) <= SIDE_LOW;
        refill_r[l] <= !MESH && 32'(occ[l]) <= REFILL_LEVEL;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Placement
  // ---------------------------------------------------------------------------

  // A device that every live link reaches shares the group pool, and one
  // that no link reaches is on no pool, so that its bursts end in pk_buf.
  // One that only some live links reach is placed on the pool of one of its
  // links, the first at or after its own number that moves, is open and
  // holds at most SIDE_LOW cells, else moves and is open, else moves, else
  // any. It keeps that pool while the link reaches it and moves, unless the
  // move scan below takes it elsewhere.
  logic        [DEVICES-1:0][POOL_W-1:0] dev_pool_r;
  logic        [DEVICES-1:0]             hold_r;
  link_index_t [DEVICES-1:0]             link_r;

  logic        [DEVICES-1:0][ LINKS-1:0] route;
  logic        [DEVICES-1:0][ LINKS-1:0] moving;
  logic        [DEVICES-1:0]             own;
  logic        [DEVICES-1:0]             placed;
  logic        [DEVICES-1:0]             keep;
  logic        [DEVICES-1:0]             full;
  logic        [DEVICES-1:0]             base_ready;
  logic        [DEVICES-1:0][POOL_W-1:0] pool_nxt;
  logic        [DEVICES-1:0]             hold_nxt;
  link_index_t [DEVICES-1:0]             link_nxt;
  logic        [DEVICES-1:0]             move_cand;
  link_index_t [DEVICES-1:0]             first_pick;
  logic        [DEVICES-1:0]             act_here;

  // Scan action being applied, below
  logic                                  act_hold_r;
  logic                                  act_move_r;
  logic                                  act_group_r;
  logic                                  act_release_r;
  logic        [DEVICES-1:0]             act_dev_r;
  link_index_t                           act_link_r;
  link_index_t                           act_to_r;
  link_mask_t                            act_to_mask_r;

  always_comb begin
    for (int unsigned d = 0; d < DEVICES; d++) begin
      link_mask_t pick_vec;
      logic       on_link;
      route[d] = i_dev_links[d] & active_r;
      moving[d] = i_dev_links[d] & moving_r;
      own[d] = DEV_W'(d) == i_dev_id;
      base_ready[d] = own[d] || route[d] != '0;
      full[d] = route[d] == live_r;
      on_link = !MESH && (hold_r[d] || (dev_pool_r[d] >= link_pool(BUILD, 0) && dev_pool_r[d] != NO_POOL));
      placed[d] = !MESH && !own[d] && on_link;
      keep[d] = placed[d] && moving[d][link_r[d]];
      move_cand[d] = keep[d] && (hold_r[d] || full[d] || better_any_r[link_r[d]]);

      if ((moving[d] & open_r & low_r) != '0) begin
        pick_vec = moving[d] & open_r & low_r;
      end else if ((moving[d] & open_r) != '0) begin
        pick_vec = moving[d] & open_r;
      end else if (moving[d] != '0) begin
        pick_vec = moving[d];
      end else begin
        pick_vec = route[d];
      end
      first_pick[d] = pick_from(pick_vec, FIRST_LINK[d]);

      // The scan decided on state two cycles old, so the device must still
      // be where the decision found it
      act_here[d] = act_dev_r[d] && keep[d] && link_r[d] == act_link_r && (act_hold_r ? !hold_r[d] : hold_r[d])
                    && (!act_move_r || (moving[d] & act_to_mask_r) != '0) && (!act_group_r || full[d]);
    end
  end

  always_comb begin
    for (int unsigned d = 0; d < DEVICES; d++) begin
      pool_nxt[d] = group_pool(0);
      hold_nxt[d] = 1'b0;
      link_nxt[d] = link_r[d];

      if (own[d]) begin
        pool_nxt[d] = LB_POOL;
      end else if (MESH) begin
        for (int g = GROUPS - 1; g >= 0; g--) begin
          if ((i_dev_links[d] & GROUP_LINKS[g]) != '0) begin
            pool_nxt[d] = group_pool(unsigned'(g));
          end
        end
      end else if (keep[d]) begin
        // Stays, or stays held, until the scan moves it
        hold_nxt[d] = hold_r[d];
        pool_nxt[d] = hold_r[d] ? NO_POOL : link_pool(BUILD, 32'(link_r[d]));
      end else if (route[d] == '0) begin
        pool_nxt[d] = NO_POOL;
      end else if (!full[d]) begin
        link_nxt[d] = first_pick[d];
        pool_nxt[d] = link_pool(BUILD, 32'(first_pick[d]));
      end

      if (act_here[d]) begin
        if (act_hold_r) begin
          hold_nxt[d] = 1'b1;
          pool_nxt[d] = NO_POOL;
        end else if (act_move_r) begin
          link_nxt[d] = act_to_r;
          pool_nxt[d] = link_pool(BUILD, 32'(act_to_r));
        end else if (act_group_r) begin
          pool_nxt[d] = group_pool(0);
        end else if (act_release_r) begin
          pool_nxt[d] = link_pool(BUILD, 32'(link_r[d]));
        end
        if (act_move_r || act_group_r || act_release_r) begin
          hold_nxt[d] = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Move scan
  // ---------------------------------------------------------------------------

  // One device per cycle is looked at again from current state and may
  // start a hold on POOL_NONE, move, go to the group or go back. A device on
  // a link that still reaches it is held before it leaves, so that its
  // bursts end in pk_buf and it adds nothing to the pool it leaves while
  // that pool drains toward the target. A link gives up one device per
  // LEAVE_CYCLES and takes one per COOL_CYCLES, which keeps a herd off the
  // emptiest link and limits the lanes that pk_ing_sched walks back for a
  // hold.
  //
  // The scan runs in three stages: the found device's state is selected by
  // a one-hot register, the action is decided from that copy, and it is
  // applied only if the device has not changed meanwhile. No decision is
  // made while an action is being applied, because the timers have not yet
  // seen it.
  logic                 scan_valid;
  logic                 scan_found;
  logic [DEV_IDX_W-1:0] scan_index;
  logic [DEV_IDX_W-1:0] scan_ptr_r;
  logic                 scan_hit_r;
  logic [  DEVICES-1:0] scan_dev_r;
  link_index_t          scan_first_r;

  pk_find_next #(
    .N       (DEVICES),
    .PIPELINE(1)
  ) u_scan (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(1'b1),
    .i_vec  (move_cand),
    .i_start(scan_ptr_r),
    .o_valid(scan_valid),
    .o_found(scan_found),
    .o_index(scan_index)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_ptr_r <= '0;
      scan_hit_r <= 1'b0;
    end else begin
      scan_hit_r <= scan_valid && scan_found;
      if (scan_valid && scan_found) begin
        scan_ptr_r <= scan_index + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned d = 0; d < DEVICES; d++) begin
      scan_dev_r[d] <= scan_index == DEV_IDX_W'(d);
    end
    scan_first_r <= FIRST_LINK[scan_index];
  end

  // Selected state of the scanned device. The select reads flops and the
  // placed bit only, and the link masks are applied behind it, because the
  // 128-way select on top of the per-device terms is too deep for a cycle.
  logic        s_placed;
  logic        s_keep;
  logic        s_hold;
  logic        s_full;
  link_mask_t  s_links;
  link_mask_t  s_moving;
  link_index_t s_link;

  always_comb begin
    s_placed = 1'b0;
    s_hold   = 1'b0;
    s_links  = '0;
    s_link   = '0;
    for (int unsigned d = 0; d < DEVICES; d++) begin
      if (scan_dev_r[d]) begin
        s_placed = s_placed | placed[d];
        s_hold   = s_hold | hold_r[d];
        s_links  = s_links | i_dev_links[d];
        s_link   = s_link | link_r[d];
      end
    end
    s_moving = s_links & moving_r;
    s_keep   = s_placed && s_moving[s_link];
    s_full   = (s_links & active_r) == live_r;
  end

  logic                 pick_valid_r;
  logic                 pick_hold_r;
  logic                 pick_full_r;
  link_mask_t           pick_moving_r;
  link_index_t          pick_link_r;
  link_mask_t           pick_after_r;
  logic [  DEVICES-1:0] pick_dev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
    end else begin
      pick_valid_r <= scan_hit_r && s_keep;
    end
  end

  always_ff @(posedge i_clk) begin
    pick_hold_r   <= s_hold;
    pick_full_r   <= s_full;
    pick_moving_r <= s_moving;
    pick_link_r   <= s_link;
    pick_dev_r    <= scan_dev_r;
    for (int unsigned l = 0; l < LINKS; l++) begin
      pick_after_r[l] <= link_index_t'(l) >= scan_first_r;
    end
  end

  // Settling: the hold reaches pk_buf's burst check two cycles after the
  // placement flop, so the held device's last pop is in the room that this
  // unit has registered five cycles after the hold starts. ahead_r is loaded
  // two cycles before the end, so that safe_r has seen it when the link
  // counts as settled. Only one hold starts per SETTLE_CYCLES, so one timer
  // serves every link.
  logic        [SETTLE_W-1:0]              settle_r;
  link_index_t                             settle_link_r;
  logic        [   LINKS-1:0][ COOL_W-1:0] cool_r;
  logic        [   LINKS-1:0][LEAVE_W-1:0] leave_r;
  link_mask_t                              cooling;

  logic                                    decide;
  logic                                    s_settled;
  link_mask_t                              s_want;
  link_mask_t                              s_open;
  link_mask_t                              s_fewest;
  link_mask_t                              s_hold_to;
  link_mask_t                              s_target;
  link_mask_t                              s_late;
  link_mask_t                              move_mask;
  link_index_t                             move_link;
  logic                                    act_hold;
  logic                                    act_move;
  logic                                    act_group;
  logic                                    act_release;

  always_comb begin
    for (int unsigned l = 0; l < LINKS; l++) begin
      cooling[l] = cool_r[l] != '0;
    end
    decide    = pick_valid_r && !(act_hold_r || act_move_r || act_group_r || act_release_r);
    s_settled = !(settle_r != '0 && settle_link_r == pick_link_r);
    s_want    = pick_moving_r & better_r[pick_link_r];
    s_open    = s_want & ~cooling;

    // The target is a link with the fewest cells, and the device waits until
    // it is safe. Moved to a link only a cell better, it would refill that
    // link at once and keep the emptier one out of reach until it ran dry.
    for (int unsigned m = 0; m < LINKS; m++) begin
      s_fewest[m] = s_open[m] && (s_open & fewer_r[m]) == '0;
    end
    s_target = s_fewest & safe_r[pick_link_r];

    // A hold toward another link starts where the device would take its next
    // burst on l, or where the move is safe at once. Started earlier, it could
    // not end before the target ran dry, because both queues then drain
    // together and the difference between them stays.
    s_hold_to = s_want & ~cooling & (refill_r[pick_link_r] ? {LINKS{1'b1}} : near_r[pick_link_r]);

    act_hold    = decide && !pick_hold_r && settle_r == '0 && leave_r[pick_link_r] == '0
                  && (pick_full_r || s_hold_to != '0);
    act_group   = decide && pick_hold_r && s_settled && pick_full_r && ahead_r[pick_link_r] == '0;
    act_move    = decide && pick_hold_r && s_settled && !pick_full_r && s_target != '0;
    act_release = decide && pick_hold_r && s_settled && !pick_full_r && s_want == '0;

    // First target at or after the device's own link number
    s_late    = s_target & pick_after_r;
    move_mask = (s_late != '0) ? (s_late & (~s_late + 1'b1)) : (s_target & (~s_target + 1'b1));
    move_link = '0;
    for (int unsigned l = 0; l < LINKS; l++) begin
      if (move_mask[l]) begin
        move_link = move_link | link_index_t'(l);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_hold_r    <= 1'b0;
      act_move_r    <= 1'b0;
      act_group_r   <= 1'b0;
      act_release_r <= 1'b0;
    end else begin
      act_hold_r    <= act_hold;
      act_move_r    <= act_move;
      act_group_r   <= act_group;
      act_release_r <= act_release;
    end
  end

  always_ff @(posedge i_clk) begin
    act_dev_r     <= pick_dev_r;
    act_link_r    <= pick_link_r;
    act_to_r      <= move_link;
    act_to_mask_r <= move_mask;
  end

  // A cell whose transfer has started has left side queue l, but its unit
  // stays in occ_r until 19 cycles later at the earliest: the transfer reads
  // its last lane 16 cycles after the start, the unit goes out a cycle later
  // and pk_buf keeps the room in a flop. sent_r marks a start within the
  // last SENT_CYCLES.
  logic [LINKS-1:0][SENT_W-1:0] sent_age_r;
  link_mask_t                   sent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_age_r <= '0;
    end else begin
      for (int unsigned l = 0; l < LINKS; l++) begin
        if (i_side_start[l]) begin
          sent_age_r[l] <= SENT_W'(SENT_CYCLES);
        end else if (sent_age_r[l] != '0) begin
          sent_age_r[l] <= sent_age_r[l] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < LINKS; l++) begin
      sent_r[l] = sent_age_r[l] != '0;
    end
  end

  // ahead_r[l]: cells of pool l at or ahead of the last cell of any device
  // held off link l. Loaded once the hold has settled, less a cell whose
  // transfer has just started, it counts down with the side queue's pops,
  // which leave in order, and an idle pool has none.
  // It is also kept within the pool's occupancy, because every cell still
  // ahead holds a unit. Without that bound the units that pk_seg returns
  // unused, about two of every three that 64-byte packets reserve, would stay
  // in the count and keep the device from ever being safe to move.
  // The timers start with the action itself, even in the rare cycle where
  // the device has changed and the action is dropped, which only delays the
  // next one.
  logic [LINKS-1:0][SIDE_CNT_W-1:0] ahead_kept;
  logic [LINKS-1:0][SIDE_CNT_W-1:0] ahead_popped;

  always_comb begin
    for (int unsigned l = 0; l < LINKS; l++) begin
      logic [SIDE_CNT_W-1:0] less;
      less            = (ahead_r[l] != '0) ? ahead_r[l] - 1'b1 : '0;
      ahead_kept[l]   = (occ_r[l] < ahead_r[l]) ? occ_r[l] : ahead_r[l];
      ahead_popped[l] = (occ_r[l] < less) ? occ_r[l] : less;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r      <= '0;
      settle_link_r <= '0;
      cool_r        <= '0;
      leave_r       <= '0;
      ahead_r       <= '0;
    end else begin
      if (act_hold_r) begin
        settle_r      <= SETTLE_W'(SETTLE_CYCLES);
        settle_link_r <= act_link_r;
      end else if (settle_r != '0) begin
        settle_r <= settle_r - 1'b1;
      end
      for (int unsigned l = 0; l < LINKS; l++) begin
        if (act_move_r && act_to_r == link_index_t'(l)) begin
          cool_r[l] <= COOL_W'(COOL_CYCLES - 1);
        end else if (cool_r[l] != '0) begin
          cool_r[l] <= cool_r[l] - 1'b1;
        end
        if (act_hold_r && act_link_r == link_index_t'(l)) begin
          leave_r[l] <= LEAVE_W'(LEAVE_CYCLES - 1);
        end else if (leave_r[l] != '0) begin
          leave_r[l] <= leave_r[l] - 1'b1;
        end
        if (MESH || i_pool_idle[LINK_POOL_BASE+l]) begin
          ahead_r[l] <= '0;
        end else if (settle_r == SETTLE_W'(2'd2) && settle_link_r == link_index_t'(l)) begin
          ahead_r[l] <= occ_r[l] - SIDE_CNT_W'(sent_r[l]);
        end else begin
          ahead_r[l] <= i_side_pop[l] ? ahead_popped[l] : ahead_kept[l];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Placement registers
  // ---------------------------------------------------------------------------

  logic [MAX_POOLS-1:0] pool_live_r;
  logic [MAX_POOLS-1:0] pool_live_nxt;

  always_comb begin
    pool_live_nxt          = '0;
    pool_live_nxt[LB_POOL] = 1'b1;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      pool_live_nxt[group_pool(g)] = MESH ? (active_r & GROUP_LINKS[g]) != '0 : live_r != '0;
    end
    if (!MESH) begin
      for (int unsigned l = 0; l < LINKS; l++) begin
        pool_live_nxt[link_pool(BUILD, l)] = active_r[l];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned d = 0; d < DEVICES; d++) begin
        dev_pool_r[d] <= group_pool(0);
      end
      hold_r      <= '0;
      pool_live_r <= '0;
    end else begin
      dev_pool_r  <= pool_nxt;
      hold_r      <= hold_nxt;
      pool_live_r <= pool_live_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    link_r <= link_nxt;
  end

  assign o_dev_pool  = dev_pool_r;
  assign o_pool_live = pool_live_r;

  // ---------------------------------------------------------------------------
  // Ready bits
  // ---------------------------------------------------------------------------

  // A device may start a burst when it has a link and its pool takes bursts.
  // Outside the mesh build every pool that placement picks for a device with
  // a route is live, the loopback pool always is and POOL_NONE never is, so
  // the bit needs no select by the next pool (a_ready_pool checks it).
  localparam int unsigned POOL_CODES = 2 ** POOL_W;

  logic [   DEVICES-1:0] dev_ready_r;
  logic [   DEVICES-1:0] dev_ready_nxt;
  logic [POOL_CODES-1:0] usable_pool;

  assign usable_pool = POOL_CODES'(pool_live_nxt);

  always_comb begin
    for (int unsigned d = 0; d < DEVICES; d++) begin
      if (MESH) begin
        dev_ready_nxt[d] = base_ready[d] && usable_pool[pool_nxt[d]];
      end else begin
        dev_ready_nxt[d] = own[d] || (route[d] != '0 && !hold_nxt[d]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dev_ready_r <= '0;
    end else begin
      dev_ready_r <= dev_ready_nxt;
    end
  end

  assign o_dev_ready = dev_ready_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_pool_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_pool_open & ~BUILD_POOLS) == '0)
  else $error("pk_ftx_pool: open pool beyond the build");

  a_hold_fabric :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !MESH || hold_r == '0)
  else $error("pk_ftx_pool: device held off a pool in the mesh build");

  a_one_action :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({act_hold, act_move, act_group, act_release}))
  else $error("pk_ftx_pool: two scan actions in one cycle");

  a_move_safe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   act_move |-> pick_moving_r[move_link] && better_r[pick_link_r][move_link] && safe_r[pick_link_r][move_link])
  else $error("pk_ftx_pool: move to a link that is not better or not safe");

  // Checked against occ_r, which is registered with better_r, not fewer_r
  link_mask_t occ_below_target;

  always_comb begin
    for (int unsigned l = 0; l < LINKS; l++) begin
      occ_below_target[l] = occ_r[l] < occ_r[move_link];
    end
  end

  a_move_fewest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   act_move |-> !cooling[move_link]
                                && (s_want & ~cooling & occ_below_target) == '0)
  else $error("pk_ftx_pool: move to a link with more cells than another target");

  a_leave_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (act_move_r || act_group_r) |-> !(settle_r != '0 && settle_link_r == act_link_r))
  else $error("pk_ftx_pool: held device left before its link settled");

  a_act_one_device :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(act_here))
  else $error("pk_ftx_pool: scan action applied to two devices");

  logic [DEVICES-1:0] ready_by_pool;

  always_comb begin
    for (int unsigned d = 0; d < DEVICES; d++) begin
      ready_by_pool[d] = base_ready[d] && usable_pool[pool_nxt[d]];
    end
  end

  a_ready_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dev_ready_nxt == ready_by_pool)
  else $error("pk_ftx_pool: ready bit differs from the live state of the next pool");

  for (genvar l = 0; l < LINKS; l++) begin : g_link_checks
    a_link_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     MESH || 32'(i_pool_room[LINK_POOL_BASE+l]) <= LINK_POOL_CELLS)
    else $error("pk_ftx_pool: link pool %0d has more room than cells", l);

    a_sent_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) MESH || !sent_r[l] || occ_r[l] != '0)
    else $error("pk_ftx_pool: cell of link %0d in transfer without a pool unit", l);

    a_ahead_occ :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ##1 ahead_r[l] <= $past(occ_r[l]))
    else $error("pk_ftx_pool: more cells ahead on link %0d than pool units out", l);
  end
`endif

endmodule
