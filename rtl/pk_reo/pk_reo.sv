// =============================================================================
// pk_reo.sv : reorder, loss timeout and reassembly
// =============================================================================

module pk_reo
  import pk_pkg::*;
  import pk_reo_pkg::*;
#(
  parameter  build_t      BUILD   = BUILD_DEFAULT,
  localparam int unsigned DEVICES = BUILD.devices
) (
  input  logic                            i_clk,
  input  logic                            i_rst_n,
  input  regs_cfg_t                       i_cfg,

  // Cells from pk_frx
  input  logic                            i_cell_valid,
  output logic                            o_cell_ready,
  // verilator lint_off UNUSEDSIGNAL
  // The payload bytes of the header, not the word count, bound the cell
  input  rx_cell_t                        i_cell,
  // verilator lint_on UNUSEDSIGNAL

  // Beats to pk_egr_tx
  output logic                            o_beat_valid,
  input  logic                            i_beat_ready,
  output egr_beat_t                       o_beat,

  // Peer state from pk_ctl
  input  logic [DEVICES-1:0][EPOCH_W-1:0] i_rx_epoch,
  input  logic [DEVICES-1:0]              i_peer_synced,
  input  logic                            i_peer_reset_valid,
  input  logic [DEV_W-1:0]                i_peer_reset_dev,
  input  logic                            i_peer_reset_restart,

  output logic [SLOT_W:0]                 o_free_slots,
  output reo_stats_t                      o_stats
);

  localparam int unsigned LINKS       = BUILD.links;
  localparam int unsigned LISTS       = LINKS + 1;
  localparam int unsigned DEV_INDEX_W = $clog2(DEVICES);
  localparam int unsigned WINDOW_W    = 4;

  // ---------------------------------------------------------------------------
  // Peer state
  // ---------------------------------------------------------------------------

  // Registered so that the cell ready does not depend on pk_ctl outputs. The
  // reset pulse takes the same delay, which keeps it in step with the epoch.
  logic [DEVICES-1:0][EPOCH_W-1:0] epoch_r;
  logic [DEVICES-1:0]              synced_r;
  logic                            peer_reset_r;
  logic                            peer_restart_r;
  logic [DEV_INDEX_W-1:0]          peer_reset_dev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      synced_r       <= '0;
      peer_reset_r   <= 1'b0;
      peer_restart_r <= 1'b0;
    end else begin
      synced_r       <= i_peer_synced;
      peer_reset_r   <= i_peer_reset_valid && ((DEV_W + 1)'(i_peer_reset_dev) < (DEV_W + 1)'(DEVICES));
      peer_restart_r <= i_peer_reset_valid && i_peer_reset_restart &&
                        ((DEV_W + 1)'(i_peer_reset_dev) < (DEV_W + 1)'(DEVICES));
    end
  end

  always_ff @(posedge i_clk) begin
    epoch_r          <= i_rx_epoch;
    peer_reset_dev_r <= i_peer_reset_dev[DEV_INDEX_W-1:0];
  end

  // ---------------------------------------------------------------------------
  // Peer reset flush
  // ---------------------------------------------------------------------------

  // The eight contexts of a reset peer are flushed one after another. Cells
  // from that peer wait at the input until every one of them is clean. A
  // pass keeps the packet indexes unless a restart of its device waited.
  // Another pulse of the device that meets its pass runs the pass again
  // afterwards, so that a restart reaches every class it arrives after.
  logic [DEVICES-1:0]     flush_pending_r;
  logic [DEVICES-1:0]     flush_restart_r;
  logic                   flush_keep_r;
  logic                   flush_again_r;
  logic                   flush_active_r;
  logic [DEV_INDEX_W-1:0] flush_dev_r;
  logic [TC_W-1:0]        flush_class_r;
  logic                   flush_take;
  logic [CTX_W-1:0]       flush_ctx;
  logic                   flush_any;
  logic [DEV_INDEX_W-1:0] flush_next;

  always_comb begin
    flush_ctx                    = '0;
    flush_ctx[TC_W-1:0]          = flush_class_r;
    flush_ctx[TC_W+:DEV_INDEX_W] = flush_dev_r;
  end

  always_comb begin
    flush_any  = |flush_pending_r;
    flush_next = '0;
    for (int unsigned dev = DEVICES; dev > 0; dev--) begin
      if (flush_pending_r[dev-1]) begin
        flush_next = DEV_INDEX_W'(dev - 1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_pending_r <= '0;
      flush_restart_r <= '0;
      flush_keep_r    <= 1'b0;
      flush_again_r   <= 1'b0;
      flush_active_r  <= 1'b0;
      flush_dev_r     <= '0;
      flush_class_r   <= '0;
    end else begin
      if (!flush_active_r) begin
        if (flush_any) begin
          flush_active_r              <= 1'b1;
          flush_dev_r                 <= flush_next;
          flush_class_r               <= '0;
          flush_keep_r                <= !flush_restart_r[flush_next];
          flush_restart_r[flush_next] <= 1'b0;
          flush_again_r               <= peer_reset_r && (peer_reset_dev_r == flush_next);
        end
      end else begin
        if (flush_take) begin
          flush_class_r <= flush_class_r + 1'b1;
          if (flush_class_r == TC_W'(CLASSES - 1)) begin
            flush_active_r               <= 1'b0;
            flush_pending_r[flush_dev_r] <= flush_again_r;
          end
        end
        if (peer_reset_r && (peer_reset_dev_r == flush_dev_r)) begin
          flush_again_r <= 1'b1;
        end
      end
      if (peer_reset_r) begin
        flush_pending_r[peer_reset_dev_r] <= 1'b1;
        if (peer_restart_r) begin
          flush_restart_r[peer_reset_dev_r] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Input stage
  // ---------------------------------------------------------------------------

  // The payload goes to the slot banks in the cycle the cell is taken, and
  // only the header waits in the two-entry input skid. The ready is
  // registered, so it is raised only while three banks have three free rows
  // or more, which covers the take of this cycle and the read bank of the
  // next. The ready is gated by the reset input as well, because registers
  // hold no defined value before the first clock edge of reset.
  typedef struct packed {
    logic [DEV_W-1:0]  src_dev;
    logic [TC_W-1:0]   tc;
    logic [SEQ_W-1:0]  seq;
    cell_info_t        info;
    logic [LINK_W-1:0] link;
    cell_ref_t         location;
    logic              unsynced;
    logic              stale;
    logic              outdated;
  } arrival_t;

  // verilator lint_off UNUSEDSIGNAL
  // Several header fields are not needed here, because payload_bytes bounds
  // the stored bytes and pk_frx has checked the rest
  cell_hdr_t              in_header;
  // verilator lint_on UNUSEDSIGNAL
  logic [DEV_INDEX_W-1:0] in_dev;
  logic                   in_synced;
  logic                   in_stale;
  logic                   in_take;
  logic                   in_store;
  arrival_t               in_arrival;

  logic                   alloc_room;
  logic                   alloc_ok;
  cell_ref_t              alloc_cell;

  assign in_header = cell_hdr_t'(i_cell.data[WORD_W-1:0]);
  assign in_dev    = in_header.src_dev[DEV_INDEX_W-1:0];
  assign in_synced = ((DEV_W + 1)'(in_header.src_dev) < (DEV_W + 1)'(DEVICES)) && synced_r[in_dev];
  assign in_stale  = in_synced && (epoch_r[in_dev] != in_header.epoch);
  assign in_take   = i_cell_valid && o_cell_ready;
  assign in_store  = in_take && in_synced && !in_stale;

  assign in_arrival.src_dev            = in_header.src_dev;
  assign in_arrival.tc                 = in_header.tc;
  assign in_arrival.seq                = in_header.seq;
  assign in_arrival.info.payload_bytes = in_header.payload_bytes;
  assign in_arrival.info.first_offset  = in_header.first_offset;
  assign in_arrival.info.pkt_index     = in_header.pkt_index;
  assign in_arrival.link               = i_cell.link;
  assign in_arrival.location           = alloc_cell;
  assign in_arrival.unsynced           = !in_synced;
  assign in_arrival.stale              = in_stale;
  assign in_arrival.outdated           = 1'b0;

  logic                   a0_valid_r;
  arrival_t               a0_r;
  logic                   spare_valid_r;
  arrival_t               spare_r;
  logic                   cell_ready_r;
  logic [DEV_INDEX_W-1:0] a0_dev;
  logic                   a0_busy;
  logic                   a0_drop;
  logic                   a0_release;
  logic                   drop_valid;
  logic                   a0_reset_hit;
  logic                   spare_reset_hit;
  arrival_t               spare_marked;
  logic                   a0_store;
  logic                   a0_advance;
  logic                   a0_free;
  logic                   spare_valid_nxt;
  logic                   init_done;
  logic                   ctx_init_done;
  logic                   fetch_init_done;
  logic                   busy_dev;
  logic                   arrival_ready;
  logic [STAMP_W-1:0]     now;

  assign a0_dev     = a0_r.src_dev[DEV_INDEX_W-1:0];
  assign a0_busy    = flush_pending_r[a0_dev] || busy_dev;
  assign a0_release = a0_valid_r && a0_r.outdated && !drop_valid;
  assign a0_drop    = (a0_valid_r && (a0_r.unsynced || a0_r.stale)) || a0_release;
  assign a0_store   = a0_valid_r && !a0_r.unsynced && !a0_r.stale && !a0_r.outdated && !a0_busy &&
                      arrival_ready;
  assign a0_advance = a0_drop || a0_store;
  assign a0_free    = !a0_valid_r || a0_advance;

  assign init_done       = ctx_init_done && fetch_init_done;
  assign spare_valid_nxt = !a0_free && (spare_valid_r || in_take);
  assign o_cell_ready    = cell_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cell_ready_r  <= 1'b0;
      a0_valid_r    <= 1'b0;
      spare_valid_r <= 1'b0;
    end else begin
      cell_ready_r  <= init_done && !spare_valid_nxt && alloc_room;
      spare_valid_r <= spare_valid_nxt;
      if (a0_free) begin
        a0_valid_r <= spare_valid_r || in_take;
      end
    end
  end

  // A held cell whose peer resets while it waits was taken on the old
  // epoch. It already holds its slots, so it is marked and leaves through
  // the slot free port, counted as a stale epoch, instead of reaching the
  // context of the new session after the flush.
  assign a0_reset_hit    = peer_reset_r && (a0_dev == peer_reset_dev_r) &&
                           !a0_r.unsynced && !a0_r.stale;
  assign spare_reset_hit = peer_reset_r && (spare_r.src_dev[DEV_INDEX_W-1:0] == peer_reset_dev_r) &&
                           !spare_r.unsynced && !spare_r.stale;

  always_comb begin
    spare_marked = spare_r;
    if (spare_reset_hit) begin
      spare_marked.outdated = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a0_free) begin
      if (spare_valid_r) begin
        a0_r <= spare_marked;
      end else if (in_take) begin
        a0_r <= in_arrival;
      end
    end else if (a0_reset_hit) begin
      a0_r.outdated <= 1'b1;
    end
    if (in_take && !a0_free) begin
      spare_r <= in_arrival;
    end else begin
      spare_r <= spare_marked;
    end
  end

  logic [CTX_W-1:0]  a0_ctx;
  logic [LINK_W-1:0] a0_list;
  link_t             a0_link;

  assign a0_ctx           = {a0_r.src_dev, a0_r.tc};
  assign a0_list          = (a0_r.link >= LINK_W'(LINKS)) ? LINK_W'(LINKS) : a0_r.link;
  assign a0_link.location = a0_r.location;
  assign a0_link.seq      = a0_r.seq;
  // The context pipeline stamps the cell in its stage 3
  assign a0_link.stamp    = '0;

  // ---------------------------------------------------------------------------
  // Slot memory
  // ---------------------------------------------------------------------------

  logic              rd_valid;
  logic [SLOT_W-1:0] rd_slot;
  logic [BEAT_W-1:0] rd_data;
  cell_ref_t         drop_cell;
  logic              parse_free_valid;
  // verilator lint_off UNUSEDSIGNAL
  // The flush flag is counted inside the parser
  release_t          parse_free;
  // verilator lint_on UNUSEDSIGNAL

  pk_reo_slots #(
    .BUILD (BUILD)
  ) u_slots (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .o_alloc_room (alloc_room),
    .i_alloc_two  (in_header.payload_bytes > 8'(REO_SLOT_BYTES)),
    .o_alloc_ok   (alloc_ok),
    .i_alloc_take (in_store),
    .o_alloc_cell (alloc_cell),
    .i_wr_first   (i_cell.data[WORD_W+:BEAT_W]),
    .i_wr_second  (BEAT_W'(i_cell.data[CELL_W-1:WORD_W+BEAT_W])),
    .i_rd_valid   (rd_valid),
    .i_rd_slot    (rd_slot),
    .o_rd_data    (rd_data),
    .i_free_valid (drop_valid || a0_release || parse_free_valid),
    .i_free_cell  (drop_valid ? drop_cell : a0_release ? a0_r.location : parse_free.location),
    .o_free_slots (o_free_slots)
  );

  // ---------------------------------------------------------------------------
  // Context table
  // ---------------------------------------------------------------------------

  logic               age_arrive_valid;
  logic [CTX_W-1:0]   age_arrive_ctx;
  logic               age_arrive_in_order;
  logic [STAMP_W-1:0] age_arrive_stamp;
  logic               age_load_valid;
  logic [CTX_W-1:0]   age_load_ctx;
  logic               age_load_from_ready;
  logic               age_store_valid;
  logic [CTX_W-1:0]   age_store_ctx;
  logic               age_store_requeue;
  logic               age_store_held;
  logic [STAMP_W-1:0] age_store_oldest;
  logic               expired_valid;
  logic [CTX_W-1:0]   expired_ctx;
  logic               expired_take;
  logic               ready_valid;
  logic [CTX_W-1:0]   ready_ctx;
  logic               ready_pop;
  logic               turn_end_valid;
  logic               turn_end_ready;
  logic [CTX_W-1:0]   turn_end_ctx;
  logic               turn_end_owned;
  logic               turn_end_open;

  logic               walk_valid;
  logic [ENTRY_W-1:0] walk_entry;
  logic [CTX_W-1:0]   walk_ctx;
  turn_e              walk_turn;
  list_t [LISTS-1:0]  walk_lists;
  logic [SEQ_W-1:0]   walk_rel_seq;
  logic               others_waiting;
  logic               absorb_valid;
  logic [LINK_W-1:0]  absorb_list;
  link_t              absorb_link;
  logic               own_valid;
  logic [ENTRY_W-1:0] own_entry;
  logic               own_walking;
  list_t [LISTS-1:0]  own_lists;
  logic [SEQ_W-1:0]   own_rel_seq;
  logic [SEQ_W-1:0]   own_rel_plus;
  logic [SEQ_W-1:0]   own_rel_jump;
  logic               walk_advance;
  logic               walk_jump;
  logic               end_valid;
  logic               scan_valid;
  logic [ENTRY_W-1:0] scan_entry;
  logic               scan_held;
  logic [STAMP_W-1:0] scan_oldest;
  logic               scan_ready;
  logic               link_rd_en;
  logic [SLOT_W-1:0]  link_rd_slot;
  link_t              link_rd_data;

  pk_reo_ctx #(
    .BUILD (BUILD)
  ) u_ctx (
    .i_clk                 (i_clk),
    .i_rst_n               (i_rst_n),
    .i_now                 (now),
    .i_arrival_valid       (a0_valid_r && !a0_r.unsynced && !a0_r.stale && !a0_r.outdated && !a0_busy),
    .o_arrival_ready       (arrival_ready),
    .i_arrival_ctx         (a0_ctx),
    .i_arrival_list        (a0_list),
    .i_arrival_link        (a0_link),
    .o_drop_valid          (drop_valid),
    .o_drop_cell           (drop_cell),
    .o_age_arrive_valid    (age_arrive_valid),
    .o_age_arrive_ctx      (age_arrive_ctx),
    .o_age_arrive_in_order (age_arrive_in_order),
    .o_age_arrive_stamp    (age_arrive_stamp),
    .o_age_load_valid      (age_load_valid),
    .o_age_load_ctx        (age_load_ctx),
    .o_age_load_from_ready (age_load_from_ready),
    .o_age_store_valid     (age_store_valid),
    .o_age_store_ctx       (age_store_ctx),
    .o_age_store_requeue   (age_store_requeue),
    .o_age_store_held      (age_store_held),
    .o_age_store_oldest    (age_store_oldest),
    .i_flush_valid         (flush_active_r),
    .i_flush_ctx           (flush_ctx),
    .i_flush_keep          (flush_keep_r),
    .o_flush_take          (flush_take),
    .i_expired_valid       (expired_valid),
    .i_expired_ctx         (expired_ctx),
    .o_expired_take        (expired_take),
    .i_ready_valid         (ready_valid),
    .i_ready_ctx           (ready_ctx),
    .o_ready_pop           (ready_pop),
    .i_query_ctx           (turn_end_ctx),
    .o_query_owned         (turn_end_owned),
    .i_busy_dev            (a0_r.src_dev),
    .o_busy_dev            (busy_dev),
    .o_walk_valid          (walk_valid),
    .o_walk_entry          (walk_entry),
    .o_walk_ctx            (walk_ctx),
    .o_walk_turn           (walk_turn),
    .o_walk_lists          (walk_lists),
    .o_walk_rel_seq        (walk_rel_seq),
    .o_others_waiting      (others_waiting),
    .o_absorb_valid        (absorb_valid),
    .o_absorb_list         (absorb_list),
    .o_absorb_link         (absorb_link),
    .i_own_valid           (own_valid),
    .i_own_entry           (own_entry),
    .i_own_walking         (own_walking),
    .i_own_lists           (own_lists),
    .i_own_rel_seq         (own_rel_seq),
    .i_own_rel_plus        (own_rel_plus),
    .i_own_rel_jump        (own_rel_jump),
    .i_advance             (walk_advance),
    .i_jump                (walk_jump),
    .i_end_valid           (end_valid),
    .i_scan_valid          (scan_valid),
    .i_scan_entry          (scan_entry),
    .i_scan_held           (scan_held),
    .i_scan_oldest         (scan_oldest),
    .i_scan_ready          (scan_ready),
    .i_link_rd_en          (link_rd_en),
    .i_link_rd_slot        (link_rd_slot),
    .o_link_rd_data        (link_rd_data),
    .o_init_done           (ctx_init_done)
  );

  // ---------------------------------------------------------------------------
  // Ages and ready queue
  // ---------------------------------------------------------------------------

  pk_reo_age #(
    .BUILD (BUILD)
  ) u_age (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_cfg             (i_cfg),
    .o_now             (now),
    .i_arrive_valid    (age_arrive_valid),
    .i_arrive_ctx      (age_arrive_ctx),
    .i_arrive_in_order (age_arrive_in_order),
    .i_arrive_stamp    (age_arrive_stamp),
    .i_load_valid      (age_load_valid),
    .i_load_ctx        (age_load_ctx),
    .i_load_from_ready (age_load_from_ready),
    .i_store_valid     (age_store_valid),
    .i_store_ctx       (age_store_ctx),
    .i_store_requeue   (age_store_requeue),
    .i_store_held      (age_store_held),
    .i_store_oldest    (age_store_oldest),
    .i_end_valid       (turn_end_valid),
    .o_end_ready       (turn_end_ready),
    .i_end_ctx         (turn_end_ctx),
    .i_end_owned       (turn_end_owned),
    .i_end_open        (turn_end_open),
    .o_ready_valid     (ready_valid),
    .o_ready_ctx       (ready_ctx),
    .i_ready_pop       (ready_pop),
    .o_expired_valid   (expired_valid),
    .o_expired_ctx     (expired_ctx),
    .i_expired_take    (expired_take)
  );

  // ---------------------------------------------------------------------------
  // Walker
  // ---------------------------------------------------------------------------

  logic   token_valid;
  logic   token_ready;
  token_t token;

  pk_reo_walk #(
    .BUILD (BUILD)
  ) u_walk (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_cfg            (i_cfg),
    .i_now            (now),
    .i_walk_valid     (walk_valid),
    .i_walk_entry     (walk_entry),
    .i_walk_ctx       (walk_ctx),
    .i_walk_turn      (walk_turn),
    .i_walk_lists     (walk_lists),
    .i_walk_rel_seq   (walk_rel_seq),
    .i_others_waiting (others_waiting),
    .i_absorb_valid   (absorb_valid),
    .i_absorb_list    (absorb_list),
    .i_absorb_link    (absorb_link),
    .o_own_valid      (own_valid),
    .o_own_entry      (own_entry),
    .o_own_walking    (own_walking),
    .o_own_lists      (own_lists),
    .o_own_rel_seq    (own_rel_seq),
    .o_own_rel_plus   (own_rel_plus),
    .o_own_rel_jump   (own_rel_jump),
    .o_advance        (walk_advance),
    .o_jump           (walk_jump),
    .o_end_valid      (end_valid),
    .o_scan_valid     (scan_valid),
    .o_scan_entry     (scan_entry),
    .o_scan_held      (scan_held),
    .o_scan_oldest    (scan_oldest),
    .o_scan_ready     (scan_ready),
    .o_link_rd_en     (link_rd_en),
    .o_link_rd_slot   (link_rd_slot),
    .i_link_rd_data   (link_rd_data),
    .o_token_valid    (token_valid),
    .i_token_ready    (token_ready),
    .o_token          (token)
  );

  // ---------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------

  logic              str_wr_valid;
  logic [CTX_W-1:0]  str_wr_ctx;
  stream_t           str_wr_data;
  logic              item_valid;
  logic              item_ready;
  item_t             item;
  cell_info_t        item_info;
  logic [BEAT_W-1:0] item_data;

  pk_reo_fetch #(
    .BUILD (BUILD)
  ) u_fetch (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_token_valid  (token_valid),
    .o_token_ready  (token_ready),
    .i_token        (token),
    .i_info_wr_en   (a0_store),
    .i_info_wr_slot (a0_r.location.slot),
    .i_info_wr_data (a0_r.info),
    .o_rd_valid     (rd_valid),
    .o_rd_slot      (rd_slot),
    .i_rd_data      (rd_data),
    .i_str_wr_valid (str_wr_valid),
    .i_str_wr_ctx   (str_wr_ctx),
    .i_str_wr_data  (str_wr_data),
    .o_item_valid   (item_valid),
    .i_item_ready   (item_ready),
    .o_item         (item),
    .o_item_info    (item_info),
    .o_item_data    (item_data),
    .o_init_done    (fetch_init_done)
  );

  logic               run_advance;
  logic               run_valid;
  run_t               run;
  logic [BEAT_W-1:0]  run_data;
  logic [CLASSES-1:0] loss_drop;
  logic               reset_drop;
  logic               stale_drop;

  pk_reo_parse u_parse (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_item_valid   (item_valid),
    .o_item_ready   (item_ready),
    .i_item         (item),
    .i_item_info    (item_info),
    .i_item_data    (item_data),
    .i_run_advance  (run_advance),
    .o_run_valid    (run_valid),
    .o_run          (run),
    .o_run_data     (run_data),
    .o_free_valid   (parse_free_valid),
    .i_free_ready   (!drop_valid && !a0_release),
    .o_free         (parse_free),
    .o_str_wr_valid (str_wr_valid),
    .o_str_wr_ctx   (str_wr_ctx),
    .o_str_wr_data  (str_wr_data),
    .o_end_valid    (turn_end_valid),
    .i_end_ready    (turn_end_ready),
    .o_end_ctx      (turn_end_ctx),
    .o_end_open     (turn_end_open),
    .o_loss_drop    (loss_drop),
    .o_reset_drop   (reset_drop),
    .o_stale_drop   (stale_drop)
  );

  logic      pkt_released;
  logic      beat_valid;
  egr_beat_t beat;

  pk_reo_align u_align (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .o_advance      (run_advance),
    .i_run_valid    (run_valid),
    .i_run          (run),
    .i_run_data     (run_data),
    .o_beat_valid   (beat_valid),
    .i_beat_ready   (i_beat_ready && i_rst_n),
    .o_beat         (beat),
    .o_pkt_released (pkt_released)
  );

  assign o_beat_valid = beat_valid;
  assign o_beat       = beat;

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------

  // Window drops come from the input and from the walk in one cycle, so
  // they are counted out one per cycle.
  logic [WINDOW_W-1:0] window_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_pending_r <= '0;
    end else begin
      window_pending_r <= window_pending_r - WINDOW_W'(window_pending_r != '0) +
                          WINDOW_W'(drop_valid) + WINDOW_W'(stale_drop);
    end
  end

  reo_stats_t stats_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stats_r <= '0;
    end else begin
      stats_r               <= '0;
      stats_r.drop_window   <= (window_pending_r != '0);
      stats_r.drop_epoch    <= a0_drop && (a0_r.stale || a0_r.outdated);
      stats_r.drop_unsynced <= a0_drop && a0_r.unsynced;
      stats_r.loss_drop     <= loss_drop;
      stats_r.pkt_released  <= pkt_released;
      stats_r.reset_drop    <= reset_drop;
    end
  end

  assign o_stats = stats_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_spare_only_when_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spare_valid_r |-> a0_valid_r)
  else $error("pk_reo: spare input entry without a waiting cell");

  a_restart_follows_keep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (flush_active_r && flush_keep_r && flush_restart_r[flush_dev_r]) |-> flush_again_r)
  else $error("pk_reo: restart of a device left behind its kept flush");

  a_restart_with_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) peer_restart_r |-> peer_reset_r)
  else $error("pk_reo: restart flag without a peer reset");

  a_store_has_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_store |-> alloc_ok)
  else $error("pk_reo: cell taken without free slots");

  // The outputs are flops, which the reset clears at its first edge. The
  // first edge of the simulation is skipped, because the flops still hold
  // their start-up values there.
  bit started;

  initial started = 1'b0;

  always @(posedge i_clk) started <= 1'b1;

  a_no_ready_in_reset :
  assert property (@(posedge i_clk)
    (started && !i_rst_n && $past(!i_rst_n)) |-> (!o_cell_ready && !o_beat_valid))
  else $error("pk_reo: handshake active during reset");

  a_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_beat_valid && !i_beat_ready) |=> (o_beat_valid && $stable(o_beat)))
  else $error("pk_reo: beat changed while stalled");

  a_window_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window_pending_r != '1)
  else $error("pk_reo: window drop count overflow");

  a_free_slots_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_free_slots <= (SLOT_W + 1)'(BUILD.reo_slots))
  else $error("pk_reo: free slot count above the buffer size");
`endif

endmodule
