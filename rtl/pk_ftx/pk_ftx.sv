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
  // verilator lint_off UNUSEDSIGNAL
  // Only the link, spray and device id fields are read
  input regs_cfg_t i_cfg,
  // verilator lint_on UNUSEDSIGNAL

  // Table access
  input  logic     i_tbl_valid,
  input  tbl_req_t i_tbl_req,
  output tbl_rsp_t o_tbl_rsp,

  // Data cells from pk_seg
  input  logic  i_cell_valid,
  output logic  o_cell_ready,
  input  cell_t i_cell,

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
  localparam int unsigned CELL_Q_W         = $bits(cell_t);
  localparam int unsigned SPRAY_CELLS      = 64;
  localparam int unsigned SIDE_CELLS       = 32;
  localparam int unsigned SIDE_READY_CELLS = 8;
  localparam int unsigned LB_CELLS         = 8;
  localparam int unsigned LB_READY_CELLS   = 4;
  localparam int unsigned LB_CTRL_CELLS    = 2;
  localparam int unsigned SPRAY_CNT_W      = $clog2(SPRAY_CELLS + 1);
  localparam int unsigned SIDE_CNT_W       = $clog2(SIDE_CELLS + 1);
  localparam int unsigned LB_CNT_W         = $clog2(LB_CELLS + 1);
  localparam int unsigned LB_DATA_W        = $clog2(FRX_DATA_CELLS + 1);
  localparam int unsigned LB_CTRL_W        = $clog2(FRX_CTRL_CELLS + 1);

  localparam logic [LINK_IDX_W-1:0] LAST_LINK = LINK_IDX_W'(LINKS - 1);

  typedef logic [LINKS-1:0] link_mask_t;

  typedef link_mask_t [GROUPS-1:0] group_masks_t;

  // Links of each spray group
  function automatic group_masks_t make_group_links();
    group_masks_t masks;
    masks = '0;
    for (int unsigned l = 0; l < LINKS; l++) begin
      masks[MESH?l/MESH_LINKS_PER_PEER : 0][l] = 1'b1;
    end
    return masks;
  endfunction

  localparam group_masks_t GROUP_LINKS = make_group_links();

  // ---------------------------------------------------------------------------
  // Link transmitters
  // ---------------------------------------------------------------------------

  link_mask_t             active;
  link_mask_t             link_ok;
  link_mask_t             txq_push;
  cell_t      [LINKS-1:0] txq_cell;
  link_mask_t             ctq_push;
  link_mask_t             ctq_ready;
  link_mask_t             side_valid;
  link_mask_t             side_drain;
  link_mask_t             link_cell_sent;
  link_mask_t             link_discard;
  // verilator lint_off UNUSEDSIGNAL
  // pk_ctl has chosen the link, so the destination is not needed
  ctrl_cell_t             ctrl_head;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar l = 0; l < LINKS; l++) begin : g_link
    pk_ftx_link u_link (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_dev_id      (i_cfg.dev_id),
      .i_keepalive   (i_cfg.keepalive),
      .i_data_credits(i_cfg.link_data_credits),
      .i_ctrl_credits(i_cfg.link_ctrl_credits),
      .i_link_up     (i_link_up[l]),
      .o_active      (active[l]),
      .o_data_ok     (link_ok[l]),
      .i_data_valid  (txq_push[l]),
      .i_data        (txq_cell[l]),
      .i_ctrl_valid  (ctq_push[l]),
      .o_ctrl_ready  (ctq_ready[l]),
      .i_ctrl        (ctrl_head.data),
      .i_side_empty  (!side_valid[l]),
      .o_side_pop    (side_drain[l]),
      .i_credit      (i_link_credit[l]),
      .o_tx_data     (o_tx_data[l]),
      .o_tx_valid    (o_tx_valid[l]),
      .i_tx_ready    (i_tx_ready[l]),
      .o_cell_sent   (link_cell_sent[l]),
      .o_discard     (link_discard[l])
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
    .i_reach_age  (i_cfg.reach_age),
    .i_link_up    (i_link_up),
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
  logic       [DEVICES-1:0][LINKS-1:0] route;
  link_mask_t                          live;

  assign live = MESH ? active : (announcing_r & active);

  always_comb begin
    for (int unsigned d = 0; d < DEVICES; d++) begin
      if (MESH) begin
        route[d] = '0;
        for (int unsigned g = 0; g < GROUPS; g++) begin
          if (i_cfg.mesh_peer[g] == DEV_W'(d)) begin
            route[d] = route[d] | GROUP_LINKS[g];
          end
        end
        route[d] = route[d] & active;
      end else begin
        route[d] = reach[d] & active;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Input classification
  // ---------------------------------------------------------------------------

  logic                           in_ready;
  logic                           in_valid;
  cell_t                          in_head;
  logic                           in_pop;
  logic       [    DEV_IDX_W-1:0] in_dev;
  logic                           in_own;
  link_mask_t                     in_route;
  logic       [       GROUPS-1:0] in_group_hit;
  logic       [  GROUP_IDX_W-1:0] in_group;
  logic                           in_shared;
  logic                           in_no_route;

  // verilator lint_off UNUSEDSIGNAL
  // Occupancy is not needed for an input skid
  logic       [$clog2(2 + 1)-1:0] in_count;
  // verilator lint_on UNUSEDSIGNAL

  pk_fifo #(
    .WIDTH(CELL_Q_W),
    .DEPTH(2)
  ) u_in (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_cell_valid),
    .o_ready(in_ready),
    .i_data (i_cell),
    .o_valid(in_valid),
    .i_ready(in_pop),
    .o_data (in_head),
    .o_count(in_count)
  );

  assign o_cell_ready = i_rst_n && in_ready;

  assign in_dev       = in_head.dst_dev[DEV_IDX_W-1:0];
  assign in_own       = in_head.dst_dev == i_cfg.dev_id;
  assign in_route     = route[in_dev];

  always_comb begin
    in_group = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      in_group_hit[g] = !MESH || i_cfg.mesh_peer[g] == in_head.dst_dev;
      if (in_group_hit[g]) begin
        in_group = GROUP_IDX_W'(g);
      end
    end
  end

  // A device that every announcing link reaches shares the group queue.
  // One that lacks some links queues on one of its own links instead, so
  // that its cells never block the group queue.
  assign in_shared   = MESH || in_route == '0 || in_route == live;
  assign in_no_route = MESH && in_group_hit == '0;

  // ---------------------------------------------------------------------------
  // Spray group queues
  // ---------------------------------------------------------------------------

  logic  [GROUPS-1:0]                  gq_push;
  logic  [GROUPS-1:0]                  gq_ready;
  logic  [GROUPS-1:0]                  gq_valid;
  logic  [GROUPS-1:0]                  gq_pop;
  cell_t [GROUPS-1:0]                  gq_head;
  logic  [GROUPS-1:0][SPRAY_CNT_W-1:0] gq_count;

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    pk_fifo_ram #(
      .WIDTH(CELL_Q_W),
      .DEPTH(SPRAY_CELLS)
    ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(gq_push[g]),
      .o_ready(gq_ready[g]),
      .i_data (in_head),
      .o_valid(gq_valid[g]),
      .i_ready(gq_pop[g]),
      .o_data (gq_head[g]),
      .o_count(gq_count[g])
    );
  end

  // ---------------------------------------------------------------------------
  // Side queues, one per link
  // ---------------------------------------------------------------------------

  link_mask_t                  side_push;
  link_mask_t                  side_ready;
  // verilator lint_off UNUSEDSIGNAL
  // The mesh build has no side queues to pop
  link_mask_t                  side_pop;
  // verilator lint_on UNUSEDSIGNAL
  link_mask_t                  side_take;
  cell_t      [     LINKS-1:0] side_head;
  link_mask_t                  side_low;
  link_mask_t                  side_turn_r;
  logic       [LINK_IDX_W-1:0] side_ptr_r;
  link_mask_t                  side_cand;
  link_mask_t                  side_vec;
  logic                        side_found;
  logic       [LINK_IDX_W-1:0] side_pick;

  if (!MESH) begin : g_side
    for (genvar l = 0; l < LINKS; l++) begin : g_queue
      logic [SIDE_CNT_W-1:0] count;

      pk_fifo_ram #(
        .WIDTH(CELL_Q_W),
        .DEPTH(SIDE_CELLS)
      ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(side_push[l]),
        .o_ready(side_ready[l]),
        .i_data (in_head),
        .o_valid(side_valid[l]),
        .i_ready(side_pop[l]),
        .o_data (side_head[l]),
        .o_count(count)
      );

      assign side_low[l] = count <= SIDE_CNT_W'(SIDE_READY_CELLS);
    end
  end else begin : g_no_side
    assign side_ready = '0;
    assign side_valid = '0;
    assign side_low   = '0;
    for (genvar l = 0; l < LINKS; l++) begin : g_head
      assign side_head[l] = '0;
    end
  end

  // Queues below the ready threshold are preferred
  assign side_cand = in_route & side_ready;
  assign side_vec  = ((side_cand & side_low) != '0) ? (side_cand & side_low) : side_cand;

  // verilator lint_off UNUSEDSIGNAL
  // Combinational instance, valid follows the input
  logic side_pick_valid;
  // verilator lint_on UNUSEDSIGNAL

  pk_find_next #(
    .N       (LINKS),
    .PIPELINE(0)
  ) u_side_pick (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(1'b1),
    .i_vec  (side_vec),
    .i_start(side_ptr_r),
    .o_valid(side_pick_valid),
    .o_found(side_found),
    .o_index(side_pick)
  );

  // ---------------------------------------------------------------------------
  // Loopback queues
  // ---------------------------------------------------------------------------

  logic                    lb_push;
  logic                    lb_ready;
  logic                    lb_valid;
  logic                    lb_pop;
  // verilator lint_off UNUSEDSIGNAL
  // Loopback cells all go to the own device
  cell_t                   lb_head;
  // verilator lint_on UNUSEDSIGNAL
  logic  [   LB_CNT_W-1:0] lb_count;
  logic                    lb_ctrl_push;
  logic                    lb_ctrl_ready;
  logic                    lb_ctrl_valid;
  logic                    lb_ctrl_pop;
  logic  [CTRL_CELL_W-1:0] lb_ctrl_head;

  pk_fifo #(
    .WIDTH(CELL_Q_W),
    .DEPTH(LB_CELLS)
  ) u_lb_queue (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(lb_push),
    .o_ready(lb_ready),
    .i_data (in_head),
    .o_valid(lb_valid),
    .i_ready(lb_pop),
    .o_data (lb_head),
    .o_count(lb_count)
  );

  // verilator lint_off UNUSEDSIGNAL
  // Occupancy is not needed, the ready output bounds the queue
  logic [$clog2(LB_CTRL_CELLS + 1)-1:0] lb_ctrl_queue_count;
  // verilator lint_on UNUSEDSIGNAL

  pk_fifo #(
    .WIDTH(CTRL_CELL_W),
    .DEPTH(LB_CTRL_CELLS)
  ) u_lb_ctrl_queue (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(lb_ctrl_push),
    .o_ready(lb_ctrl_ready),
    .i_data (ctrl_head.data),
    .o_valid(lb_ctrl_valid),
    .i_ready(lb_ctrl_pop),
    .o_data (lb_ctrl_head),
    .o_count(lb_ctrl_queue_count)
  );

  // ---------------------------------------------------------------------------
  // Input dispatch
  // ---------------------------------------------------------------------------

  logic in_discard;

  always_comb begin
    gq_push   = '0;
    side_push = '0;
    lb_push   = 1'b0;
    in_pop    = 1'b0;
    if (in_valid) begin
      if (in_own) begin
        lb_push = lb_ready;
        in_pop  = lb_ready;
      end else if (in_no_route) begin
        in_pop = in_discard;
      end else if (in_shared) begin
        gq_push[in_group] = gq_ready[in_group];
        in_pop            = gq_ready[in_group];
      end else if (side_found) begin
        side_push[side_pick] = 1'b1;
        in_pop               = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_ptr_r <= '0;
    end else if (side_push != '0) begin
      side_ptr_r <= (side_pick == LAST_LINK) ? '0 : side_pick + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Spraying
  // ---------------------------------------------------------------------------

  link_mask_t                              side_claim;
  link_mask_t                              side_stale;
  link_mask_t                              spray_push;
  logic       [GROUPS-1:0]                 spray_found;
  logic       [GROUPS-1:0][LINK_IDX_W-1:0] spray_pick;
  logic       [GROUPS-1:0][LINK_IDX_W-1:0] spray_ptr_r;
  logic       [GROUPS-1:0]                 no_route;
  link_mask_t [GROUPS-1:0]                 spray_cand;

  // A side queue that has its turn keeps its link from the group queue
  assign side_claim = side_valid & ~side_stale & side_turn_r;

  for (genvar g = 0; g < GROUPS; g++) begin : g_spray
    logic [DEV_IDX_W-1:0] head_dev;

    assign head_dev      = gq_head[g].dst_dev[DEV_IDX_W-1:0];
    assign no_route[g]   = gq_valid[g] && (route[head_dev] & GROUP_LINKS[g]) == '0;
    assign spray_cand[g] = gq_valid[g] ? (route[head_dev] & GROUP_LINKS[g] & link_ok & ~side_claim) : '0;

    // verilator lint_off UNUSEDSIGNAL
    // Combinational instance, valid follows the input
    logic pick_valid;
    // verilator lint_on UNUSEDSIGNAL

    pk_find_next #(
      .N       (LINKS),
      .PIPELINE(0)
    ) u_pick (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(1'b1),
      .i_vec  (spray_cand[g]),
      .i_start(spray_ptr_r[g]),
      .o_valid(pick_valid),
      .o_found(spray_found[g]),
      .o_index(spray_pick[g])
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        spray_ptr_r[g] <= '0;
      end else if (spray_found[g]) begin
        spray_ptr_r[g] <= (spray_pick[g] == LAST_LINK) ? '0 : spray_pick[g] + 1'b1;
      end
    end
  end

  // A side queue head whose device its link no longer reaches is stale
  always_comb begin
    for (int unsigned l = 0; l < LINKS; l++) begin
      side_stale[l] = side_valid[l] && active[l] && !reach[side_head[l].dst_dev[DEV_IDX_W-1:0]][l];
    end
  end

  // One discard per cycle: group heads first, then side heads, then a mesh
  // cell for no peer at the input
  localparam int unsigned DISCARDS = GROUPS + LINKS + 1;

  logic       [DISCARDS-1:0] discard_req;
  logic       [DISCARDS-1:0] discard_grant;
  link_mask_t                side_discard;

  assign discard_req   = {in_valid && !in_own && in_no_route, side_stale, no_route};
  assign discard_grant = discard_req & (~discard_req + 1'b1);
  assign side_discard  = discard_grant[GROUPS+:LINKS];
  assign in_discard    = discard_grant[DISCARDS-1];
  assign gq_pop        = spray_found | discard_grant[GROUPS-1:0];

  always_comb begin
    spray_push = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      if (spray_found[g]) begin
        spray_push[spray_pick[g]] = 1'b1;
      end
    end
  end

  // Link queue inputs
  always_comb begin
    for (int unsigned l = 0; l < LINKS; l++) begin
      side_take[l] = side_valid[l] && !side_stale[l] && link_ok[l] && !spray_push[l];
      txq_push[l]  = spray_push[l] || side_take[l];
      txq_cell[l]  = spray_push[l] ? gq_head[MESH?l/MESH_LINKS_PER_PEER : 0] : side_head[l];
    end
  end

  assign side_pop = side_take | side_drain | side_discard;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_turn_r <= '0;
    end else begin
      for (int unsigned l = 0; l < LINKS; l++) begin
        if (spray_push[l] && side_valid[l]) begin
          side_turn_r[l] <= 1'b1;
        end else if (side_take[l]) begin
          side_turn_r[l] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Control input
  // ---------------------------------------------------------------------------

  logic                     ctrl_ready;
  logic                     ctrl_valid;
  logic                     ctrl_pop;
  logic                     ctrl_to_lb;
  logic                     ctrl_link_ok;

  // verilator lint_off UNUSEDSIGNAL
  // Occupancy is not needed for an input skid
  logic [$clog2(2 + 1)-1:0] ctrl_in_count;
  // verilator lint_on UNUSEDSIGNAL

  pk_fifo #(
    .WIDTH($bits(ctrl_cell_t)),
    .DEPTH(2)
  ) u_ctrl_in (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_ctrl_valid),
    .o_ready(ctrl_ready),
    .i_data (i_ctrl),
    .o_valid(ctrl_valid),
    .i_ready(ctrl_pop),
    .o_data (ctrl_head),
    .o_count(ctrl_in_count)
  );

  assign o_ctrl_ready = i_rst_n && ctrl_ready;

  assign ctrl_to_lb   = ctrl_head.link == LOOPBACK_LINK;
  assign ctrl_link_ok = ctrl_head.link < LINK_W'(LINKS);

  // A cell for a link outside the build is dropped
  always_comb begin
    ctq_push     = '0;
    lb_ctrl_push = 1'b0;
    ctrl_pop     = 1'b0;
    if (ctrl_valid) begin
      if (ctrl_to_lb) begin
        lb_ctrl_push = lb_ctrl_ready;
        ctrl_pop     = lb_ctrl_ready;
      end else if (ctrl_link_ok) begin
        ctq_push[ctrl_head.link[LINK_IDX_W-1:0]] = ctq_ready[ctrl_head.link[LINK_IDX_W-1:0]];
        ctrl_pop                                 = ctq_ready[ctrl_head.link[LINK_IDX_W-1:0]];
      end else begin
        ctrl_pop = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Loopback output
  // ---------------------------------------------------------------------------

  logic     [LB_DATA_W-1:0] lb_data_out_r;
  logic     [LB_CTRL_W-1:0] lb_ctrl_out_r;
  logic                     lb_valid_r;
  lb_cell_t                 lb_cell_r;

  assign lb_ctrl_pop = lb_ctrl_valid && lb_ctrl_out_r < LB_CTRL_W'(FRX_CTRL_CELLS);
  assign lb_pop      = !lb_ctrl_pop && lb_valid && lb_data_out_r < LB_DATA_W'(FRX_DATA_CELLS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lb_data_out_r <= '0;
      lb_ctrl_out_r <= '0;
      lb_valid_r    <= 1'b0;
    end else begin
      lb_data_out_r <= lb_data_out_r + LB_DATA_W'(lb_pop) - LB_DATA_W'(i_lb_data_return);
      lb_ctrl_out_r <= lb_ctrl_out_r + LB_CTRL_W'(lb_ctrl_pop) - LB_CTRL_W'(i_lb_ctrl_return);
      lb_valid_r    <= lb_pop || lb_ctrl_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (lb_ctrl_pop) begin
      lb_cell_r.data  <= CELL_W'(lb_ctrl_head);
      lb_cell_r.words <= CELL_WORDS_W'(CTRL_CELL_WORDS);
      lb_cell_r.ctrl  <= 1'b1;
    end else if (lb_pop) begin
      lb_cell_r.data  <= lb_head.data;
      lb_cell_r.words <= lb_head.words;
      lb_cell_r.ctrl  <= 1'b0;
    end
  end

  assign o_lb_valid = i_rst_n && lb_valid_r;
  assign o_lb_cell  = lb_cell_r;

  // ---------------------------------------------------------------------------
  // Usable links and device ready bits
  // ---------------------------------------------------------------------------

  logic [DEVICES-1:0][LINKS-1:0] usable_r;
  logic [DEVICES-1:0]            dev_ready_r;
  logic [ GROUPS-1:0]            group_low;
  logic                          lb_low;

  for (genvar g = 0; g < GROUPS; g++) begin : g_low
    assign group_low[g] = gq_count[g] <= SPRAY_CNT_W'(i_cfg.spray_threshold);
  end

  assign lb_low = lb_count <= LB_CNT_W'(LB_READY_CELLS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      usable_r    <= '0;
      dev_ready_r <= '0;
    end else begin
      for (int unsigned d = 0; d < DEVICES; d++) begin
        usable_r[d] <= route[d];
        if (DEV_W'(d) == i_cfg.dev_id) begin
          dev_ready_r[d] <= lb_low;
        end else if (route[d] == '0) begin
          dev_ready_r[d] <= 1'b0;
        end else if (MESH) begin
          dev_ready_r[d] <= 1'b0;
          for (int unsigned g = 0; g < GROUPS; g++) begin
            if (i_cfg.mesh_peer[g] == DEV_W'(d) && group_low[g]) begin
              dev_ready_r[d] <= 1'b1;
            end
          end
        end else if (route[d] == live) begin
          dev_ready_r[d] <= group_low[0];
        end else begin
          dev_ready_r[d] <= (route[d] & side_low) != '0;
        end
      end
    end
  end

  assign o_usable_links = usable_r;
  assign o_dev_ready    = dev_ready_r;

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------

  always_comb begin
    o_stats = '0;
    for (int unsigned l = 0; l < LINKS; l++) begin
      o_stats.cell_sent[l]         = link_cell_sent[l];
      o_stats.link_down_discard[l] = link_discard[l];
    end
    o_stats.no_route_discard = discard_req != '0;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_cell_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cell_valid && !o_cell_ready |=> i_cell_valid && $stable(
    i_cell
  ))
  else $error("pk_ftx: cell changed while stalled");

  a_ctrl_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ctrl_valid && !o_ctrl_ready |=> i_ctrl_valid && $stable(
    i_ctrl
  ))
  else $error("pk_ftx: control cell changed while stalled");

  a_cell_device :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cell_valid |-> 32'(i_cell.dst_dev) < DEVICES)
  else $error("pk_ftx: destination device beyond the build");

  a_ctrl_link :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctrl_valid |-> ctrl_to_lb || ctrl_link_ok)
  else $error("pk_ftx: control cell for a link outside the build");

  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (spray_push & side_take) == '0)
  else $error("pk_ftx: two cells for one link queue");

  a_spray_route :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (spray_push & ~link_ok) == '0)
  else $error("pk_ftx: cell sprayed onto a link without credit or room");

  a_lb_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lb_data_out_r <= LB_DATA_W'(FRX_DATA_CELLS) && lb_ctrl_out_r <= LB_CTRL_W'(FRX_CTRL_CELLS))
  else $error("pk_ftx: loopback credit out of range");
`endif

endmodule
