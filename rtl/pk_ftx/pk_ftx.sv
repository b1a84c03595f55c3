// =============================================================================
// pk_ftx.sv : cell spraying, reachability and loopback transmit
// =============================================================================

module pk_ftx
  import pk_pkg::*;
#(
  parameter  build_t      BUILD   = BUILD_DEFAULT,
  localparam int unsigned LINKS   = BUILD.links,
  localparam int unsigned DEVICES = BUILD.devices
) (
  input logic      i_clk,
  input logic      i_rst_n,
  input regs_cfg_t i_cfg,

  // Table access
  input  logic     i_tbl_valid,
  input  tbl_req_t i_tbl_req,
  output tbl_rsp_t o_tbl_rsp,

  // Data cells from pk_seg, each with the pool that pk_buf reserved for it
  input  logic              i_cell_valid,
  output logic              o_cell_ready,
  input  cell_t             i_cell,
  input  logic [POOL_W-1:0] i_cell_pool,

  // Control cells from pk_ctl
  input  logic       i_ctrl_valid,
  output logic       o_ctrl_ready,
  input  ctrl_cell_t i_ctrl,

  // Fabric links
  output logic [LINKS-1:0][WORD_W-1:0] o_tx_data,
  output logic [LINKS-1:0]             o_tx_valid,
  input  logic [LINKS-1:0]             i_tx_ready,
  input  logic [LINKS-1:0]             i_link_up,

  // From pk_frx
  input link_credit_t [LINKS-1:0] i_link_credit,
  input logic                     i_reach_valid,
  input reach_upd_t               i_reach,
  input logic                     i_lb_data_return,
  input logic                     i_lb_ctrl_return,

  // Loopback to pk_frx
  output logic     o_lb_valid,
  output lb_cell_t o_lb_cell,

  // Routing state for pk_ctl and pk_ing_sched
  output logic [DEVICES-1:0][LINKS-1:0] o_usable_links,
  output logic [DEVICES-1:0]            o_dev_ready,

  // Cell pools of pk_buf
  output logic [MAX_POOLS-1:0][            1:0] o_pool_free,
  input  logic [MAX_POOLS-1:0]                  i_pool_open,
  input  logic [MAX_POOLS-1:0]                  i_pool_idle,
  input  logic [MAX_POOLS-1:0][POOL_ROOM_W-1:0] i_pool_room,
  output logic [  DEVICES-1:0][     POOL_W-1:0] o_dev_pool,
  output logic [MAX_POOLS-1:0]                  o_pool_live,

  output ftx_stats_t o_stats
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned GROUPS           = BUILD.groups;
  localparam bit          MESH             = BUILD.mesh != 0;
  localparam int unsigned DEV_IDX_W        = $clog2(DEVICES);
  localparam int unsigned LINK_IDX_W       = $clog2(LINKS);
  localparam int unsigned GROUP_IDX_W      = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned POOLS            = cell_pools(BUILD);
  localparam int unsigned SPRAY_CELLS      = group_pool_cells(BUILD);
  localparam int unsigned SIDE_CELLS       = LINK_POOL_CELLS;
  localparam int unsigned STORE_CELLS      = store_cells(BUILD);
  localparam int unsigned STORE_SLOT_W     = $clog2(STORE_CELLS);
  localparam int unsigned SPRAY_CNT_W      = $clog2(SPRAY_CELLS + 1);
  localparam int unsigned SIDE_CNT_W       = $clog2(SIDE_CELLS + 1);

  localparam logic [POOL_W-1:0]     LB_POOL   = POOL_W'(POOL_LOOPBACK);

  typedef logic [LINKS-1:0] link_mask_t;

  typedef link_mask_t [GROUPS-1:0] group_masks_t;

  // A stored cell as the queues see it
  typedef struct packed {
    logic [STORE_SLOT_W-1:0] slot;
    logic [DEV_IDX_W-1:0]    dev;
    logic [CELL_WORDS_W-1:0] words;
  } cell_ref_t;

  localparam int unsigned REF_W = $bits(cell_ref_t);

  // Input classification entry. A mesh cell for no peer has no slot.
  typedef struct packed {
    logic              lost;
    logic [POOL_W-1:0] pool;
    cell_ref_t         stored;
  } meta_t;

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

  // ---------------------------------------------------------------------------
  // Registered link status and configuration
  // ---------------------------------------------------------------------------

  // Link status and the configuration enter through one register, so that
  // no input port reaches the spray choice or the serializers. A link that
  // drops leaves the masks one cycle later.
  link_mask_t link_up_r;
  // verilator lint_off UNUSEDSIGNAL
  // Only the link, spray and device id fields are read
  regs_cfg_t  cfg_r;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_up_r <= '0;
    end else begin
      link_up_r <= i_link_up;
    end
  end

  always_ff @(posedge i_clk) begin
    cfg_r <= i_cfg;
  end

  // ---------------------------------------------------------------------------
  // Link transmitters
  // ---------------------------------------------------------------------------

  link_mask_t                                active;
  link_mask_t                                starved;
  link_mask_t                                stalled;
  link_mask_t                                start_ok;
  link_mask_t                                link_start;
  logic       [       LINKS-1:0][CELL_WORDS_W-1:0] link_words;
  link_mask_t                                word_valid;
  logic       [       LINKS-1:0][WORD_W-1:0] word_data;
  link_mask_t                                ctq_push;
  link_mask_t                                ctq_ready;
  link_mask_t                                side_valid;
  link_mask_t                                side_drain;
  link_mask_t                                link_cell_sent;
  link_mask_t                                link_discard;
  logic       [ CTRL_CELL_W-1:0]             ctq_cell;

  for (genvar l = 0; l < LINKS; l++) begin : g_link
    pk_ftx_link u_link (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_dev_id_nxt   (i_cfg.dev_id),
      .i_keepalive_nxt(i_cfg.keepalive),
      .i_data_credits (cfg_r.link_data_credits),
      .i_ctrl_credits (cfg_r.link_ctrl_credits),
      .i_link_up      (link_up_r[l]),
      .o_active       (active[l]),
      .o_starved      (starved[l]),
      .o_stalled      (stalled[l]),
      .o_start_ok     (start_ok[l]),
      .i_start        (link_start[l]),
      .i_start_words  (link_words[l]),
      .i_word_valid   (word_valid[l]),
      .i_word         (word_data[l]),
      .i_ctrl_valid   (ctq_push[l]),
      .o_ctrl_ready   (ctq_ready[l]),
      .i_ctrl         (ctq_cell),
      .i_side_empty   (!side_valid[l]),
      .o_side_pop     (side_drain[l]),
      .i_credit       (i_link_credit[l]),
      .o_tx_data      (o_tx_data[l]),
      .o_tx_valid     (o_tx_valid[l]),
      .i_tx_ready     (i_tx_ready[l]),
      .o_cell_sent    (link_cell_sent[l]),
      .o_discard      (link_discard[l])
    );
  end

  // ---------------------------------------------------------------------------
  // Reachability table
  // ---------------------------------------------------------------------------

  logic       [DEVICES-1:0][LINKS-1:0] reach;
  link_mask_t                          announcing_r;

  pk_ftx_reach #(
    .BUILD(BUILD)
  ) u_reach (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_reach_age  (cfg_r.reach_age),
    .i_link_up    (link_up_r),
    .i_reach_valid(i_reach_valid),
    .i_reach      (i_reach),
    .i_tbl_valid  (i_tbl_valid),
    .i_tbl_req    (i_tbl_req),
    .o_tbl_rsp    (o_tbl_rsp),
    .o_reach      (reach),
    .o_announcing (announcing_r)
  );

  // Links of each device that can take cells now, and links that announce
  // any device at all. The announcing set is one cycle late because it only
  // steers the queue choice, while the up state stays immediate.
  logic       [DEVICES-1:0][LINKS-1:0] dev_links;
  logic       [DEVICES-1:0][LINKS-1:0] route;
  link_mask_t                          live;

  assign live = MESH ? active : (announcing_r & active);

  always_comb begin
    for (int unsigned d = 0; d < DEVICES; d++) begin
      if (MESH) begin
        dev_links[d] = '0;
        for (int unsigned g = 0; g < GROUPS; g++) begin
          if (cfg_r.mesh_peer[g] == DEV_W'(d)) begin
            dev_links[d] = dev_links[d] | GROUP_LINKS[g];
          end
        end
      end else begin
        dev_links[d] = reach[d];
      end
      route[d] = dev_links[d] & active;
    end
  end

  // ---------------------------------------------------------------------------
  // Cell store and slot allocation
  // ---------------------------------------------------------------------------

  logic      [ STORE_CELLS-1:0] avail_r;
  logic      [ STORE_CELLS-1:0] avail_nxt;
  logic      [ STORE_CELLS-1:0] freed;
  logic                         next_valid_r;
  logic                         next_valid_nxt;
  logic      [STORE_SLOT_W-1:0] next_slot_r;
  logic                         next_load;
  logic                         spare_valid_r;
  logic                         spare_valid_nxt;
  logic      [STORE_SLOT_W-1:0] spare_slot_r;
  logic                         refill;
  logic                         first_found;
  logic      [STORE_SLOT_W-1:0] first_free;
  logic                         store_write;
  logic                         start_valid;
  // verilator lint_off UNUSEDSIGNAL
  // The link is chosen, so the device is not needed any more
  cell_ref_t                    start_ref;
  // verilator lint_on UNUSEDSIGNAL
  logic      [  LINK_IDX_W-1:0] start_link;
  logic                         transfer_done;
  logic      [STORE_SLOT_W-1:0] transfer_slot;
  logic      [      POOL_W-1:0] transfer_pool;
  logic      [      POOL_W-1:0] start_pool;

  pk_ftx_store #(
    .LINKS(LINKS),
    .CELLS(STORE_CELLS)
  ) u_store (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_wr_en      (store_write),
    .i_wr_slot    (next_slot_r),
    .i_wr_data    (i_cell.data),
    .i_start_valid(start_valid),
    .i_start_slot (start_ref.slot),
    .i_start_words(start_ref.words),
    .i_start_link (start_link),
    .i_start_pool (start_pool),
    .o_free_valid (transfer_done),
    .o_free_slot  (transfer_slot),
    .o_free_pool  (transfer_pool),
    .o_word_valid (word_valid),
    .o_word       (word_data)
  );

  // verilator lint_off UNUSEDSIGNAL
  // Combinational instance, valid follows the input
  logic first_valid;
  // verilator lint_on UNUSEDSIGNAL

  pk_find_next #(
    .N       (STORE_CELLS),
    .PIPELINE(0)
  ) u_first_free (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(1'b1),
    .i_vec  (avail_r),
    .i_start('0),
    .o_valid(first_valid),
    .o_found(first_found),
    .o_index(first_free)
  );

  // Two free slots, the next and a spare, are held out of the free map ahead
  // of the cells that will use them. The map gives up its first free slot
  // whenever the spare is empty, so neither the store write nor the map clear
  // waits for the input handshake. Without a spare the next slot loads
  // straight from the map, so a released slot reaches the input as early as
  // with a single prefetched slot.
  assign refill    = !spare_valid_r;
  assign next_load = store_write || !next_valid_r;

  always_comb begin
    next_valid_nxt  = next_valid_r;
    spare_valid_nxt = spare_valid_r;
    if (spare_valid_r) begin
      spare_valid_nxt = !store_write;
    end else if (next_load) begin
      next_valid_nxt = first_found;
    end else begin
      spare_valid_nxt = first_found;
    end
  end

  // The free map clears the first free slot through a one-hot mask formed
  // per group of 16 slots and across the groups, so that it does not wait
  // for the index and its decode
  localparam int unsigned SLOT_GROUP  = 16;
  localparam int unsigned SLOT_GROUPS = STORE_CELLS / SLOT_GROUP;

  logic [SLOT_GROUPS-1:0] slot_group_any;
  logic [SLOT_GROUPS-1:0] slot_group_first;
  logic [STORE_CELLS-1:0] first_mask;

  always_comb begin
    for (int unsigned g = 0; g < SLOT_GROUPS; g++) begin
      slot_group_any[g] = avail_r[g*SLOT_GROUP+:SLOT_GROUP] != '0;
    end
    slot_group_first = slot_group_any & (~slot_group_any + 1'b1);
    for (int unsigned g = 0; g < SLOT_GROUPS; g++) begin
      logic [SLOT_GROUP-1:0] group_avail;
      group_avail = avail_r[g*SLOT_GROUP+:SLOT_GROUP];
      first_mask[g*SLOT_GROUP+:SLOT_GROUP] = (group_avail & (~group_avail + 1'b1)) & {SLOT_GROUP{slot_group_first[g]}};
    end
    avail_nxt = (refill ? avail_r & ~first_mask : avail_r) | freed;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      avail_r       <= '1;
      next_valid_r  <= 1'b0;
      spare_valid_r <= 1'b0;
    end else begin
      avail_r       <= avail_nxt;
      next_valid_r  <= next_valid_nxt;
      spare_valid_r <= spare_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (next_load) begin
      next_slot_r <= spare_valid_r ? spare_slot_r : first_free;
    end
    if (refill) begin
      spare_slot_r <= first_free;
    end
  end

  // ---------------------------------------------------------------------------
  // Input
  // ---------------------------------------------------------------------------

  // pk_buf reserved a place in the cell's pool before it popped the packet,
  // so the cell never waits for a queue of its own destination. A cell of
  // the loopback pool goes to the loopback queue, any other to the store.
  logic  in_ready_r;
  logic  in_take;
  logic  in_to_lb;
  logic  in_peer;
  logic  in_lost;
  logic  meta_push;
  logic  meta_ready_nxt;
  logic  lb_push;
  meta_t in_meta;

  assign o_cell_ready = in_ready_r;

  assign in_take      = i_cell_valid && in_ready_r;
  assign in_to_lb     = i_cell_pool == LB_POOL;

  always_comb begin
    in_peer = 1'b0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      in_peer = in_peer || cfg_r.mesh_peer[g] == i_cell.dst_dev;
    end
  end

  assign in_lost     = MESH && !in_peer;
  assign store_write = in_take && !in_to_lb && !in_lost;
  assign meta_push   = in_take && !in_to_lb;
  assign lb_push     = in_take && in_to_lb;

  always_comb begin
    in_meta              = '0;
    in_meta.lost         = in_lost;
    in_meta.pool         = i_cell_pool;
    in_meta.stored.slot  = next_slot_r;
    in_meta.stored.dev   = i_cell.dst_dev[DEV_IDX_W-1:0];
    in_meta.stored.words = i_cell.words;
  end

  // The input is ready when a classification entry is sure to be free. The
  // pools hold no more cells than the store has slots, and a released slot
  // is back in the allocator before its unit can bring a new cell, so the
  // slot is not waited for (a_slot_ready checks it).
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_ready_r <= 1'b0;
    end else begin
      in_ready_r <= meta_ready_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Classification
  // ---------------------------------------------------------------------------

  localparam int unsigned META_ENTRIES = 2;

  logic                                    meta_valid;
  logic                                    meta_pop;
  meta_t                                   meta_head;
  logic       [$clog2(META_ENTRIES+1)-1:0] meta_count;
  logic       [$clog2(META_ENTRIES+1)-1:0] meta_count_nxt;
  logic                                    meta_to_group;
  logic       [           GROUP_IDX_W-1:0] meta_group;
  logic       [            LINK_IDX_W-1:0] meta_link;
  logic                                    meta_discard;

  // verilator lint_off UNUSEDSIGNAL
  // The ready flop above bounds the FIFO
  logic                                    meta_fifo_ready;
  // verilator lint_on UNUSEDSIGNAL

  pk_fifo #(
    .WIDTH($bits(meta_t)),
    .DEPTH(META_ENTRIES)
  ) u_meta (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(meta_push),
    .o_ready(meta_fifo_ready),
    .i_data (in_meta),
    .o_valid(meta_valid),
    .i_ready(meta_pop),
    .o_data (meta_head),
    .o_count(meta_count)
  );

  assign meta_count_nxt = meta_count + ($bits(meta_count))'(meta_push) - ($bits(meta_count))'(meta_pop);
  assign meta_ready_nxt = meta_count_nxt < ($bits(meta_count))'(META_ENTRIES);

  // The pool names the queue: a group pool its group queue, a link pool
  // that link's side queue
  always_comb begin
    meta_to_group = 1'b0;
    meta_group    = '0;
    meta_link     = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      if (meta_head.pool == group_pool(g)) begin
        meta_to_group = 1'b1;
        meta_group    = GROUP_IDX_W'(g);
      end
    end
    for (int unsigned l = 0; l < LINKS; l++) begin
      if (meta_head.pool == link_pool(BUILD, l)) begin
        meta_link = LINK_IDX_W'(l);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Spray group queues
  // ---------------------------------------------------------------------------

  logic      [GROUPS-1:0]                  gq_push;
  logic      [GROUPS-1:0]                  gq_ready;
  logic      [GROUPS-1:0]                  gq_valid;
  logic      [GROUPS-1:0]                  gq_pop;
  cell_ref_t [GROUPS-1:0]                  gq_head;
  link_mask_t [GROUPS-1:0]                 gq_links;

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic                   fifo_valid;
    logic                   fifo_pop;
    cell_ref_t              fifo_head;
    // verilator lint_off UNUSEDSIGNAL
    // The pool bounds the queue
    logic [SPRAY_CNT_W-1:0] fifo_count;
    // verilator lint_on UNUSEDSIGNAL

    pk_fifo_ram #(
      .WIDTH       (REF_W),
      .DEPTH       (SPRAY_CELLS),
      .FORCE_MACROS(1'b1),
      .HOLD_OUTPUT (1'b0)
    ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(gq_push[g]),
      .o_ready(gq_ready[g]),
      .i_data (meta_head.stored),
      .o_valid(fifo_valid),
      .i_ready(fifo_pop),
      .o_data (fifo_head),
      .o_count(fifo_count)
    );

    pk_ftx_head #(
      .WIDTH  (REF_W),
      .KEYS   (DEVICES),
      .KEY_LSB(CELL_WORDS_W),
      .MASK_W (LINKS)
    ) u_head (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_table(dev_links),
      .i_valid(fifo_valid),
      .o_ready(fifo_pop),
      .i_data (fifo_head),
      .o_valid(gq_valid[g]),
      .i_pop  (gq_pop[g]),
      .o_data (gq_head[g]),
      .o_mask (gq_links[g])
    );
  end

  // ---------------------------------------------------------------------------
  // Side queues, one per link
  // ---------------------------------------------------------------------------

  link_mask_t                             side_push;
  link_mask_t                             side_ready;
  link_mask_t                             side_pop;
  link_mask_t                             side_start;
  cell_ref_t  [LINKS-1:0]                 side_head;
  link_mask_t                             side_reach;
  logic       [LINKS-1:0][SIDE_CNT_W-1:0] side_count;

  if (!MESH) begin : g_side
    for (genvar l = 0; l < LINKS; l++) begin : g_queue
      logic [DEVICES-1:0]    reach_column;
      logic                  fifo_valid;
      logic                  fifo_pop;
      cell_ref_t             fifo_head;
      logic [SIDE_CNT_W-1:0] fifo_count;

      pk_fifo_ram #(
        .WIDTH       (REF_W),
        .DEPTH       (SIDE_CELLS),
        .FORCE_MACROS(1'b1),
        .HOLD_OUTPUT (1'b0)
      ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(side_push[l]),
        .o_ready(side_ready[l]),
        .i_data (meta_head.stored),
        .o_valid(fifo_valid),
        .i_ready(fifo_pop),
        .o_data (fifo_head),
        .o_count(fifo_count)
      );

      pk_ftx_head #(
        .WIDTH  (REF_W),
        .KEYS   (DEVICES),
        .KEY_LSB(CELL_WORDS_W),
        .MASK_W (1)
      ) u_head (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_table(reach_column),
        .i_valid(fifo_valid),
        .o_ready(fifo_pop),
        .i_data (fifo_head),
        .o_valid(side_valid[l]),
        .i_pop  (side_pop[l]),
        .o_data (side_head[l]),
        .o_mask (side_reach[l])
      );

      for (genvar d = 0; d < DEVICES; d++) begin : g_column
        assign reach_column[d] = reach[d][l];
      end

      assign side_count[l] = fifo_count + SIDE_CNT_W'(side_valid[l]);
    end
  end else begin : g_no_side
    assign side_ready = '0;
    assign side_valid = '0;
    assign side_reach = '0;
    assign side_count = '0;
    for (genvar l = 0; l < LINKS; l++) begin : g_head
      assign side_head[l] = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Classification dispatch
  // ---------------------------------------------------------------------------

  // The head always leaves in its cycle: its queue has room for every cell
  // of its pool, and a mesh cell for no peer takes the first discard
  always_comb begin
    gq_push   = '0;
    side_push = '0;
    meta_pop  = 1'b0;
    if (meta_valid) begin
      if (meta_head.lost) begin
        meta_pop = meta_discard;
      end else if (meta_to_group) begin
        gq_push[meta_group] = 1'b1;
        meta_pop            = 1'b1;
      end else begin
        side_push[meta_link] = 1'b1;
        meta_pop             = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Transfer starts
  // ---------------------------------------------------------------------------

  // One cell leaves the queues for a link per cycle, which matches the input
  // rate and keeps the store's lane reads apart. The link is chosen round-
  // robin among those that can start a transfer and have a waiting cell.
  link_mask_t [     GROUPS-1:0] group_route;
  logic       [     GROUPS-1:0] no_route;
  // A group cell whose device some live links no longer reach is dropped
  // like one with no route, because it would wait at the head for those
  // links while the cells behind it are held
  logic       [     GROUPS-1:0] group_partial;
  logic                         group_blocked;
  link_mask_t                   group_reach;
  link_mask_t                   group_want;
  link_mask_t                   side_want;
  link_mask_t                   side_stale;
  link_mask_t                   side_turn_r;
  link_mask_t                   start_cand;
  link_mask_t                   start_cand_side;
  link_mask_t                   start_after_r;
  link_mask_t                   start_late;
  link_mask_t                   start_late_side;
  link_mask_t                   start_grant_all;
  link_mask_t                   start_grant_side;
  link_mask_t                   start_grant;
  link_mask_t                   start_seen;
  logic                         start_found;
  logic       [ LINK_IDX_W-1:0] start_pick;
  link_mask_t                   side_sel;
  logic       [     GROUPS-1:0] group_start;
  cell_ref_t  [      LINKS-1:0] link_ref;

  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      group_route[g]   = gq_valid[g] ? (gq_links[g] & active & GROUP_LINKS[g]) : '0;
      group_partial[g] = !MESH && gq_valid[g] && group_route[g] != '0 && group_route[g] != live;
      no_route[g]      = gq_valid[g] && group_route[g] == '0;
    end
    for (int unsigned l = 0; l < LINKS; l++) begin
      group_reach[l] = group_route[link_group(BUILD, l)][l];
      group_want[l]  = group_reach[l] && !group_partial[link_group(BUILD, l)];
      side_stale[l]  = !MESH && side_valid[l] && active[l] && !side_reach[l];
      side_want[l]   = side_valid[l] && !side_stale[l];
    end
  end

  // Round robin as a one-hot grant: the first candidate after the last
  // start, else the first one. Each link selects its own head, so nothing
  // waits for an index of the grant.
  //
  // The partial check of the fabric group arrives last, so the grant is
  // formed both with the group head and with the side queues alone, and the
  // check selects one of them. The mesh build has no partial heads.
  assign group_blocked   = !MESH && group_partial[0];
  assign start_cand      = start_ok & (group_reach | side_want);
  assign start_cand_side = start_ok & side_want;
  assign start_late      = start_cand & start_after_r;
  assign start_late_side = start_cand_side & start_after_r;

  assign start_grant_all  = (start_late != '0) ? (start_late & (~start_late + 1'b1)) : (start_cand & (~start_cand + 1'b1));
  assign start_grant_side = (start_late_side != '0) ? (start_late_side & (~start_late_side + 1'b1))
                                                    : (start_cand_side & (~start_cand_side + 1'b1));
  assign start_grant      = group_blocked ? start_grant_side : start_grant_all;
  assign start_found      = group_blocked ? start_cand_side != '0 : start_cand != '0;

  always_comb begin
    start_pick = '0;
    start_seen = '0;
    for (int unsigned l = 0; l < LINKS; l++) begin
      if (start_grant[l]) begin
        start_pick = start_pick | LINK_IDX_W'(l);
      end
      if (l > 0) begin
        start_seen[l] = start_seen[l-1] || start_grant[l-1];
      end
    end
  end

  // A link that both its side queue and the group queue want alternates
  // between them
  always_comb begin
    for (int unsigned l = 0; l < LINKS; l++) begin
      side_sel[l]   = side_want[l] && (side_turn_r[l] || !group_want[l]);
      link_ref[l]   = side_sel[l] ? side_head[l] : gq_head[link_group(BUILD, l)];
      link_words[l] = link_ref[l].words;
    end
  end

  always_comb begin
    start_ref   = '0;
    start_pool  = '0;
    group_start = '0;
    for (int unsigned l = 0; l < LINKS; l++) begin
      if (start_grant[l]) begin
        start_ref  = start_ref | link_ref[l];
        start_pool = start_pool | (side_sel[l] ? link_pool(BUILD, l) : group_pool(link_group(BUILD, l)));
        if (!side_sel[l]) begin
          group_start[link_group(BUILD, l)] = 1'b1;
        end
      end
    end
  end

  assign start_valid = start_found;
  assign start_link  = start_pick;
  assign link_start  = start_grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_after_r <= '0;
      side_turn_r   <= '0;
    end else if (start_found) begin
      start_after_r <= start_seen;
      for (int unsigned l = 0; l < LINKS; l++) begin
        if (start_grant[l] && side_sel[l]) begin
          side_turn_r[l] <= 1'b0;
        end else if (start_grant[l] && side_want[l]) begin
          side_turn_r[l] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Discards and slot release
  // ---------------------------------------------------------------------------

  // One discard per cycle: a mesh cell for no peer first, so that the input
  // never waits, then group heads, then side heads
  localparam int unsigned DISCARDS = GROUPS + LINKS + 1;

  logic       [DISCARDS-1:0] discard_req;
  logic       [DISCARDS-1:0] discard_grant;
  link_mask_t                side_discard;
  logic       [  GROUPS-1:0] group_discard;

  assign discard_req   = {side_stale, no_route | group_partial, meta_valid && meta_head.lost};
  assign discard_grant = discard_req & (~discard_req + 1'b1);
  assign meta_discard  = discard_grant[0];
  assign group_discard = discard_grant[1+:GROUPS];
  assign side_discard  = discard_grant[1+GROUPS+:LINKS];

  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      gq_pop[g] = group_discard[g] || group_start[g];
    end
    for (int unsigned l = 0; l < LINKS; l++) begin
      side_start[l] = start_grant[l] && side_sel[l];
      side_pop[l]   = side_discard[l] || side_drain[l] || side_start[l];
    end
  end

  // Slots come back after a transfer has read its last lane, or at once for
  // a discarded cell
  always_comb begin
    freed = '0;
    if (transfer_done) begin
      freed[transfer_slot] = 1'b1;
    end
    for (int unsigned g = 0; g < GROUPS; g++) begin
      if (group_discard[g]) begin
        freed[gq_head[g].slot] = 1'b1;
      end
    end
    for (int unsigned l = 0; l < LINKS; l++) begin
      if (!MESH && (side_discard[l] || side_drain[l])) begin
        freed[side_head[l].slot] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Control input and loopback
  // ---------------------------------------------------------------------------

  logic lb_free;

  pk_ftx_lb #(
    .LINKS(LINKS)
  ) u_lb (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_ctrl_valid    (i_ctrl_valid),
    .o_ctrl_ready    (o_ctrl_ready),
    .i_ctrl          (i_ctrl),
    .o_ctq_push      (ctq_push),
    .i_ctq_ready     (ctq_ready),
    .o_ctq_cell      (ctq_cell),
    .i_data_push     (lb_push),
    .i_data          (i_cell.data),
    .i_data_words    (i_cell.words),
    .o_data_free     (lb_free),
    .i_lb_data_return(i_lb_data_return),
    .i_lb_ctrl_return(i_lb_ctrl_return),
    .o_lb_valid      (o_lb_valid),
    .o_lb_cell       (o_lb_cell)
  );

  // ---------------------------------------------------------------------------
  // Pool returns
  // ---------------------------------------------------------------------------

  // One unit goes back to pk_buf for every cell that leaves its queue and
  // releases its slot. A pool takes at most two in one cycle: a transfer
  // end and one discard or link drain.
  logic [MAX_POOLS-1:0][1:0] pool_free_r;
  logic [MAX_POOLS-1:0][1:0] pool_free_nxt;

  always_comb begin
    pool_free_nxt = '0;
    if (transfer_done) begin
      pool_free_nxt[transfer_pool] = pool_free_nxt[transfer_pool] + 2'd1;
    end
    if (meta_discard) begin
      pool_free_nxt[meta_head.pool] = pool_free_nxt[meta_head.pool] + 2'd1;
    end
    for (int unsigned g = 0; g < GROUPS; g++) begin
      if (group_discard[g]) begin
        pool_free_nxt[group_pool(g)] = pool_free_nxt[group_pool(g)] + 2'd1;
      end
    end
    for (int unsigned l = 0; l < LINKS; l++) begin
      if (!MESH && (side_discard[l] || side_drain[l])) begin
        pool_free_nxt[link_pool(BUILD, l)] = pool_free_nxt[link_pool(BUILD, l)] + 2'd1;
      end
    end
    if (lb_free) begin
      pool_free_nxt[LB_POOL] = pool_free_nxt[LB_POOL] + 2'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pool_free_r <= '0;
    end else begin
      pool_free_r <= pool_free_nxt;
    end
  end

  assign o_pool_free = pool_free_r;

  // ---------------------------------------------------------------------------
  // Usable links, pools and device ready bits
  // ---------------------------------------------------------------------------

  logic [DEVICES-1:0][LINKS-1:0] usable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      usable_r <= '0;
    end else begin
      usable_r <= route;
    end
  end

  assign o_usable_links = usable_r;

  pk_ftx_pool #(
    .BUILD(BUILD)
  ) u_pool (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_dev_id    (cfg_r.dev_id),
    .i_dev_links (dev_links),
    .i_active    (active),
    .i_starved   (starved),
    .i_stalled   (stalled),
    .i_live      (live),
    .i_side_count(side_count),
    .i_side_pop  (side_pop),
    .i_side_start(side_start),
    .i_pool_open (i_pool_open),
    .i_pool_idle (i_pool_idle),
    .i_pool_room (i_pool_room),
    .o_dev_pool  (o_dev_pool),
    .o_pool_live (o_pool_live),
    .o_dev_ready (o_dev_ready)
  );

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------

  ftx_stats_t stats_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stats_r <= '0;
    end else begin
      stats_r                  <= '0;
      stats_r.no_route_discard <= discard_req != '0;
      for (int unsigned l = 0; l < LINKS; l++) begin
        stats_r.cell_sent[l]         <= link_cell_sent[l];
        stats_r.link_down_discard[l] <= link_discard[l];
      end
    end
  end

  assign o_stats = stats_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_cell_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cell_valid && !o_cell_ready |=> i_cell_valid && $stable(
    i_cell
  ))
  else $error("pk_ftx: cell changed while stalled");

  a_cell_device :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cell_valid |-> 32'(i_cell.dst_dev) < DEVICES)
  else $error("pk_ftx: destination device beyond the build");

  a_cell_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cell_valid |-> i_cell.words == i_cell.data[8+:CELL_WORDS_W])
  else $error("pk_ftx: cell length differs from its header");

  a_slot_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) store_write |-> next_valid_r && avail_r[next_slot_r] == 1'b0)
  else $error("pk_ftx: cell written without a free slot");

  a_spare_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   spare_valid_r |-> next_valid_r && avail_r[spare_slot_r] == 1'b0 && spare_slot_r != next_slot_r)
  else $error("pk_ftx: spare slot not held apart");

  a_first_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   first_mask == (first_found ? STORE_CELLS'(1) << first_free : '0))
  else $error("pk_ftx: free map mask differs from the first free slot");

  a_free_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (freed & avail_r) == '0)
  else $error("pk_ftx: slot released twice");

  a_meta_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) meta_push |-> meta_fifo_ready)
  else $error("pk_ftx: classification entry without room");

  a_cell_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cell_valid |-> 32'(i_cell_pool) < POOLS)
  else $error("pk_ftx: cell for a pool beyond the build");

  a_group_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (gq_push & ~gq_ready) == '0)
  else $error("pk_ftx: group queue full, more cells than its pool");

  a_side_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (side_push & ~side_ready) == '0)
  else $error("pk_ftx: side queue full, more cells than its pool");

  a_meta_moves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) meta_valid |-> meta_pop)
  else $error("pk_ftx: classification head waited");

  a_start_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (link_start & ~start_ok) == '0)
  else $error("pk_ftx: transfer to a link that cannot take it");
`endif

endmodule
