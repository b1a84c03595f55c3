// =============================================================================
// tb_link.sv : pk_seg, pk_ftx and pk_frx back to back
// =============================================================================

`timescale 1ns / 1ps

module tb_link;
  import pk_pkg::*;
  import tb_seg_model_pkg::*;

  import "DPI-C" function int unsigned tb_crc32(
    input bit          [CELL_W-1:0] data,
    input int unsigned              len
  );

`ifdef TB_MESH
  localparam build_t           BUILD    = make_build(TOPO_MESH, PROFILE_REDUCED);
`else
  localparam build_t           BUILD    = make_build(TOPO_FABRIC, PROFILE_REDUCED);
`endif
  localparam int unsigned      LINKS    = BUILD.links;
  localparam int unsigned      DEVICES  = BUILD.devices;
  localparam logic [DEV_W-1:0] DEV_A    = 7'd1;
  localparam logic [DEV_W-1:0] DEV_B    = 7'd2;
  localparam int               AT_A     = 0;
  localparam int               AT_B     = 1;
  localparam int               WATCHDOG = 20000;

  // Frame kinds seen on a wire
  localparam int KIND_NONE  = 0;
  localparam int KIND_DATA  = 1;
  localparam int KIND_CTRL  = 2;
  localparam int KIND_LINK  = 3;
  localparam int KIND_REACH = 4;

  // ---------------------------------------------------------------------------
  // Clock, reset and test control
  // ---------------------------------------------------------------------------

  logic            clk;
  logic            rst_n;
  longint unsigned cyc = 0;
  string           test_name;
  int              errors = 0;
  longint unsigned last_progress = 0;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic void fail(string reason);
    if (errors == 0) begin
      $display("FAIL %s: %s (cycle %0d)", test_name, reason, cyc);
    end
    errors++;
  endfunction

  // ---------------------------------------------------------------------------
  // Devices under test
  // ---------------------------------------------------------------------------

  regs_cfg_t                                           cfg_a;
  regs_cfg_t                                           cfg_b;
  logic         [DEVICES-1:0][EPOCH_W-1:0]             epoch;

  // Device A: segmenter, transmitter and receiver
  logic                                                beat_valid;
  logic                                                beat_ready;
  seg_beat_t                                           beat;
  logic                                                seg_cell_valid;
  logic                                                seg_cell_ready;
  cell_t                                               seg_cell;
  seg_stats_t                                          seg_stats;

  logic                                                direct_mode;
  logic                                                a_cell_valid;
  logic                                                a_cell_ready;
  cell_t                                               a_cell;
  cell_t                                               direct_a_cell;
  logic                                                direct_a_valid;
  logic                                                b_cell_valid;
  logic                                                b_cell_ready;
  cell_t                                               b_cell;

  logic                                                tbl_valid;
  tbl_req_t                                            tbl_req;
  tbl_rsp_t                                            tbl_rsp_a;
  tbl_rsp_t                                            tbl_rsp_b;

  logic                                                a_ctrl_valid;
  logic                                                a_ctrl_ready;
  ctrl_cell_t                                          a_ctrl;
  logic                                                b_ctrl_valid;
  logic                                                b_ctrl_ready;
  ctrl_cell_t                                          b_ctrl;

  logic         [        1:0][  LINKS-1:0][WORD_W-1:0] tx_data;
  logic         [        1:0][  LINKS-1:0]             tx_valid;
  logic         [        1:0][  LINKS-1:0]             tx_ready;
  logic         [        1:0][  LINKS-1:0][WORD_W-1:0] rx_data;
  logic         [        1:0][  LINKS-1:0]             rx_valid;
  logic         [  LINKS-1:0]                          link_up = '1;
  bit                                                  drop_req       [LINKS];
  bit                                                  up_req         [LINKS];

  link_credit_t [        1:0][  LINKS-1:0]             link_credit;
  logic         [        1:0]                          reach_valid;
  reach_upd_t   [        1:0]                          reach;
  logic         [        1:0]                          lb_valid;
  lb_cell_t     [        1:0]                          lb_cell;
  logic         [        1:0]                          lb_data_return;
  logic         [        1:0]                          lb_ctrl_return;
  logic         [        1:0][DEVICES-1:0][ LINKS-1:0] usable_links;
  logic         [        1:0][DEVICES-1:0]             dev_ready;
  ftx_stats_t   [        1:0]                          ftx_stats;
  frx_stats_t   [        1:0]                          frx_stats;

  logic         [        1:0]                          rx_cell_valid;
  logic         [        1:0]                          rx_cell_ready;
  rx_cell_t     [        1:0]                          rx_cell;
  logic         [        1:0]                          rx_ctrl_valid;
  logic         [        1:0]                          rx_ctrl_ready;
  rx_ctrl_t     [        1:0]                          rx_ctrl;

  // Pools as pk_buf keeps them: the testbench reserves a packet's cells
  // before it hands the packet over, and takes the returns
  logic         [        1:0][MAX_POOLS-1:0][       1:0] pool_free;
  logic         [        1:0][MAX_POOLS-1:0]             pool_open;
  logic         [        1:0][MAX_POOLS-1:0]             pool_idle;
  logic         [        1:0][MAX_POOLS-1:0]             pool_live;
  logic         [        1:0][MAX_POOLS-1:0][POOL_ROOM_W-1:0] pool_room_q;
  logic         [        1:0][  DEVICES-1:0][POOL_W-1:0] dev_pool;
  logic         [ POOL_W-1:0]                          seg_cell_pool;
  logic         [ POOL_W-1:0]                          direct_a_pool;
  logic         [ POOL_W-1:0]                          a_cell_pool;
  logic         [ POOL_W-1:0]                          b_cell_pool;
  logic                                                seg_ret_valid;
  pool_ret_t                                           seg_ret;

  assign a_cell_valid   = direct_mode ? direct_a_valid : seg_cell_valid;
  assign a_cell         = direct_mode ? direct_a_cell : seg_cell;
  assign a_cell_pool    = direct_mode ? direct_a_pool : seg_cell_pool;
  assign seg_cell_ready = !direct_mode && a_cell_ready;

  pk_seg #(
    .BUILD(BUILD)
  ) u_seg_a (
    .i_clk             (clk),
    .i_rst_n           (rst_n),
    .i_cfg             (cfg_a),
    .i_beat_valid      (beat_valid),
    .o_beat_ready      (beat_ready),
    .i_beat            (beat),
    .o_cell_valid      (seg_cell_valid),
    .i_cell_ready      (seg_cell_ready),
    .o_cell            (seg_cell),
    .o_cell_pool       (seg_cell_pool),
    .o_pool_ret_valid  (seg_ret_valid),
    .o_pool_ret        (seg_ret),
    .i_tx_epoch        (epoch),
    .i_peer_reset_valid(1'b0),
    .i_peer_reset_dev  ('0),
    .i_peer_reset_restart(1'b0),
    .o_stats           (seg_stats)
  );

  pk_ftx #(
    .BUILD(BUILD)
  ) u_ftx_a (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_cfg           (cfg_a),
    .i_tbl_valid     (tbl_valid),
    .i_tbl_req       (tbl_req),
    .o_tbl_rsp       (tbl_rsp_a),
    .i_cell_valid    (a_cell_valid),
    .o_cell_ready    (a_cell_ready),
    .i_cell          (a_cell),
    .i_cell_pool     (a_cell_pool),
    .i_ctrl_valid    (a_ctrl_valid),
    .o_ctrl_ready    (a_ctrl_ready),
    .i_ctrl          (a_ctrl),
    .o_tx_data       (tx_data[AT_B]),
    .o_tx_valid      (tx_valid[AT_B]),
    .i_tx_ready      (tx_ready[AT_B]),
    .i_link_up       (link_up),
    .i_link_credit   (link_credit[AT_A]),
    .i_reach_valid   (reach_valid[AT_A]),
    .i_reach         (reach[AT_A]),
    .i_lb_data_return(lb_data_return[AT_A]),
    .i_lb_ctrl_return(lb_ctrl_return[AT_A]),
    .o_lb_valid      (lb_valid[AT_A]),
    .o_lb_cell       (lb_cell[AT_A]),
    .o_usable_links  (usable_links[AT_A]),
    .o_dev_ready     (dev_ready[AT_A]),
    .o_pool_free     (pool_free[AT_A]),
    .i_pool_open     (pool_open[AT_A]),
    .i_pool_idle     (pool_idle[AT_A]),
    .i_pool_room     (pool_room_q[AT_A]),
    .o_dev_pool      (dev_pool[AT_A]),
    .o_pool_live     (pool_live[AT_A]),
    .o_stats         (ftx_stats[AT_A])
  );

  pk_frx #(
    .BUILD(BUILD)
  ) u_frx_a (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_cfg           (cfg_a),
    .i_rx_data       (rx_data[AT_A]),
    .i_rx_valid      (rx_valid[AT_A]),
    .i_link_up       (link_up),
    .i_lb_valid      (lb_valid[AT_A]),
    .i_lb_cell       (lb_cell[AT_A]),
    .o_cell_valid    (rx_cell_valid[AT_A]),
    .i_cell_ready    (rx_cell_ready[AT_A]),
    .o_cell          (rx_cell[AT_A]),
    .o_ctrl_valid    (rx_ctrl_valid[AT_A]),
    .i_ctrl_ready    (rx_ctrl_ready[AT_A]),
    .o_ctrl          (rx_ctrl[AT_A]),
    .o_link_credit   (link_credit[AT_A]),
    .o_lb_data_return(lb_data_return[AT_A]),
    .o_lb_ctrl_return(lb_ctrl_return[AT_A]),
    .o_reach_valid   (reach_valid[AT_A]),
    .o_reach         (reach[AT_A]),
    .o_stats         (frx_stats[AT_A])
  );

  // Device B: transmitter fed directly, and receiver
  pk_ftx #(
    .BUILD(BUILD)
  ) u_ftx_b (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_cfg           (cfg_b),
    .i_tbl_valid     (1'b0),
    .i_tbl_req       ('0),
    .o_tbl_rsp       (tbl_rsp_b),
    .i_cell_valid    (b_cell_valid),
    .o_cell_ready    (b_cell_ready),
    .i_cell          (b_cell),
    .i_cell_pool     (b_cell_pool),
    .i_ctrl_valid    (b_ctrl_valid),
    .o_ctrl_ready    (b_ctrl_ready),
    .i_ctrl          (b_ctrl),
    .o_tx_data       (tx_data[AT_A]),
    .o_tx_valid      (tx_valid[AT_A]),
    .i_tx_ready      (tx_ready[AT_A]),
    .i_link_up       (link_up),
    .i_link_credit   (link_credit[AT_B]),
    .i_reach_valid   (reach_valid[AT_B]),
    .i_reach         (reach[AT_B]),
    .i_lb_data_return(lb_data_return[AT_B]),
    .i_lb_ctrl_return(lb_ctrl_return[AT_B]),
    .o_lb_valid      (lb_valid[AT_B]),
    .o_lb_cell       (lb_cell[AT_B]),
    .o_usable_links  (usable_links[AT_B]),
    .o_dev_ready     (dev_ready[AT_B]),
    .o_pool_free     (pool_free[AT_B]),
    .i_pool_open     (pool_open[AT_B]),
    .i_pool_idle     (pool_idle[AT_B]),
    .i_pool_room     (pool_room_q[AT_B]),
    .o_dev_pool      (dev_pool[AT_B]),
    .o_pool_live     (pool_live[AT_B]),
    .o_stats         (ftx_stats[AT_B])
  );

  pk_frx #(
    .BUILD(BUILD)
  ) u_frx_b (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_cfg           (cfg_b),
    .i_rx_data       (rx_data[AT_B]),
    .i_rx_valid      (rx_valid[AT_B]),
    .i_link_up       (link_up),
    .i_lb_valid      (lb_valid[AT_B]),
    .i_lb_cell       (lb_cell[AT_B]),
    .o_cell_valid    (rx_cell_valid[AT_B]),
    .i_cell_ready    (rx_cell_ready[AT_B]),
    .o_cell          (rx_cell[AT_B]),
    .o_ctrl_valid    (rx_ctrl_valid[AT_B]),
    .i_ctrl_ready    (rx_ctrl_ready[AT_B]),
    .o_ctrl          (rx_ctrl[AT_B]),
    .o_link_credit   (link_credit[AT_B]),
    .o_lb_data_return(lb_data_return[AT_B]),
    .o_lb_ctrl_return(lb_ctrl_return[AT_B]),
    .o_reach_valid   (reach_valid[AT_B]),
    .o_reach         (reach[AT_B]),
    .o_stats         (frx_stats[AT_B])
  );

  // A lone segmenter for the cell rate check
  logic                   x_beat_valid;
  logic                   x_beat_ready;
  seg_beat_t              x_beat;
  logic                   x_cell_valid;
  cell_t                  x_cell;
  seg_stats_t             x_stats;
  logic                   x_peer_reset_valid = 1'b0;
  logic       [DEV_W-1:0] x_peer_reset_dev = '0;

  pk_seg #(
    .BUILD(BUILD)
  ) u_seg_x (
    .i_clk             (clk),
    .i_rst_n           (rst_n),
    .i_cfg             (cfg_a),
    .i_beat_valid      (x_beat_valid),
    .o_beat_ready      (x_beat_ready),
    .i_beat            (x_beat),
    .o_cell_valid      (x_cell_valid),
    .i_cell_ready      (1'b1),
    .o_cell            (x_cell),
    .o_cell_pool       (),
    .o_pool_ret_valid  (),
    .o_pool_ret        (),
    .i_tx_epoch        (epoch),
    .i_peer_reset_valid(x_peer_reset_valid),
    .i_peer_reset_dev  (x_peer_reset_dev),
    .i_peer_reset_restart(x_peer_reset_valid),
    .o_stats           (x_stats)
  );

  // ---------------------------------------------------------------------------
  // Scoreboard state
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned t;
    bit [WORD_W-1:0] w;
    int              kind;
    int              tag;
  } line_t;

  seg_model                          model_a;
  seg_model                          model_x;

  // Cells and control cells awaiting delivery, by receiving device
  bit              [     CELL_W-1:0] exp_cell          [          2] [int];
  bit                                cell_lost         [          2] [int];
  bit                                cell_wired        [          2] [int];
  int                                cell_order        [          2] [                LINKS] [$];
  int                                lb_order          [          $];
  bit              [CTRL_CELL_W-1:0] exp_ctrl          [          2] [int];
  bit                                ctrl_lost         [          2] [int];
  bit                                ctrl_wired        [          2] [int];
  int                                ctrl_order        [          2] [                LINKS] [$];
  int                                lb_ctrl_order     [          $];

  // Wire model, indexed by the receiving device
  line_t                             line              [          2] [                LINKS] [$];
  int                                link_delay        [          2] [                LINKS];
  int                                trk_left          [          2] [                LINKS];
  int                                trk_words         [          2] [                LINKS];
  int                                trk_kind          [          2] [                LINKS];
  int                                trk_tag           [          2] [                LINKS];
  bit                                trk_bad           [          2] [                LINKS];
  bit              [     CELL_W-1:0] trk_buf           [          2] [                LINKS];
  int                                hold              [          2] [                LINKS];
  int                                taint             [          2] [                LINKS];
  bit                                reach_due         [          2] [                LINKS];
  bit              [MAX_DEVICES-1:0] reach_map         [          2] [                LINKS];
  bit                                reach_on          [          2] [                LINKS];
  int                                ready_pct;
  int                                corrupt_per_mil;
  int                                corrupt_type_due;
  int                                type_cooldown = 0;
  int                                corrupted         [          2];
  int                                reach_period;

  // Counters
  longint unsigned                   ready_cycles      [          2] [                LINKS];
  longint unsigned                   word_cycles       [          2] [                LINKS];
  longint unsigned                   data_on_link      [          2] [                LINKS];
  longint unsigned                   dev_on_link       [          2] [                   16] [LINKS];
  longint unsigned                   delivered         [          2];
  longint unsigned                   delivered_to      [MAX_DEVICES];
  longint unsigned                   ctrl_delivered    [          2];
  longint unsigned                   discards          [          2];
  longint unsigned                   crc_errors        [          2];
  longint unsigned                   malformed         [          2];
  longint unsigned                   cut               [          2];
  int                                start_hits        [          2];
  int                                next_ctrl_id;
  int                                reset_cycles = 0;
  int                                reset_age = 0;
  longint                            pending = 0;
  bit                                ctrl_src_a        [int];
  int unsigned                       gen_seq           [          2] [MAX_DEVICES * CLASSES];

  function automatic int key_of(bit [CELL_W-1:0] data);
    cell_hdr_t hdr;
    hdr = data[WORD_W-1:0];
    return {hdr.src_dev[3:0], hdr.dst_dev[3:0], hdr.tc, hdr.seq};
  endfunction

  function automatic int rx_side(logic [DEV_W-1:0] dst);
    return (dst == DEV_A) ? AT_A : AT_B;
  endfunction

  function automatic bit [CELL_W-1:0] clear_crc(bit [CELL_W-1:0] data, int words);
    bit [CELL_W-1:0] out;
    out                                     = data;
    out[8*(WORD_BYTES*words-CRC_BYTES)+:32] = '0;
    return out;
  endfunction

  // Record a data cell handed to a transmitter
  function automatic void expect_cell(bit [CELL_W-1:0] data);
    cell_hdr_t hdr;
    int        side;
    int        key;
    hdr  = data[WORD_W-1:0];
    side = rx_side(hdr.dst_dev);
    key  = key_of(data);
    if (exp_cell[side].exists(key)) fail($sformatf("cell key %08x reused", key));
    exp_cell[side][key] = data;
    pending++;
    if (hdr.dst_dev == DEV_A && hdr.src_dev == DEV_A) lb_order.push_back(key);
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus builders
  // ---------------------------------------------------------------------------

  seg_beat_t beat_q  [$];
  seg_beat_t x_beat_q[$];

  // Pool rooms of both devices, the pool of the burst being handed to
  // segmenter A, and cells reserved ahead for direct cells to one device
  localparam int unsigned POOLS = cell_pools(BUILD);

  int                pool_room    [2][MAX_POOLS];
  int                seg_pool;
  bit                seg_in_burst;
  longint unsigned   seg_returned;
  longint unsigned   ready_low;
  int                ahead_left;
  bit                check_ctx_order;
  bit                ctx_seen     [2][LINKS][int];
  logic [SEQ_W-1:0]  ctx_seq      [2][LINKS][int];
  int                ahead_pct;
  longint unsigned   seg_reserved;
  longint unsigned   seg_cells;
  int                ahead_dev;
  logic [POOL_W-1:0] ahead_pool;

  // Transmit cycle of every cell from A to one device, by context and
  // sequence number, for the skew check
  int                skew_dev;
  longint unsigned   sent_at      [int][int];

  // Link pool bursts. A burst on a link pool starts only while the pool is
  // open and reserves at most LINK_BURST_CELLS, its first packet exempt. A
  // burst that finds the pool shut gives its device the pool's turn.
  localparam int LINK_BURST_CELLS = 22;
  localparam int TURN_AGE         = 512;

  int                seg_budget;
  int                burst_dev    [2][MAX_POOLS];
  int                burst_budget [2][MAX_POOLS];
  int                turn_dev     [2][MAX_POOLS];
  int                turn_age     [2][MAX_POOLS];
  int                last_dev     [2][MAX_POOLS];

  // Direct packets into transmitter A: cells per packet of each device, and
  // the cells of the last packet still to be offered
  int                direct_packet[DEVICES];
  int                packet_left;
  int                packet_dev;
  logic [POOL_W-1:0] packet_pool;


  function automatic int packet_cells(int length);
    return (length + int'(cfg_a.pkt_overhead) + PKT_HDR_BYTES + CELL_MAX_PAYLOAD - 1) / CELL_MAX_PAYLOAD;
  endfunction

  function automatic bit link_pool(int p);
    return BUILD.mesh == 0 && p > int'(BUILD.groups) && p < int'(POOLS);
  endfunction

  function automatic void reset_pools();
    for (int side = 0; side < 2; side++) begin
      for (int p = 0; p < MAX_POOLS; p++) begin
        pool_room[side][p]    = int'(pool_cells(BUILD, p));
        burst_dev[side][p]    = -1;
        burst_budget[side][p] = 0;
        turn_dev[side][p]     = -1;
        turn_age[side][p]     = 0;
        last_dev[side][p]     = -1;
      end
    end
    seg_in_burst = 1'b0;
    seg_budget   = 0;
    ahead_left   = 0;
    packet_left  = 0;
    packet_dev   = -1;
  endfunction

  // A beat for segmenter A takes its packet's cells from the pool of its
  // burst at the packet's first beat, as pk_buf does at the pop. The burst
  // keeps its pool. b is always the head of beat_q.
  function automatic bit stamp_beat(input seg_beat_t b, output seg_beat_t stamped);
    int cells;
    stamped = b;
    cells   = packet_cells(int'(b.length));
    if (b.sop) begin
      if (!seg_in_burst) seg_pool = int'(dev_pool[AT_A][b.dst_dev[$clog2(DEVICES)-1:0]]);
      if (link_pool(seg_pool) && !seg_in_burst && pool_room[AT_A][seg_pool] < int'(PKT_CELLS_MAX)) return 1'b0;
      if (pool_room[AT_A][seg_pool] < cells) return 1'b0;
      pool_room[AT_A][seg_pool] -= cells;
      seg_reserved += longint'(cells);
      seg_budget   = (seg_in_burst ? seg_budget : LINK_BURST_CELLS) - cells;
      seg_in_burst = 1'b1;

      // Burst cut short by its budget. The end flag goes on this packet's
      // last beat, because its beats leave before the next packet is seen.
      if (link_pool(seg_pool)) begin
        int last;
        last = 0;
        while (last < beat_q.size() - 1 && !beat_q[last].eop) last++;
        if (!beat_q[last].burst_end && last + 1 < beat_q.size()
            && packet_cells(int'(beat_q[last+1].length)) > seg_budget) begin
          beat_q[last].burst_end = 1'b1;
          if (last == 0) b.burst_end = 1'b1;
        end
      end
    end
    if (b.burst_end) seg_in_burst = 1'b0;
    stamped.burst_end = b.burst_end;
    stamped.pool  = POOL_W'(seg_pool);
    stamped.cells = PKT_CELLS_W'(cells);
    return 1'b1;
  endfunction

  // A direct packet takes its cells from its device's pool, and one that
  // finds no room gives its device the pool's turn. On a link pool one
  // device's burst runs at a time and takes packets within its budget.
  function automatic bit reserve_packet(int side, int d, int cells, output logic [POOL_W-1:0] pool);
    int p;
    int start_room;
    pool = dev_pool[side][d];
    p    = int'(pool);
    if (p >= int'(POOLS)) return 1'b0;
    if (link_pool(p) && burst_dev[side][p] == d) begin
      if (cells > burst_budget[side][p] || pool_room[side][p] < cells) begin
        burst_dev[side][p] = -1;
        return 1'b0;
      end
      burst_budget[side][p] -= cells;
    end else begin
      if (link_pool(p) && burst_dev[side][p] >= 0) return 1'b0;
      if (turn_dev[side][p] >= 0 && turn_dev[side][p] != d) return 1'b0;
      start_room = link_pool(p) ? int'(PKT_CELLS_MAX) : cells;
      if (pool_room[side][p] < start_room) begin
        if (turn_dev[side][p] < 0) begin
          turn_dev[side][p] = d;
          turn_age[side][p] = 0;
        end
        return 1'b0;
      end
      turn_dev[side][p] = -1;
      if (link_pool(p)) begin
        burst_dev[side][p]    = d;
        burst_budget[side][p] = LINK_BURST_CELLS - cells;
      end
    end
    pool_room[side][p] -= cells;
    last_dev[side][p]   = d;
    return 1'b1;
  endfunction

  // A link pool burst ends when its device leaves the pool. A turn ends when
  // its owner leaves the pool or after TURN_AGE cycles in which it was open.
  function automatic void age_bursts();
    for (int side = 0; side < 2; side++) begin
      for (int p = 0; p < int'(POOLS); p++) begin
        if (burst_dev[side][p] >= 0 && int'(dev_pool[side][burst_dev[side][p]]) != p) burst_dev[side][p] = -1;
        if (turn_dev[side][p] >= 0) begin
          if (pool_room[side][p] >= int'(PKT_CELLS_MAX)) turn_age[side][p]++;
          if (int'(dev_pool[side][turn_dev[side][p]]) != p || turn_age[side][p] >= TURN_AGE) turn_dev[side][p] = -1;
        end
      end
    end
  endfunction

  task automatic check_pools_idle();
    for (int side = 0; side < 2; side++) begin
      for (int p = 0; p < POOLS; p++) begin
        if (pool_room[side][p] != int'(pool_cells(BUILD, p))) begin
          fail($sformatf("device %0d pool %0d has %0d of %0d units back", side, p, pool_room[side][p],
                         pool_cells(BUILD, p)));
        end
      end
    end
  endtask

  function automatic int draw_length();
    int pick;
    pick = $urandom_range(99);
    if (pick < 25) return $urandom_range(128, 1);
    if (pick < 35) return 101;
    if (pick < 45) return $urandom_range(240, 226);
    if (pick < 75) return $urandom_range(1500, 129);
    if (pick < 90) return $urandom_range(MAX_PKT_BYTES, 1501);
    return (pick < 95) ? 237 : MAX_PKT_BYTES;
  endfunction

  // One burst of packets for one context
  function automatic void add_burst(ref seg_beat_t queue[$], input logic [DEV_W-1:0] dst, input logic [TC_W-1:0] tc,
                                    input int packets, input int fixed_length);
    for (int p = 0; p < packets; p++) begin
      int length;
      int left;
      length = (fixed_length > 0) ? fixed_length : draw_length();
      left   = length;
      while (left > 0) begin
        seg_beat_t b;
        b = '0;
        for (int w = 0; w < BEAT_W / 32; w++) b.data[32*w+:32] = $urandom();
        b.bytes     = BEAT_CNT_W'((left > BEAT_BYTES) ? BEAT_BYTES : left);
        b.sop       = left == length;
        b.eop       = left <= BEAT_BYTES;
        b.burst_end = b.eop && p == packets - 1;
        b.dst_dev   = dst;
        b.tc        = tc;
        b.dst_port  = PORT_W'($urandom());
        b.src_port  = PORT_W'($urandom());
        b.length    = LEN_W'(length);
        b.mc        = $urandom_range(7) == 0;
        b.pool      = POOL_W'(1);
        b.cells     = PKT_CELLS_W'(packet_cells(length));
        queue.push_back(b);
        left -= BEAT_BYTES;
      end
    end
  endfunction

  // A cell built by the testbench for a transmitter's cell input
  function automatic cell_t make_cell(int from, logic [DEV_W-1:0] src, logic [DEV_W-1:0] dst, int words);
    cell_t                c;
    cell_hdr_t            hdr;
    int                   ctx;
    int                   payload;
    logic      [TC_W-1:0] tc;
    tc                = TC_W'($urandom());
    ctx               = int'(dst) * CLASSES + int'(tc);
    payload           = WORD_BYTES * words - CELL_HDR_BYTES - CRC_BYTES;
    hdr               = '0;
    hdr.cell_type     = CELL_DATA;
    hdr.words         = 8'(words);
    hdr.src_dev       = src;
    hdr.dst_dev       = dst;
    hdr.tc            = tc;
    hdr.seq           = SEQ_W'(gen_seq[from][ctx]);
    hdr.first_offset  = NO_FIRST_HEADER;
    hdr.payload_bytes = 8'(payload);
    gen_seq[from][ctx]++;
    c = '0;
    for (int w = 0; w < CELL_W / 32; w++) c.data[32*w+:32] = $urandom();
    for (int b = CELL_HDR_BYTES + payload; b < CELL_W / 8; b++) c.data[8*b+:8] = 8'h00;
    c.data[WORD_W-1:0] = hdr;
    c.words            = CELL_WORDS_W'(words);
    c.dst_dev          = dst;
    return c;
  endfunction

  function automatic ctrl_cell_t make_ctrl(int links_plus_lb);
    ctrl_cell_t c;
    for (int w = 0; w < CTRL_CELL_W / 32; w++) c.data[32*w+:32] = $urandom();
    c.data[7:0]               = CELL_CTRL;
    c.data[15:8]              = 8'(CTRL_CELL_WORDS);
    c.data[63:32]             = next_ctrl_id;
    c.data[CTRL_CELL_W-1-:32] = '0;
    next_ctrl_id++;
    c.link    = ($urandom_range(links_plus_lb - 1) == LINKS) ? LOOPBACK_LINK : LINK_W'($urandom_range(LINKS - 1));
    c.dst_dev = '0;
    return c;
  endfunction

  function automatic bit [CELL_W-1:0] reach_cell(bit [MAX_DEVICES-1:0] map);
    bit          [CELL_W-1:0] data;
    int unsigned              crc;
    data                                              = '0;
    data[7:0]                                         = CELL_REACH;
    data[15:8]                                        = 8'(CELL_MIN_WORDS);
    data[255:128]                                     = map;
    crc                                               = tb_crc32(data, WORD_BYTES * CELL_MIN_WORDS - CRC_BYTES);
    data[8*(WORD_BYTES*CELL_MIN_WORDS-CRC_BYTES)+:32] = crc;
    return data;
  endfunction

  // ---------------------------------------------------------------------------
  // Generator control
  // ---------------------------------------------------------------------------

  int b_cells_left;
  int b_cell_pct;
  int a_ctrl_left;
  int b_ctrl_left;
  int ctrl_pct;
  int direct_left;
  int direct_dev          [$];
  bit direct_honour_ready;
  int gap_pct;
  int rx_ready_pct;

  // Receiver stalls in runs, for data (0) and control (1) at each device
  bit              stall_runs;
  bit              run_ready [2][2];
  int              run_left  [2][2];
  longint unsigned idle_ready[2][2];

  // Control cells arrive more slowly than data, so a ready cycle without one
  // counts only after three cycles in which a staged cell waited for its read
  logic [1:0]      ctrl_unread;
  bit   [2:0]      ctrl_backlog[2];

  assign ctrl_unread[AT_A] = u_frx_a.u_ctrl_read.request != '0;
  assign ctrl_unread[AT_B] = u_frx_b.u_ctrl_read.request != '0;

  // ---------------------------------------------------------------------------
  // Per-cycle model
  // ---------------------------------------------------------------------------

  // Wire words, frames on the wire and their CRC
  task automatic wire_word(int side, int l, bit [WORD_W-1:0] word);
    line_t entry;
    int    index;
    if (trk_left[side][l] == 0) begin
      int kind;
      int words;
      words = int'(word[15:8]);
      case (word[7:0])
        CELL_DATA: kind = KIND_DATA;
        CELL_CTRL: kind = KIND_CTRL;
        CELL_LINK: kind = KIND_LINK;
        default:   kind = KIND_NONE;
      endcase
      if (kind == KIND_NONE || words < 1 || words > CELL_MAX_WORDS || (kind == KIND_LINK) != (words == 1)) begin
        fail($sformatf("transmitter sent a bad frame start %032x on link %0d", word, l));
      end
      trk_left[side][l]  = words;
      trk_words[side][l] = words;
      trk_kind[side][l]  = kind;
      trk_bad[side][l]   = 1'b0;
      trk_buf[side][l]   = '0;
      trk_tag[side][l]   = 0;
      if (kind == KIND_DATA) begin
        bit [CELL_W-1:0] head;
        head                               = '0;
        head[WORD_W-1:0]                   = word;
        trk_tag[side][l]                   = key_of(head);
        cell_wired[side][trk_tag[side][l]] = 1'b1;
        cell_order[side][l].push_back(trk_tag[side][l]);
        data_on_link[side][l]++;
        dev_on_link[side][(trk_tag[side][l]>>17)&15][l]++;
        if (side == AT_B && skew_dev == ((trk_tag[side][l] >> 17) & 15) && (trk_tag[side][l] >> 21) == int'(DEV_A)) begin
          sent_at[(trk_tag[side][l]>>14)&7][trk_tag[side][l]&16'h3FFF] = cyc;
        end
      end else if (kind == KIND_CTRL) begin
        trk_tag[side][l]                   = int'(word[63:32]);
        ctrl_wired[side][trk_tag[side][l]] = 1'b1;
        ctrl_order[side][l].push_back(trk_tag[side][l]);
      end
    end
    index                                  = trk_words[side][l] - trk_left[side][l];
    trk_buf[side][l][WORD_W*index+:WORD_W] = word;
    entry.t                                = cyc + longint'(link_delay[side][l]);
    entry.w                                = word;
    entry.kind                             = trk_kind[side][l];
    entry.tag                              = trk_tag[side][l];

    // A lost start word lets the receiver misparse what follows until it
    // finds a start again, so frames near it may be lost too
    if (taint[side][l] > 0) begin
      taint[side][l]--;
      mark_lost(side, entry.kind, entry.tag);
    end

    // Corruption spares the type and length bytes of a start word, so that
    // exactly the hit frame is lost
    if (!trk_bad[side][l] && corrupt_per_mil > 0 && $urandom_range(999) < corrupt_per_mil) begin
      int bit_index;
      bit_index          = (index == 0) ? $urandom_range(WORD_W - 1, 16) : $urandom_range(WORD_W - 1);
      entry.w[bit_index] = ~entry.w[bit_index];
      trk_bad[side][l]   = 1'b1;
      corrupted[side]++;
      mark_lost(side, entry.kind, entry.tag);
    end else if (!trk_bad[side][l] && index == 0 && corrupt_type_due > 0 && type_cooldown == 0
                 && entry.kind == KIND_DATA) begin
      entry.w[7:0]     = 8'h5A;
      trk_bad[side][l] = 1'b1;
      corrupt_type_due--;
      start_hits[side]++;
      type_cooldown = 400;
      mark_lost(side, entry.kind, entry.tag);
      taint[side][l] = 2 * CELL_MAX_WORDS;
    end
    line[side][l].push_back(entry);

    trk_left[side][l]--;
    if (trk_left[side][l] == 0) begin
      int unsigned crc;
      int          bytes;
      bytes = WORD_BYTES * trk_words[side][l] - CRC_BYTES;
      crc   = tb_crc32(trk_buf[side][l], bytes);
      if (crc != trk_buf[side][l][8*bytes+:32]) begin
        fail($sformatf("CRC %08x on link %0d, zlib gives %08x", trk_buf[side][l][8*bytes+:32], l, crc));
      end
    end
  endtask

  function automatic void mark_lost(int side, int kind, int tag);
    if (kind == KIND_DATA) begin
      if (exp_cell[side].exists(tag) && !cell_lost[side].exists(tag)) pending--;
      cell_lost[side][tag] = 1'b1;
    end
    if (kind == KIND_CTRL) begin
      if (exp_ctrl[side].exists(tag) && !ctrl_lost[side].exists(tag)) pending--;
      ctrl_lost[side][tag] = 1'b1;
    end
  endfunction

  // A link going down loses what is on the wire and in the receiver
  task automatic drop_link(int l);
    for (int side = 0; side < 2; side++) begin
      for (int k = 0; k < line[side][l].size(); k++) mark_lost(side, line[side][l][k].kind, line[side][l][k].tag);
      line[side][l].delete();
      if (trk_left[side][l] != 0) begin
        mark_lost(side, trk_kind[side][l], trk_tag[side][l]);
        if (trk_kind[side][l] == KIND_DATA || trk_kind[side][l] == KIND_CTRL) cut[(side==AT_A)?AT_B : AT_A]++;
      end
      trk_left[side][l] = 0;
      for (int k = 0; k < cell_order[side][l].size(); k++) mark_lost(side, KIND_DATA, cell_order[side][l][k]);
      for (int k = 0; k < ctrl_order[side][l].size(); k++) mark_lost(side, KIND_CTRL, ctrl_order[side][l][k]);
    end
  endtask

  // Delivery checks
  task automatic check_rx_cell(int side, rx_cell_t got);
    int key;
    int words;
    key           = key_of(got.data);
    words         = int'(got.words);
    last_progress = cyc;
    if (!exp_cell[side].exists(key)) begin
      fail($sformatf("unexpected or repeated cell %08x at device %0d", key, side));
      return;
    end
    if (words != int'(got.data[15:8])) fail("receiver cell length differs from its header");
    if (clear_crc(got.data, words) != clear_crc(exp_cell[side][key], words)) begin
      fail($sformatf("cell %08x corrupted on delivery", key));
    end
    if (got.link == LOOPBACK_LINK) begin
      if (side != AT_A || lb_order.size() == 0 || lb_order[0] != key) begin
        fail($sformatf("loopback cell %08x out of order", key));
      end else begin
        void'(lb_order.pop_front());
      end
    end else begin
      int        l;
      int        ctx;
      cell_hdr_t hdr;
      l   = int'(got.link);
      hdr = got.data[WORD_W-1:0];
      ctx = int'(hdr.src_dev[3:0]) * 128 + int'(hdr.dst_dev[3:0]) * 8 + int'(hdr.tc);
      if (check_ctx_order && ctx_seen[side][l].exists(ctx)) begin
        int ahead;
        ahead = int'(SEQ_W'(hdr.seq - ctx_seq[side][l][ctx]));
        if (ahead == 0 || ahead >= (1 << (SEQ_W - 1))) begin
          fail($sformatf("cell %08x of a context arrived on link %0d behind a later one", key, l));
        end
      end
      ctx_seen[side][l][ctx] = 1'b1;
      ctx_seq[side][l][ctx]  = hdr.seq;
      while (cell_order[side][l].size() > 0 && cell_order[side][l][0] != key) begin
        if (!cell_lost[side].exists(cell_order[side][l][0])) begin
          fail($sformatf("cell %08x missing before %08x on link %0d", cell_order[side][l][0], key, l));
        end
        void'(cell_order[side][l].pop_front());
      end
      if (cell_order[side][l].size() == 0) begin
        fail($sformatf("cell %08x arrived on link %0d but was not sent there", key, l));
      end else begin
        void'(cell_order[side][l].pop_front());
      end
    end
    if (!cell_lost[side].exists(key)) pending--;
    exp_cell[side].delete(key);
    delivered[side]++;
    delivered_to[got.data[30:24]]++;
  endtask

  task automatic check_rx_ctrl(int side, rx_ctrl_t ctrl);
    int id;
    id            = int'(ctrl.data[63:32]);
    last_progress = cyc;
    if (!exp_ctrl[side].exists(id)) begin
      fail($sformatf("unexpected or repeated control cell %0d", id));
      return;
    end
    if (clear_crc(CELL_W'(ctrl.data), CTRL_CELL_WORDS) != clear_crc(CELL_W'(exp_ctrl[side][id]), CTRL_CELL_WORDS)) begin
      fail($sformatf("control cell %0d corrupted on delivery", id));
    end
    if (ctrl.link == LOOPBACK_LINK) begin
      if (side != AT_A || lb_ctrl_order.size() == 0 || lb_ctrl_order[0] != id)
        fail("loopback control cell out of order");
      else void'(lb_ctrl_order.pop_front());
    end else begin
      int l;
      l = int'(ctrl.link);
      while (ctrl_order[side][l].size() > 0 && ctrl_order[side][l][0] != id) begin
        if (!ctrl_lost[side].exists(ctrl_order[side][l][0])) fail($sformatf("control cell missing on link %0d", l));
        void'(ctrl_order[side][l].pop_front());
      end
      if (ctrl_order[side][l].size() == 0) fail("control cell arrived on a link it was not sent on");
      else void'(ctrl_order[side][l].pop_front());
    end
    if (!ctrl_lost[side].exists(id)) pending--;
    exp_ctrl[side].delete(id);
    ctrl_delivered[side]++;
  endtask

  // Everything the testbench drives changes just after the clock edge
  always @(posedge clk) begin
    string             reason;
    logic  [LINKS-1:0] up_next;

    // Reset: nothing may be offered or accepted once the reset has reached
    // the flops, and the first cycle after it already carries a beat and a
    // control cell. The units drive their handshakes from flops alone, so in
    // the first cycle of a reset they may still show the old values.
    if (reset_cycles > 0) begin
      reset_cycles--;
      rst_n <= reset_cycles == 0;
    end
    reset_age = rst_n ? 0 : reset_age + 1;
    if (reset_age > 1) begin
      if (beat_ready || a_cell_ready || b_cell_ready || a_ctrl_ready || b_ctrl_ready || x_beat_ready
          || tx_valid != '0 || rx_cell_valid != '0 || rx_ctrl_valid != '0 || lb_valid != '0
          || reach_valid != '0 || x_cell_valid || seg_cell_valid) begin
        fail("a port offered or accepted a transfer in reset");
      end
    end
    if (!rst_n) reset_pools();
    if (!rst_n && reset_cycles == 0 && beat_q.size() > 0) begin
      seg_beat_t stamped;
      beat_valid   <= stamp_beat(beat_q[0], stamped);
      beat         <= stamped;
      a_ctrl_valid <= 1'b1;
      a_ctrl       <= make_ctrl(LINKS);
      for (int side = 0; side < 2; side++) begin
        for (int l = 0; l < LINKS; l++) tx_ready[side][l] <= 1'b1;
      end
    end else if (!rst_n) begin
      tx_ready       <= '0;
      rx_valid       <= '0;
      rx_cell_ready  <= '0;
      rx_ctrl_ready  <= '0;
      beat_valid     <= 1'b0;
      x_beat_valid   <= 1'b0;
      b_cell_valid   <= 1'b0;
      direct_a_valid <= 1'b0;
      a_ctrl_valid   <= 1'b0;
      b_ctrl_valid   <= 1'b0;
    end else begin
      // Wires
      for (int side = 0; side < 2; side++) begin
        for (int l = 0; l < LINKS; l++) begin
          if (link_up[l] && tx_ready[side][l]) ready_cycles[side][l]++;
          if (link_up[l] && tx_valid[side][l] && tx_ready[side][l]) begin
            word_cycles[side][l]++;
            wire_word(side, l, tx_data[side][l]);
          end
        end
      end

      if (type_cooldown > 0) type_cooldown--;

      // Pool returns
      for (int side = 0; side < 2; side++) begin
        for (int p = 0; p < MAX_POOLS; p++) pool_room[side][p] += int'(pool_free[side][p]);
      end
      if (seg_ret_valid) begin
        pool_room[AT_A][seg_ret.pool] += int'(seg_ret.cells);
        seg_returned += longint'(seg_ret.cells);
      end
      age_bursts();
      if (!a_cell_ready) ready_low++;

      // Link drops and returns take effect from the next cycle
      for (int l = 0; l < LINKS; l++) begin
        up_next[l] = link_up[l];
        if (drop_req[l]) begin
          drop_req[l] = 1'b0;
          up_next[l]  = 1'b0;
          drop_link(l);
        end
        if (up_req[l]) begin
          up_req[l]          = 1'b0;
          up_next[l]         = 1'b1;
          reach_due[AT_A][l] = 1'b1;
          reach_due[AT_B][l] = 1'b1;
        end
        link_up[l] <= up_next[l];
      end

      for (int side = 0; side < 2; side++) begin
        for (int l = 0; l < LINKS; l++) begin
          if (hold[side][l] > 0) hold[side][l]--;
          if (reach_on[side][l] && cyc % reach_period == longint'(l * 17)) reach_due[side][l] = 1'b1;
          if (reach_due[side][l] && trk_left[side][l] == 0 && hold[side][l] == 0 && up_next[l]) begin
            bit    [CELL_W-1:0] got;
            line_t              entry;
            got = reach_cell(reach_map[side][l]);
            for (int w = 0; w < CELL_MIN_WORDS; w++) begin
              entry.t    = cyc + 1 + longint'(link_delay[side][l] + w);
              entry.w    = got[WORD_W*w+:WORD_W];
              entry.kind = KIND_REACH;
              entry.tag  = 0;
              line[side][l].push_back(entry);
            end
            hold[side][l]      = CELL_MIN_WORDS;
            reach_due[side][l] = 1'b0;
          end
          tx_ready[side][l] <= up_next[l] && hold[side][l] == 0 && $urandom_range(99) < ready_pct;
          if (up_next[l] && line[side][l].size() > 0 && line[side][l][0].t <= cyc + 1) begin
            rx_valid[side][l] <= 1'b1;
            rx_data[side][l]  <= line[side][l][0].w;
            void'(line[side][l].pop_front());
          end else begin
            rx_valid[side][l] <= 1'b0;
            rx_data[side][l]  <= {4{$urandom()}};
          end
        end
      end

      // Receivers
      for (int side = 0; side < 2; side++) begin
        if (rx_cell_valid[side] && rx_cell_ready[side]) check_rx_cell(side, rx_cell[side]);
        if (rx_ctrl_valid[side] && rx_ctrl_ready[side]) check_rx_ctrl(side, rx_ctrl[side]);
        if (stall_runs) begin
          for (int kind = 0; kind < 2; kind++) begin
            if (run_left[side][kind] == 0) begin
              run_ready[side][kind] = !run_ready[side][kind];
              run_left[side][kind]  = run_ready[side][kind] ? $urandom_range(3 - kind, 1) : $urandom_range(8 + 4 * kind, 1);
            end
            run_left[side][kind]--;
          end
          rx_cell_ready[side] <= run_ready[side][0];
          rx_ctrl_ready[side] <= run_ready[side][1];
        end else begin
          rx_cell_ready[side] <= $urandom_range(99) < rx_ready_pct;
          rx_ctrl_ready[side] <= $urandom_range(99) < rx_ready_pct;
        end
        if (rx_cell_ready[side] && !rx_cell_valid[side]) idle_ready[side][0]++;
        if (rx_ctrl_ready[side] && !rx_ctrl_valid[side] && ctrl_backlog[side] == '1) idle_ready[side][1]++;
        ctrl_backlog[side] = {ctrl_backlog[side][1:0], ctrl_unread[side]};
        discards[side] += $countones(ftx_stats[side].link_down_discard) + 32'(ftx_stats[side].no_route_discard);
        crc_errors[side] += $countones(frx_stats[side].crc_error);
        malformed[side] += $countones(frx_stats[side].malformed);
      end

      // Segmenter A input and output
      if (beat_valid && beat_ready) begin
        model_a.add_beat(beat, DEV_A);
        void'(beat_q.pop_front());
        last_progress = cyc;
      end
      if ((!beat_valid || beat_ready) && beat_q.size() > 0 && $urandom_range(99) >= gap_pct) begin
        seg_beat_t stamped;
        beat_valid <= stamp_beat(beat_q[0], stamped);
        beat       <= stamped;
      end else if (!beat_valid || beat_ready) begin
        beat_valid <= 1'b0;
      end
      if (seg_cell_valid && seg_cell_ready) begin
        reason = model_a.check_cell(seg_cell, DEV_A, epoch[seg_cell.dst_dev[3:0]]);
        if (reason != "") fail({"segmenter A: ", reason});
        expect_cell(seg_cell.data);
        seg_cells++;
      end

      // Lone segmenter
      if (x_beat_valid && x_beat_ready) begin
        model_x.add_beat(x_beat, DEV_A);
        void'(x_beat_q.pop_front());
      end
      if ((!x_beat_valid || x_beat_ready) && x_beat_q.size() > 0) begin
        x_beat_valid <= 1'b1;
        x_beat       <= x_beat_q[0];
      end else if (!x_beat_valid || x_beat_ready) begin
        x_beat_valid <= 1'b0;
      end
      if (x_cell_valid) begin
        reason = model_x.check_cell(x_cell, DEV_A, epoch[x_cell.dst_dev[3:0]]);
        if (reason != "") fail({"lone segmenter: ", reason});
      end

      // Direct cells into transmitter A
      if (direct_a_valid && a_cell_ready && direct_mode) begin
        expect_cell(direct_a_cell.data);
        direct_left--;
      end
      if (!direct_a_valid || a_cell_ready) begin
        direct_a_valid <= 1'b0;
        // A device whose pool is short is passed over for the next one, as
        // pk_buf ends that burst and goes on with the next
        if (ahead_left > 0 && $urandom_range(99) < ahead_pct) begin
          direct_a_valid <= 1'b1;
          direct_a_cell  <= make_cell(AT_A, DEV_A, DEV_W'(ahead_dev), CELL_MAX_WORDS);
          direct_a_pool  <= ahead_pool;
          ahead_left--;
        end else if (packet_left > 0) begin
          direct_a_valid <= 1'b1;
          direct_a_cell  <= make_cell(AT_A, DEV_A, DEV_W'(packet_dev), CELL_MAX_WORDS);
          direct_a_pool  <= packet_pool;
          packet_left--;
        end else if (direct_left > 0 && direct_dev.size() > 0) begin
          int first;
          first = $urandom_range(direct_dev.size() - 1);
          for (int k = 0; k < direct_dev.size(); k++) begin
            int                d;
            logic [POOL_W-1:0] pool;
            d = direct_dev[(first + k) % direct_dev.size()];
            if ((!direct_honour_ready || dev_ready[AT_A][d]) && reserve_packet(AT_A, d, direct_packet[d], pool)) begin
              direct_a_valid <= 1'b1;
              direct_a_cell  <= make_cell(AT_A, DEV_A, DEV_W'(d), CELL_MAX_WORDS);
              direct_a_pool  <= pool;
              packet_left = direct_packet[d] - 1;
              packet_dev  = d;
              packet_pool = pool;
              break;
            end
          end
        end
      end

      // Direct cells into transmitter B
      if (b_cell_valid && b_cell_ready) begin
        expect_cell(b_cell.data);
        b_cells_left--;
      end
      if (!b_cell_valid || b_cell_ready) begin
        b_cell_valid <= 1'b0;
        if (b_cells_left > 0 && $urandom_range(99) < b_cell_pct) begin
          logic [POOL_W-1:0] pool;
          if (reserve_packet(AT_B, int'(DEV_A), 1, pool)) begin
            b_cell_valid <= 1'b1;
            b_cell       <= make_cell(AT_B, DEV_B, DEV_A, $urandom_range(CELL_MAX_WORDS, CELL_MIN_WORDS));
            b_cell_pool  <= pool;
          end
        end
      end

      // Control cells
      if (a_ctrl_valid && a_ctrl_ready) begin
        int side;
        side                                     = (a_ctrl.link == LOOPBACK_LINK) ? AT_A : AT_B;
        exp_ctrl[side][int'(a_ctrl.data[63:32])] = a_ctrl.data;
        pending++;
        if (side == AT_A) begin
          lb_ctrl_order.push_back(int'(a_ctrl.data[63:32]));
          ctrl_src_a[int'(a_ctrl.data[63:32])] = 1'b1;
        end
        a_ctrl_left--;
      end
      if (!a_ctrl_valid || a_ctrl_ready) begin
        a_ctrl_valid <= 1'b0;
        if (a_ctrl_left > 0 && $urandom_range(99) < ctrl_pct) begin
          a_ctrl_valid <= 1'b1;
          a_ctrl       <= make_ctrl(LINKS + 1);
        end
      end
      if (b_ctrl_valid && b_ctrl_ready) begin
        exp_ctrl[AT_A][int'(b_ctrl.data[63:32])] = b_ctrl.data;
        pending++;
        b_ctrl_left--;
      end
      if (!b_ctrl_valid || b_ctrl_ready) begin
        b_ctrl_valid <= 1'b0;
        if (b_ctrl_left > 0 && $urandom_range(99) < ctrl_pct) begin
          b_ctrl_valid <= 1'b1;
          b_ctrl       <= make_ctrl(LINKS);
        end
      end

      if (cyc - last_progress > WATCHDOG) begin
        fail("watchdog: no progress");
        finish_test();
      end
    end
    for (int side = 0; side < 2; side++) begin
      for (int p = 0; p < MAX_POOLS; p++) begin
        pool_open[side][p] <= p < POOLS && pool_room[side][p] >= int'(PKT_CELLS_MAX);
        pool_idle[side][p] <= p < POOLS && pool_room[side][p] == int'(pool_cells(BUILD, p));
        pool_room_q[side][p] <= POOL_ROOM_W'(pool_room[side][p]);
      end
    end
    cyc <= cyc + 1;
  end

  // ---------------------------------------------------------------------------
  // Test steps
  // ---------------------------------------------------------------------------

  task automatic run_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Cells still expected, less those already counted as discarded
  function automatic longint outstanding();
    return pending - longint'(discards[AT_A] + discards[AT_B]);
  endfunction

  // Wait until the generators are done and every cell still expected is in
  // a receiver's hands or accounted for
  task automatic drain(int limit);
    int waited;
    waited        = 0;
    last_progress = cyc;
    while ((beat_q.size() > 0 || beat_valid || b_cells_left > 0 || a_ctrl_left > 0 || b_ctrl_left > 0
            || direct_left > 0 || packet_left > 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    direct_left = 0;
    run_cycles(400);
    while (outstanding() > 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    run_cycles(4 * KEEPALIVE_RESET);
    if (waited >= limit) fail($sformatf("drain did not finish, %0d cells outstanding", outstanding()));
  endtask

  // Every cell is delivered, lost on a wire, or counted as discarded
  task automatic reconcile();
    longint unsigned unsent[2];
    unsent[AT_A] = cut[AT_A];
    unsent[AT_B] = cut[AT_B];
    for (int side = 0; side < 2; side++) begin
      foreach (exp_cell[side][key]) begin
        if (cell_lost[side].exists(key)) continue;
        if (cell_wired[side].exists(key)) fail($sformatf("cell %08x sent but never delivered", key));
        else if ((key >> 21) == int'(DEV_A) && side == AT_A) fail($sformatf("loopback cell %08x never delivered", key));
        else unsent[(side==AT_A)?AT_B : AT_A]++;
      end
      foreach (exp_ctrl[side][id]) begin
        if (ctrl_lost[side].exists(id)) continue;
        if (ctrl_wired[side].exists(id)) fail($sformatf("control cell %0d sent but never delivered", id));
        else if (side == AT_A && ctrl_from_a(id)) fail($sformatf("loopback control cell %0d never delivered", id));
        else unsent[(side==AT_A)?AT_B : AT_A]++;
      end
    end
    check_pools_idle();
    for (int dev = 0; dev < 2; dev++) begin
      if (unsent[dev] != discards[dev]) begin
        fail($sformatf("device %0d: %0d cells never sent, %0d discards counted", dev, unsent[dev], discards[dev]));
      end
    end
  endtask

  function automatic bit ctrl_from_a(int id);
    return ctrl_src_a.exists(id);
  endfunction

  // Once idle, every link has all its credits back
  logic [1:0][LINKS-1:0][LINK_CNT_W-1:0] probe_data_taken;
  logic [1:0][LINKS-1:0][LINK_CNT_W-1:0] probe_ctrl_taken;

  for (genvar l = 0; l < LINKS; l++) begin : g_probe
    assign probe_data_taken[AT_A][l] = u_ftx_a.g_link[l].u_link.data_assigned_r;
    assign probe_data_taken[AT_B][l] = u_ftx_b.g_link[l].u_link.data_assigned_r;
    assign probe_ctrl_taken[AT_A][l] = u_ftx_a.g_link[l].u_link.ctrl_started_r;
    assign probe_ctrl_taken[AT_B][l] = u_ftx_b.g_link[l].u_link.ctrl_started_r;
  end

  task automatic check_credits_idle();
    for (int side = 0; side < 2; side++) begin
      for (int l = 0; l < LINKS; l++) begin
        if (!link_up[l]) continue;
        if (probe_data_taken[side][l] != link_credit[side][l].peer_data_returned) begin
          fail($sformatf("link %0d from device %0d: data credits not all back", l, side));
        end
        if (probe_ctrl_taken[side][l] != link_credit[side][l].peer_ctrl_returned) begin
          fail($sformatf("link %0d from device %0d: control credits not all back", l, side));
        end
      end
    end
  endtask

  // Fraction of ready slots that carried a word toward B over a window
  task automatic measure(int cycles, output real worst);
    longint unsigned ready0[LINKS];
    longint unsigned words0[LINKS];
    for (int l = 0; l < LINKS; l++) begin
      ready0[l] = ready_cycles[AT_B][l];
      words0[l] = word_cycles[AT_B][l];
    end
    run_cycles(cycles);
    worst = 1.0;
    for (int l = 0; l < LINKS; l++) begin
      real use_rate;
      use_rate = real'(word_cycles[AT_B][l] - words0[l]) / real'(ready_cycles[AT_B][l] - ready0[l]);
      if (use_rate < worst) worst = use_rate;
    end
  endtask

  // Announce the device sets on every link and wait until they are learned
  task automatic announce(bit [MAX_DEVICES-1:0] toward_a[LINKS], bit [MAX_DEVICES-1:0] toward_b[LINKS]);
    for (int l = 0; l < LINKS; l++) begin
      reach_map[AT_A][l] = toward_a[l];
      reach_map[AT_B][l] = toward_b[l];
      reach_on[AT_A][l]  = 1'b1;
      reach_on[AT_B][l]  = 1'b1;
      reach_due[AT_A][l] = 1'b1;
      reach_due[AT_B][l] = 1'b1;
    end
    run_cycles(100);
  endtask

  task automatic announce_default();
    bit [MAX_DEVICES-1:0] toward_a[LINKS];
    bit [MAX_DEVICES-1:0] toward_b[LINKS];
    for (int l = 0; l < LINKS; l++) begin
      toward_a[l] = (MAX_DEVICES'(1) << DEV_B) | (MAX_DEVICES'(1) << 3) | (MAX_DEVICES'(1) << 4);
      toward_b[l] = MAX_DEVICES'(1) << DEV_A;
    end
    announce(toward_a, toward_b);
  endtask

  // Random bursts from A's segmenter to B, two more devices behind B, and A
  task automatic queue_traffic(int bursts);
    logic [DEV_W-1:0] dst;
    logic [ TC_W-1:0] tc;
    dst = DEV_B;
    tc  = '0;
    for (int k = 0; k < bursts; k++) begin
      if ($urandom_range(4) != 0) begin
        int pick;
        pick = $urandom_range(9);
        dst  = (pick < 6) ? DEV_B : (pick < 8) ? DEV_W'(3 + pick - 6) : DEV_A;
        tc   = TC_W'($urandom());
      end
      add_burst(beat_q, dst, tc, $urandom_range(5, 1), 0);
    end
  endtask

  task automatic start_side_traffic(int b_cells, int ctrl_cells);
    b_cells_left = b_cells;
    a_ctrl_left  = ctrl_cells;
    b_ctrl_left  = ctrl_cells / 2;
  endtask

  task automatic finish_test();
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $fatal(1, "test %s failed with %0d errors", test_name, errors);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  int int_sizes[2] = '{101, 128};

  task automatic test_seg_rate();
    longint unsigned first_cycle;
    int              cells;
    int              stalls;
    foreach (int_sizes[s]) begin
      for (int k = 0; k < 1000; k++) begin
        add_burst(x_beat_q, DEV_W'(2 + k % (DEVICES - 2)), TC_W'(k / (DEVICES - 2)), 1, int_sizes[s]);
      end
      wait (x_beat_valid);
      first_cycle = 0;
      cells       = 0;
      stalls      = 0;
      while (x_beat_q.size() > 0 || x_beat_valid) begin
        @(posedge clk);
        if (x_beat_valid && !x_beat_ready) stalls++;
        if (x_cell_valid) begin
          if (cells == 0) first_cycle = cyc;
          cells++;
        end
      end
      repeat (20) begin
        @(posedge clk);
        if (x_cell_valid) cells++;
      end
      if (cells != 1000) fail($sformatf("%0d-byte packets gave %0d cells for 1000 packets", int_sizes[s], cells));
      if (stalls != 0) fail($sformatf("%0d-byte packets stalled the input %0d times", int_sizes[s], stalls));
      if (model_x.pending_bytes() != 0) fail("bytes left unpacked");
    end

    // Bursts of one context back to back share cells, so all but the last
    // are full
    begin
      int stream_bytes;
      int full_cells;
      stream_bytes = 0;
      for (int k = 0; k < 500; k++) begin
        int length;
        length = $urandom_range(200, 1);
        add_burst(x_beat_q, DEV_B, 3'd5, 1, length);
        stream_bytes += length + PKT_HDR_BYTES;
      end
      full_cells = model_x.cells;
      while (x_beat_q.size() > 0 || x_beat_valid) @(posedge clk);
      run_cycles(20);
      full_cells = model_x.cells - full_cells;
      if (full_cells != (stream_bytes + CELL_MAX_PAYLOAD - 1) / CELL_MAX_PAYLOAD) begin
        fail($sformatf("%0d stream bytes of one context took %0d cells", stream_bytes, full_cells));
      end
    end
  endtask

  task automatic test_traffic();
    announce_default();
    queue_traffic(150);
    start_side_traffic(1500, 300);
    run_cycles(3000);

    // Receivers held back, so that staging fills and link credits bind
    rx_ready_pct = 10;
    run_cycles(3000);
    rx_ready_pct = 90;

    // Control cells as fast as they are taken
    ctrl_pct     = 100;
    a_ctrl_left  = 400;
    b_ctrl_left  = 400;
    drain(400000);
    reconcile();
    check_credits_idle();
    report();
  endtask

  function automatic void report();
    $display("INFO %s: cells delivered %0d to A and %0d to B, control %0d and %0d, %0d cells packed", test_name,
             delivered[AT_A], delivered[AT_B], ctrl_delivered[AT_A], ctrl_delivered[AT_B], model_a.cells);
  endfunction

  task automatic test_corrupt();
    real use_before;
    real use_after;
    announce_default();
    rx_ready_pct = 100;
    for (int k = 0; k < 12; k++) add_burst(beat_q, DEV_B, TC_W'(k), 4, MAX_PKT_BYTES);
    run_cycles(1500);
    measure(3000, use_before);
    drain(400000);

    queue_traffic(200);
    start_side_traffic(1500, 300);
    corrupt_per_mil = 10;
    run_cycles(6000);
    corrupt_per_mil  = 0;
    corrupt_type_due = 4;
    run_cycles(4000);
    if (corrupt_type_due != 0) fail("start-word corruptions were not all applied");
    drain(400000);
    if (crc_errors[AT_B] < longint'(corrupted[AT_B]) || crc_errors[AT_A] < longint'(corrupted[AT_A])) begin
      fail($sformatf(
           "CRC errors %0d/%0d below corrupted frames %0d/%0d",
           crc_errors[AT_A],
           crc_errors[AT_B],
           corrupted[AT_A],
           corrupted[AT_B]
           ));
    end
    for (int side = 0; side < 2; side++) begin
      if (malformed[side] < longint'(start_hits[side])) fail("malformed frames fewer than start-word corruptions");
    end

    for (int k = 0; k < 12; k++) add_burst(beat_q, DEV_B, TC_W'(k), 4, MAX_PKT_BYTES);
    run_cycles(1500);
    measure(3000, use_after);
    if (use_after < 0.9 || use_after < use_before - 0.03) begin
      fail($sformatf("link use %0.3f after corruption, %0.3f before", use_after, use_before));
    end
    drain(400000);
    reconcile();
    check_credits_idle();
    $display("INFO %s: link use %0.3f before, %0.3f after, %0d and %0d frames corrupted", test_name, use_before,
             use_after, corrupted[AT_B], corrupted[AT_A]);
  endtask

  task automatic test_flap();
    real use_after;
    announce_default();
    queue_traffic(200);
    start_side_traffic(3000, 300);
    for (int k = 0; k < 8; k++) begin
      int l;
      run_cycles($urandom_range(1200, 400));
      l           = $urandom_range(LINKS - 1);
      drop_req[l] = 1'b1;
      run_cycles($urandom_range(400, 20));
      up_req[l] = 1'b1;
    end
    drain(400000);
    for (int k = 0; k < 12; k++) add_burst(beat_q, DEV_B, TC_W'(k), 4, MAX_PKT_BYTES);
    run_cycles(1500);
    measure(3000, use_after);
    if (use_after < 0.9) fail($sformatf("link use %0.3f after link flaps", use_after));
    drain(400000);
    reconcile();
    check_credits_idle();
    $display("INFO %s: link use %0.3f after flaps, %0d and %0d cells discarded", test_name, use_after, discards[AT_A],
             discards[AT_B]);
  endtask

  // A device that loses every link has its queued cells discarded, and the
  // cells behind them keep moving
  task automatic test_no_route();
    bit              [MAX_DEVICES-1:0] toward_a   [LINKS];
    bit              [MAX_DEVICES-1:0] toward_b   [LINKS];
    longint unsigned                   use_before;
    longint unsigned                   link0;
    for (int l = 0; l < LINKS; l++) begin
      toward_a[l] = (MAX_DEVICES'(1) << DEV_B) | (MAX_DEVICES'(1) << 6);
      toward_b[l] = MAX_DEVICES'(1) << DEV_A;
    end
    announce(toward_a, toward_b);
    direct_mode         = 1'b1;
    direct_honour_ready = 1'b0;
    direct_dev          = {int'(DEV_B), 6};
    direct_left         = 1000000;
    run_cycles(2000);

    for (int l = 0; l < LINKS; l++) toward_a[l] = MAX_DEVICES'(1) << DEV_B;
    announce(toward_a, toward_b);
    direct_dev = {int'(DEV_B)};
    run_cycles(400);
    if (dev_ready[AT_A][6] || usable_links[AT_A][6] != '0) fail("unreachable device still ready or usable");
    use_before = delivered_to[6];
    link0      = delivered_to[DEV_B];
    run_cycles(3000);
    if (delivered_to[6] != use_before) fail("cells for an unreachable device still delivered");
    if (delivered_to[DEV_B] - link0 < 300) fail("cells behind the discarded ones did not keep moving");
    if (discards[AT_A] == 0) fail("no cell discarded for the unreachable device");

    // Aging: link 0 stops announcing
    reach_on[AT_A][0] = 1'b0;
    run_cycles(int'(cfg_a.reach_age) + 2 * reach_period);
    if (usable_links[AT_A][DEV_B][0]) fail("silent link 0 did not age out");
    link0 = data_on_link[AT_B][0];
    run_cycles(2000);
    if (data_on_link[AT_B][0] != link0) fail("cells still sprayed on an aged-out link");
    direct_left = 0;
    drain(400000);
    reconcile();
    $display("INFO %s: %0d cells discarded", test_name, discards[AT_A]);
  endtask

  // Devices 2 and 6 of silent_link
  localparam bit [MAX_DEVICES-1:0] PAIR_MASK = (MAX_DEVICES'(1) << DEV_B) | (MAX_DEVICES'(1) << 6);

  function automatic bit pair_on_group();
    return dev_pool[AT_A][DEV_B] == POOL_W'(1) && dev_pool[AT_A][6] == POOL_W'(1);
  endfunction

  function automatic longint unsigned pair_sent(int l);
    return sent_to(DEV_B, l) + sent_to(6, l);
  endfunction

  // Link 3 is up but announces nothing toward A, so it is not live. Devices
  // 2 and 6 behind links 0 to 2 are reached by every live link and must be
  // sprayed from the group pool over those three links.
  task automatic test_silent_link();
    longint unsigned sent_before[LINKS];
    longint unsigned carried    [LINKS];
    longint unsigned total;
    longint unsigned room_sum;
    int              off_group;
    int              settle;
    int              pair       [2] = '{int'(DEV_B), 6};
    for (int l = 0; l < LINKS; l++) begin
      reach_map[AT_B][l] = MAX_DEVICES'(1) << DEV_A;
      reach_on[AT_B][l]  = 1'b1;
      reach_due[AT_B][l] = 1'b1;
      if (l < LINKS - 1) begin
        reach_map[AT_A][l] = PAIR_MASK;
        reach_on[AT_A][l]  = 1'b1;
        reach_due[AT_A][l] = 1'b1;
      end
    end
    run_cycles(100);

    // Devices may take a link pool while the links are first heard
    settle = 0;
    while (!pair_on_group() && settle < 2000) begin
      @(posedge clk);
      settle++;
    end
    foreach (pair[k]) begin
      int d;
      d = pair[k];
      if (usable_links[AT_A][d] != LINKS'((1 << (LINKS - 1)) - 1)) begin
        fail($sformatf("device %0d usable over links %b", d, usable_links[AT_A][d]));
      end
      if (dev_pool[AT_A][d] != POOL_W'(1)) fail($sformatf("device %0d placed on pool %0d, not the group", d, dev_pool[AT_A][d]));
    end

    direct_mode         = 1'b1;
    direct_honour_ready = 1'b1;
    direct_dev          = {int'(DEV_B), 6};
    direct_left         = 1000000;
    run_cycles(1000);

    // Spraying beside the silent link
    for (int l = 0; l < LINKS; l++) sent_before[l] = pair_sent(l);
    room_sum  = 0;
    off_group = 0;
    for (int l = 0; l < LINKS - 1; l++) room_sum -= ready_cycles[AT_B][l];
    repeat (6000) begin
      @(posedge clk);
      if (!pair_on_group()) off_group++;
    end
    for (int l = 0; l < LINKS - 1; l++) room_sum += ready_cycles[AT_B][l];
    total = 0;
    for (int l = 0; l < LINKS; l++) begin
      carried[l] = pair_sent(l) - sent_before[l];
      total += carried[l];
    end
    $display("INFO %s: on the group pool after %0d cycles, cells by link %0d %0d %0d %0d, %0d cells of room on links 0 to 2",
             test_name, settle + 100, carried[0], carried[1], carried[2], carried[3], room_sum / (CELL_MAX_WORDS + 1));
    if (off_group != 0) fail($sformatf("devices 2 and 6 left the group pool in %0d cycles", off_group));
    if (carried[LINKS-1] != 0) fail("cells sent on the silent link");
    for (int l = 0; l < LINKS - 1; l++) begin
      if (real'(carried[l]) < 0.25 * real'(total)) fail($sformatf("link %0d carried %0d of %0d cells", l, carried[l], total));
    end
    if (real'(total) < 0.85 * real'(room_sum) / real'(CELL_MAX_WORDS + 1)) begin
      fail("cells to devices 2 and 6 did not fill links 0 to 2");
    end
    if (discards[AT_A] != 0) fail($sformatf("%0d cells discarded with every device reachable", discards[AT_A]));

    // Once link 3 announces both devices it carries them too
    reach_map[AT_A][LINKS-1] = PAIR_MASK;
    reach_on[AT_A][LINKS-1]  = 1'b1;
    reach_due[AT_A][LINKS-1] = 1'b1;
    run_cycles(100);
    off_group = 0;
    while (!pair_on_group() && off_group < 6000) begin
      @(posedge clk);
      off_group++;
    end
    if (off_group >= 6000) fail("devices 2 and 6 did not return to the group pool once every link reached them");
    for (int l = 0; l < LINKS; l++) sent_before[l] = pair_sent(l);
    run_cycles(2000);
    total = 0;
    for (int l = 0; l < LINKS; l++) begin
      carried[l] = pair_sent(l) - sent_before[l];
      total += carried[l];
    end
    $display("INFO %s: back on the group pool %0d cycles after link 3 announced, then cells by link %0d %0d %0d %0d",
             test_name, off_group + 100, carried[0], carried[1], carried[2], carried[3]);
    if (real'(carried[LINKS-1]) < 0.15 * real'(total)) fail("link 3 carried too few cells once it announced the devices");
    direct_left = 0;
    drain(400000);
    reconcile();
    check_credits_idle();
  endtask

  // Device 5 behind link 3 only, device 2 behind every link
  task automatic test_side_queue();
    bit              [MAX_DEVICES-1:0] toward_a  [LINKS];
    bit              [MAX_DEVICES-1:0] toward_b  [LINKS];
    longint unsigned                   to2;
    longint unsigned                   to5;
    longint unsigned                   ready_sum;
    logic            [           31:0] rdata;
    for (int l = 0; l < LINKS; l++) begin
      toward_a[l] = (MAX_DEVICES'(1) << DEV_B) | ((l == LINKS - 1) ? (MAX_DEVICES'(1) << 5) : '0);
      toward_b[l] = MAX_DEVICES'(1) << DEV_A;
    end
    announce(toward_a, toward_b);

    // Table read of link 3, devices 0 to 31
    table_access(1'b0, 16'((LINKS - 1) << 2), '0, rdata);
    if (rdata != ((32'(1) << DEV_B) | (32'(1) << 5))) fail($sformatf("reach table read %08x", rdata));

    direct_mode         = 1'b1;
    direct_honour_ready = 1'b1;
    direct_dev          = {int'(DEV_B), 5};
    direct_left         = 1000000;
    run_cycles(1000);
    to2       = delivered_to[DEV_B];
    to5       = delivered_to[5];
    ready_sum = 0;
    for (int l = 0; l < LINKS - 1; l++) ready_sum -= ready_cycles[AT_B][l];
    run_cycles(6000);
    for (int l = 0; l < LINKS - 1; l++) ready_sum += ready_cycles[AT_B][l];
    to2 = delivered_to[DEV_B] - to2;
    to5 = delivered_to[5] - to5;
    $display("INFO %s: %0d cells to device 2, %0d to device 5, %0d cells of room on links 0 to 2", test_name, to2, to5,
             ready_sum / (CELL_MAX_WORDS + 1));
    if (real'(to2) < 0.85 * real'(ready_sum) / real'(CELL_MAX_WORDS + 1)) begin
      fail("cells to the fully reachable device held back by the partly reachable one");
    end
    if (to5 == 0) fail("no cell reached the partly reachable device");

    // A pinned link keeps its written column through announcements
    table_access(1'b1, 16'h0000, (32'(1) << DEV_B) | (32'(1) << 5), rdata);
    table_access(1'b1, 16'h0040, 32'd1, rdata);
    run_cycles(3 * reach_period);
    table_access(1'b0, 16'h0000, '0, rdata);
    if (rdata != ((32'(1) << DEV_B) | (32'(1) << 5))) fail($sformatf("pinned column overwritten, reads %08x", rdata));
    table_access(1'b0, 16'h0040, '0, rdata);
    if (rdata != 32'd1) fail("pin flag does not read back");
    table_access(1'b1, 16'h0040, 32'd0, rdata);
    run_cycles(3 * reach_period);
    table_access(1'b0, 16'h0000, '0, rdata);
    if (rdata != (32'(1) << DEV_B)) fail($sformatf("released column not learned again, reads %08x", rdata));
    direct_left = 0;
    drain(400000);
    reconcile();
  endtask

  // Device 5 behind link 3 only, offered far more than its pool holds
  // beside device 2 behind every link. Cells are offered whatever the ready
  // bits say, as by bursts already past the scheduler. The input must take
  // every cell in its cycle, device 5 must be held to its pool and device 2
  // must keep links 0 to 2. Device 5 sends packets of PKT_CELLS_MAX cells,
  // because only a first packet above the burst budget can empty a link pool.
  task automatic setup_partial();
    bit [MAX_DEVICES-1:0] toward_a[LINKS];
    bit [MAX_DEVICES-1:0] toward_b[LINKS];
    for (int l = 0; l < LINKS; l++) begin
      toward_a[l] = (MAX_DEVICES'(1) << DEV_B) | ((l == LINKS - 1) ? (MAX_DEVICES'(1) << 5) : '0);
      toward_b[l] = MAX_DEVICES'(1) << DEV_A;
    end
    announce(toward_a, toward_b);
  endtask

  task automatic test_pool_burst();
    longint unsigned to2;
    longint unsigned to5;
    longint unsigned room_sum;
    longint unsigned low_before;
    int              side_pool;
    int              fewest;
    setup_partial();
    side_pool           = int'(dev_pool[AT_A][5]);
    direct_mode         = 1'b1;
    direct_honour_ready = 1'b0;
    direct_packet[5]    = PKT_CELLS_MAX;
    direct_dev          = {int'(DEV_B), 5, 5, 5, 5, 5, 5, 5};
    direct_left         = 1000000;
    run_cycles(1000);
    if (dev_pool[AT_A][5] != POOL_W'(1 + BUILD.groups + LINKS - 1)) begin
      fail($sformatf("device 5 placed on pool %0d", dev_pool[AT_A][5]));
    end
    side_pool  = int'(dev_pool[AT_A][5]);
    low_before = ready_low;
    to2        = delivered_to[DEV_B];
    to5        = delivered_to[5];
    room_sum   = 0;
    fewest     = pool_room[AT_A][side_pool];
    for (int l = 0; l < LINKS - 1; l++) room_sum -= ready_cycles[AT_B][l];
    repeat (6000) begin
      @(posedge clk);
      if (pool_room[AT_A][side_pool] < fewest) fewest = pool_room[AT_A][side_pool];
    end
    for (int l = 0; l < LINKS - 1; l++) room_sum += ready_cycles[AT_B][l];
    to2 = delivered_to[DEV_B] - to2;
    to5 = delivered_to[5] - to5;
    $display("INFO %s: %0d cells to device 2, %0d to device 5, %0d cells of room on links 0 to 2, input not ready in %0d cycles, device 5's pool down to %0d units of room",
             test_name, to2, to5, room_sum / (CELL_MAX_WORDS + 1), ready_low - low_before, fewest);
    if (ready_low != low_before) fail($sformatf("input not ready in %0d cycles", ready_low - low_before));
    if (fewest > 0) fail("device 5 never filled its pool");
    if (real'(to2) < 0.85 * real'(room_sum) / real'(CELL_MAX_WORDS + 1)) begin
      fail("cells to the fully reachable device held back by the partly reachable one");
    end
    if (to5 == 0) fail("no cell reached the partly reachable device");
    direct_left = 0;
    drain(400000);
    reconcile();
    check_credits_idle();
  endtask

  // Random bursts through the segmenter: every unit reserved comes back as
  // a cell that pk_ftx releases or as surplus from the segmenter
  task automatic test_pool_surplus();
    announce_default();
    queue_traffic(300);
    start_side_traffic(1500, 300);
    drain(400000);
    reconcile();
    check_credits_idle();
    if (seg_reserved != seg_cells + seg_returned) begin
      fail($sformatf("segmenter: %0d units reserved, %0d cells, %0d returned", seg_reserved, seg_cells, seg_returned));
    end
    if (seg_returned == 0) fail("no surplus returned");
    $display("INFO %s: %0d units reserved, %0d cells packed, %0d returned as surplus", test_name, seg_reserved,
             seg_cells, seg_returned);
  endtask

  // Link 3 drops while device 5 has cells queued on it and more reserved on
  // their way. They are discarded, every unit comes back, and the input
  // never waits.
  task automatic test_pool_link_down();
    int              side_pool;
    longint unsigned low_before;
    longint unsigned to2;
    setup_partial();
    side_pool           = int'(dev_pool[AT_A][5]);
    direct_mode         = 1'b1;
    direct_honour_ready = 1'b1;
    direct_dev          = {int'(DEV_B)};
    direct_left         = 1000000;
    run_cycles(500);
    low_before                     = ready_low;
    pool_room[AT_A][side_pool]    -= 40;
    ahead_pool                     = POOL_W'(side_pool);
    ahead_dev                      = 5;
    ahead_pct                      = 10;
    ahead_left                     = 40;
    run_cycles(150);
    drop_req[LINKS-1]              = 1'b1;
    run_cycles(10);
    to2 = delivered_to[DEV_B];
    run_cycles(800);
    if (ahead_left != 0) fail("reserved cells not all handed over");
    if (pool_live[AT_A][side_pool]) fail("pool of a link that is down still live");
    up_req[LINKS-1] = 1'b1;
    run_cycles(1000);
    if (delivered_to[DEV_B] - to2 < 200) fail("device 2 stalled while link 3 was down");
    if (ready_low != low_before) fail($sformatf("input not ready in %0d cycles", ready_low - low_before));
    direct_left = 0;
    drain(400000);
    reconcile();
    $display("INFO %s: %0d cells discarded", test_name, discards[AT_A]);
  endtask

  // Wait until pool p of device A has at most 8 units of room just after a
  // packet of device d
  task automatic wait_filled(int p, int d, int limit);
    int waited;
    waited = 0;
    while (!(pool_room[AT_A][p] <= 8 && last_dev[AT_A][p] == d) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
  endtask

  // Device 5 fills the pool of link 3, its only link, and then becomes
  // reachable over every link. It may not start on the group pool before
  // the cells on link 3 have left, so no cell of one of its contexts ever
  // arrives on a link behind a later one. Its packets of PKT_CELLS_MAX cells
  // fill the pool only just after each pop, so the move starts there.
  task automatic test_pool_move();
    bit              [MAX_DEVICES-1:0] toward_a[LINKS];
    bit              [MAX_DEVICES-1:0] toward_b[LINKS];
    bit                                held;
    longint unsigned                   to5;
    setup_partial();
    check_ctx_order     = 1'b1;
    direct_mode         = 1'b1;
    direct_honour_ready = 1'b0;
    direct_packet[5]    = PKT_CELLS_MAX;
    direct_dev          = {int'(DEV_B), 5, 5, 5};
    direct_left         = 1000000;
    run_cycles(1500);
    wait_filled(1 + BUILD.groups + LINKS - 1, 5, 4000);
    if (pool_room[AT_A][1 + BUILD.groups + LINKS - 1] > 8) fail("device 5 did not fill the pool of its link");
    for (int l = 0; l < LINKS; l++) begin
      toward_a[l] = (MAX_DEVICES'(1) << DEV_B) | (MAX_DEVICES'(1) << 5);
      toward_b[l] = MAX_DEVICES'(1) << DEV_A;
      reach_map[AT_A][l] = toward_a[l];
      reach_due[AT_A][l] = 1'b1;
    end
    held = 1'b0;
    repeat (4000) begin
      @(posedge clk);
      if (dev_pool[AT_A][5] == POOL_W'(POOL_NONE)) begin
        held = 1'b1;
        if (dev_ready[AT_A][5]) fail("device 5 ready while it leaves its link pool");
      end
    end
    if (!held) fail("device 5 moved off its link pool with cells queued there");
    if (dev_pool[AT_A][5] != POOL_W'(1)) fail($sformatf("device 5 placed on pool %0d, not the group", dev_pool[AT_A][5]));
    to5 = delivered_to[5];
    run_cycles(2000);
    if (delivered_to[5] == to5) fail("device 5 received nothing on the group pool");
    direct_left = 0;
    drain(400000);
    reconcile();
    $display("INFO %s: %0d cells to device 5", test_name, delivered_to[5]);
  endtask

  // Largest time by which a cell to skew_dev left after a later cell of its
  // context, in cycles
  function automatic longint worst_skew();
    longint worst;
    worst = 0;
    foreach (sent_at[ctx]) begin
      longint unsigned later;
      int              seq;
      later = '1;
      if (!sent_at[ctx].last(seq)) continue;
      do begin
        if (sent_at[ctx][seq] > later && longint'(sent_at[ctx][seq] - later) > worst) begin
          worst = longint'(sent_at[ctx][seq] - later);
        end
        if (sent_at[ctx][seq] < later) later = sent_at[ctx][seq];
      end while (sent_at[ctx].prev(seq));
    end
    return worst;
  endfunction

  // Cells to device d by link over a window
  function automatic longint unsigned sent_to(int d, int l);
    return dev_on_link[AT_B][d][l];
  endfunction

  task automatic wait_group(int first, int last);
    bit all;
    do begin
      @(posedge clk);
      all = 1'b1;
      for (int d = first; d <= last; d++) if (dev_pool[AT_A][d] != POOL_W'(1)) all = 1'b0;
    end while (!all);
  endtask

  // Devices 3 to 14 behind every link, then link 1 stops announcing them
  // all at once. They are placed on the other links in one cycle and must
  // spread over them rather than all take one.
  task automatic test_pool_plane();
    bit              [MAX_DEVICES-1:0] toward_a  [LINKS];
    bit              [MAX_DEVICES-1:0] toward_b  [LINKS];
    bit              [MAX_DEVICES-1:0] dropped;
    int                                placed    [LINKS];
    longint unsigned                   carried   [LINKS];
    longint unsigned                   total;
    int                                used;
    int                                most;
    dropped = '0;
    for (int d = 3; d <= 14; d++) dropped[d] = 1'b1;
    for (int l = 0; l < LINKS; l++) begin
      toward_a[l] = (MAX_DEVICES'(1) << DEV_B) | dropped;
      toward_b[l] = MAX_DEVICES'(1) << DEV_A;
    end
    announce(toward_a, toward_b);

    // Links announce one after the other, so devices are first placed on
    // the first link heard and go back to the group once it has drained
    fork
      wait_group(3, 14);
      run_cycles(6000);
    join_any
    disable fork;
    for (int d = 3; d <= 14; d++) if (dev_pool[AT_A][d] != POOL_W'(1)) fail($sformatf("device %0d not on the group pool", d));

    direct_mode         = 1'b1;
    direct_honour_ready = 1'b1;
    direct_dev          = {int'(DEV_B)};
    for (int d = 3; d <= 14; d++) direct_dev.push_back(d);
    direct_left = 1000000;
    run_cycles(1000);

    // The placement is read in the cycle in which the devices leave the
    // group pool, before any move
    reach_map[AT_A][1] = MAX_DEVICES'(1) << DEV_B;
    reach_due[AT_A][1] = 1'b1;
    fork
      begin
        bit left;
        do begin
          @(posedge clk);
          left = 1'b1;
          for (int d = 3; d <= 14; d++) if (dev_pool[AT_A][d] == POOL_W'(1)) left = 1'b0;
        end while (!left);
      end
      run_cycles(400);
    join_any
    disable fork;
    for (int l = 0; l < LINKS; l++) placed[l] = 0;
    for (int d = 3; d <= 14; d++) begin
      int p;
      p = int'(dev_pool[AT_A][d]) - 1 - int'(BUILD.groups);
      if (p < 0 || p >= LINKS || p == 1) fail($sformatf("device %0d placed on pool %0d", d, dev_pool[AT_A][d]));
      else placed[p]++;
    end
    used = 0;
    most = 0;
    for (int l = 0; l < LINKS; l++) begin
      if (placed[l] > 0) used++;
      if (placed[l] > most) most = placed[l];
    end
    $display("INFO %s: devices per link %0d %0d %0d %0d", test_name, placed[0], placed[1], placed[2], placed[3]);
    if (used < 3 || most > 6) fail("devices dropped by one link were not spread over the others");

    // Group cells already given to link 1 still leave there
    run_cycles(100);
    for (int l = 0; l < LINKS; l++) begin
      carried[l] = 0;
      for (int d = 3; d <= 14; d++) carried[l] += sent_to(d, l);
    end
    run_cycles(4000);
    total = 0;
    for (int l = 0; l < LINKS; l++) begin
      longint unsigned after;
      after = 0;
      for (int d = 3; d <= 14; d++) after += sent_to(d, l);
      carried[l] = after - carried[l];
      total += carried[l];
    end
    $display("INFO %s: cells to devices 3 to 14 by link %0d %0d %0d %0d", test_name, carried[0], carried[1], carried[2],
             carried[3]);
    if (carried[1] != 0) fail("cells sent on the link that no longer reaches their devices");
    foreach (carried[l]) begin
      if (l != 1 && real'(carried[l]) < 0.15 * real'(total)) fail($sformatf("link %0d carried too few side cells", l));
    end
    direct_left = 0;
    drain(400000);
    reconcile();
  endtask

  // Device 5 behind links 2 and 3 only, offered more than one link carries
  // in packets of 7 cells (1,500 bytes), three to a burst. It must move
  // between the two pools and get nearly both links' room.
  task automatic test_pool_spread();
    bit              [MAX_DEVICES-1:0] toward_a [LINKS];
    bit              [MAX_DEVICES-1:0] toward_b [LINKS];
    longint unsigned                   to5;
    longint unsigned                   room_sum;
    longint                            skew;
    for (int l = 0; l < LINKS; l++) begin
      toward_a[l] = (MAX_DEVICES'(1) << DEV_B) | ((l >= 2) ? (MAX_DEVICES'(1) << 5) : '0);
      toward_b[l] = MAX_DEVICES'(1) << DEV_A;
    end
    announce(toward_a, toward_b);
    check_ctx_order     = 1'b1;
    skew_dev            = 5;
    direct_mode         = 1'b1;
    direct_honour_ready = 1'b1;
    direct_packet[5]    = packet_cells(1500);
    direct_dev          = {5};
    direct_left         = 1000000;
    run_cycles(1500);
    to5      = delivered_to[5];
    room_sum = 0;
    for (int l = 2; l < LINKS; l++) room_sum -= ready_cycles[AT_B][l];
    run_cycles(8000);
    for (int l = 2; l < LINKS; l++) room_sum += ready_cycles[AT_B][l];
    to5  = delivered_to[5] - to5;
    skew = worst_skew();
    $display("INFO %s: %0d cells to device 5 of %0d cells of room on links 2 and 3 (%0d and %0d sent), worst skew %0d cycles",
             test_name, to5, room_sum / (CELL_MAX_WORDS + 1), sent_to(5, 2), sent_to(5, 3), skew);
    if (real'(to5) < 0.85 * real'(room_sum) / real'(CELL_MAX_WORDS + 1)) begin
      fail("device 5 did not get the room of both its links");
    end
    if (skew > 600) fail($sformatf("a cell left %0d cycles after a later cell of its context", skew));
    direct_left = 0;
    drain(400000);
    reconcile();
  endtask

  // Devices 5 and 6 fill the pool of link 2, their only link, and then
  // link 3 also reaches device 5. Device 5 must move to link 3, but not
  // before its cells on link 2 are within SKEW_CELLS of the front, so no
  // cell of its contexts leaves more than 600 cycles after a later one.
  // Both send packets of PKT_CELLS_MAX cells, and link 3 is announced just
  // after a packet of device 5 has filled the pool, so that its last cell
  // on link 2 is far back.
  task automatic test_pool_skew();
    bit              [MAX_DEVICES-1:0] toward_a [LINKS];
    bit              [MAX_DEVICES-1:0] toward_b [LINKS];
    longint                            skew;
    for (int l = 0; l < LINKS; l++) begin
      toward_a[l] = (MAX_DEVICES'(1) << DEV_B) | ((l == 2) ? ((MAX_DEVICES'(1) << 5) | (MAX_DEVICES'(1) << 6)) : '0);
      toward_b[l] = MAX_DEVICES'(1) << DEV_A;
    end
    announce(toward_a, toward_b);
    check_ctx_order     = 1'b1;
    skew_dev            = 5;
    direct_mode         = 1'b1;
    direct_honour_ready = 1'b1;
    direct_packet[5]    = PKT_CELLS_MAX;
    direct_packet[6]    = PKT_CELLS_MAX;
    direct_dev          = {5, 6};
    direct_left         = 1000000;
    run_cycles(1500);
    wait_filled(1 + BUILD.groups + 2, 5, 6000);
    if (pool_room[AT_A][1 + BUILD.groups + 2] > 8) fail("devices 5 and 6 did not fill the pool of link 2");

    reach_map[AT_A][3] = reach_map[AT_A][3] | (MAX_DEVICES'(1) << 5);
    reach_due[AT_A][3] = 1'b1;
    run_cycles(5000);
    skew = worst_skew();
    $display("INFO %s: device 5 cells on link 2 %0d, on link 3 %0d, worst skew %0d cycles", test_name, sent_to(5, 2),
             sent_to(5, 3), skew);
    if (sent_to(5, 3) == 0) fail("device 5 never moved to link 3");
    if (skew > 600) fail($sformatf("a cell left %0d cycles after a later cell of its context", skew));
    direct_left = 0;
    drain(400000);
    reconcile();
  endtask

  // Device 5 behind links 1, 2 and 3, offered more than one link carries.
  // Device 6 behind link 2 only keeps that pool at FILL_LEVEL cells, a cell
  // or two below the level at which device 5 is held, while the link that
  // device 5 left last is nearly empty. A held device must move to the link
  // with the fewest cells and wait there until the move is safe, so it never
  // takes link 2 while another of its links holds fewer cells. Occupancies
  // are those of the testbench's pools, kept over HISTORY cycles because the
  // unit decides on registered ones.
  task automatic test_pool_fewest();
    localparam int FILL_LEVEL = 15;
    localparam int HISTORY    = 8;
    localparam int SLACK      = 2;
    bit              [MAX_DEVICES-1:0] toward_a   [LINKS];
    bit              [MAX_DEVICES-1:0] toward_b   [LINKS];
    int                                occ_hist   [HISTORY][LINKS];
    int                                fill_pool;
    int                                from_link;
    int                                held_at;
    int                                better_cycles;
    int                                holds;
    int                                moves;
    int                                waits;
    int                                wrong;
    int                                longest;
    logic            [    POOL_W-1:0] last_pool;
    longint unsigned                   sent_before[LINKS];
    longint                            skew;
    for (int l = 0; l < LINKS; l++) begin
      toward_a[l] = (MAX_DEVICES'(1) << DEV_B) | ((l >= 1) ? (MAX_DEVICES'(1) << 5) : '0)
                    | ((l == 2) ? (MAX_DEVICES'(1) << 6) : '0);
      toward_b[l] = MAX_DEVICES'(1) << DEV_A;
    end
    announce(toward_a, toward_b);
    fill_pool = 1 + int'(BUILD.groups) + 2;
    if (int'(dev_pool[AT_A][6]) != fill_pool) fail($sformatf("device 6 placed on pool %0d", dev_pool[AT_A][6]));

    check_ctx_order     = 1'b1;
    skew_dev            = 5;
    direct_mode         = 1'b1;
    direct_honour_ready = 1'b1;
    direct_packet[5]    = packet_cells(1500);
    direct_dev          = {5};
    direct_left         = 1000000;
    ahead_dev           = 6;
    ahead_pool          = POOL_W'(fill_pool);
    ahead_pct           = 100;
    for (int k = 0; k < HISTORY; k++) begin
      for (int l = 0; l < LINKS; l++) occ_hist[k][l] = 0;
    end
    for (int l = 0; l < LINKS; l++) sent_before[l] = sent_to(5, l);

    from_link     = -1;
    held_at       = 0;
    better_cycles = 0;
    holds         = 0;
    moves         = 0;
    waits         = 0;
    wrong         = 0;
    longest       = 0;
    last_pool     = dev_pool[AT_A][5];
    for (int t = 0; t < 12000; t++) begin
      logic [POOL_W-1:0] pool;
      @(posedge clk);

      // Level of link 2, one cell at a time
      if (ahead_left == 0 && int'(pool_cells(BUILD, fill_pool)) - pool_room[AT_A][fill_pool] < FILL_LEVEL) begin
        pool_room[AT_A][fill_pool]--;
        ahead_left = 1;
      end

      for (int k = HISTORY - 1; k > 0; k--) occ_hist[k] = occ_hist[k-1];
      for (int l = 0; l < LINKS; l++) begin
        int p;
        p              = 1 + int'(BUILD.groups) + l;
        occ_hist[0][l] = int'(pool_cells(BUILD, p)) - pool_room[AT_A][p];
      end

      // Holds and moves of device 5
      pool = dev_pool[AT_A][5];
      if (pool != last_pool) begin
        if (pool == POOL_W'(POOL_NONE)) begin
          from_link     = int'(last_pool) - 1 - int'(BUILD.groups);
          held_at       = t;
          better_cycles = 0;
          holds++;
        end else if (last_pool == POOL_W'(POOL_NONE) && from_link >= 0) begin
          int to_link;
          to_link = int'(pool) - 1 - int'(BUILD.groups);
          if (t - held_at > longest) longest = t - held_at;
          if (to_link != from_link) begin
            moves++;
            if (to_link != 2 && better_cycles > 0) waits++;
            for (int n = 1; n < LINKS; n++) begin
              int least;
              if (n == from_link || n == to_link) continue;
              least = occ_hist[0][to_link] - occ_hist[0][n];
              for (int k = 1; k < HISTORY; k++) begin
                if (occ_hist[k][to_link] - occ_hist[k][n] < least) least = occ_hist[k][to_link] - occ_hist[k][n];
              end
              if (least > SLACK) begin
                wrong++;
                fail($sformatf("device 5 moved from link %0d to link %0d, which held %0d cells more than link %0d",
                               from_link, to_link, least, n));
              end
            end
          end
          from_link = -1;
        end
      end
      if (pool == POOL_W'(POOL_NONE) && from_link >= 0 && occ_hist[0][2] + 1 <= occ_hist[0][from_link]) begin
        better_cycles++;
      end
      last_pool = pool;
    end
    skew = worst_skew();
    $display("INFO %s: %0d holds, %0d moves, %0d waits beside a better link 2, longest hold %0d cycles, device 5 cells on links 1 to 3 %0d %0d %0d, worst skew %0d cycles",
             test_name, holds, moves, waits, longest, sent_to(5, 1) - sent_before[1], sent_to(5, 2) - sent_before[2],
             sent_to(5, 3) - sent_before[3], skew);
    if (waits < 3) fail($sformatf("device 5 waited for the emptiest link only %0d times beside a better link 2", waits));
    if (skew > 600) fail($sformatf("a cell left %0d cycles after a later cell of its context", skew));
    direct_left = 0;
    wait (ahead_left == 0);
    drain(400000);
    reconcile();
  endtask

  // Receivers that stall in runs of 1 to 8 cycles (control 1 to 12). Data
  // cells arrive faster than they are taken, so staging stays full and every
  // cycle in which the receiver is ready must carry a cell.
  task automatic test_rx_stall();
    longint unsigned idle_before[2];
    longint unsigned delivered_before;
    longint unsigned ctrl_before;
    announce_default();
    stall_runs          = 1'b1;
    direct_mode         = 1'b1;
    direct_honour_ready = 1'b0;
    direct_dev          = {int'(DEV_A)};
    direct_left         = 1000000;
    b_cell_pct          = 0;
    ctrl_pct            = 100;
    start_side_traffic(1000000, 1000000);
    run_cycles(2000);

    for (int kind = 0; kind < 2; kind++) idle_before[kind] = idle_ready[AT_A][kind];
    delivered_before = delivered[AT_A];
    ctrl_before      = ctrl_delivered[AT_A];
    run_cycles(6000);
    if (idle_ready[AT_A][0] != idle_before[0]) begin
      fail($sformatf("%0d ready cycles without a data cell", idle_ready[AT_A][0] - idle_before[0]));
    end
    if (idle_ready[AT_A][1] != idle_before[1]) begin
      fail($sformatf("%0d ready cycles without a control cell", idle_ready[AT_A][1] - idle_before[1]));
    end
    $display("INFO %s: %0d cells and %0d control cells delivered to A in 6000 cycles of stalls", test_name,
             delivered[AT_A] - delivered_before, ctrl_delivered[AT_A] - ctrl_before);

    direct_left  = 0;
    b_cells_left = 0;
    a_ctrl_left  = 0;
    b_ctrl_left  = 0;
    stall_runs   = 1'b0;
    drain(400000);
    reconcile();
    check_credits_idle();
  endtask

  // A core reset of both devices in mid-traffic forfeits everything in
  // flight, and traffic afterwards is checked from scratch
  function automatic void clear_scoreboard();
    for (int side = 0; side < 2; side++) begin
      exp_cell[side].delete();
      cell_lost[side].delete();
      cell_wired[side].delete();
      exp_ctrl[side].delete();
      ctrl_lost[side].delete();
      ctrl_wired[side].delete();
      discards[side]   = 0;
      crc_errors[side] = 0;
      malformed[side]  = 0;
      cut[side]        = 0;
      for (int l = 0; l < LINKS; l++) begin
        ctx_seen[side][l].delete();
        cell_order[side][l].delete();
        ctrl_order[side][l].delete();
        line[side][l].delete();
        trk_left[side][l]  = 0;
        taint[side][l]     = 0;
        hold[side][l]      = 0;
        reach_due[side][l] = 1'b0;
      end
      for (int c = 0; c < MAX_DEVICES * CLASSES; c++) gen_seq[side][c] = 0;
    end
    lb_order.delete();
    lb_ctrl_order.delete();
    ctrl_src_a.delete();
    beat_q.delete();
    pending      = 0;
    b_cells_left = 0;
    a_ctrl_left  = 0;
    b_ctrl_left  = 0;
    model_a      = new("a");
  endfunction

  task automatic test_reset();
    announce_default();
    queue_traffic(60);
    start_side_traffic(600, 100);
    run_cycles($urandom_range(3000, 1500));

    reset_cycles = 6;
    run_cycles(3);
    clear_scoreboard();
    add_burst(beat_q, DEV_B, 3'd1, 1, 300);
    a_ctrl_left = 1;
    wait (rst_n);
    @(posedge clk);

    announce_default();
    queue_traffic(60);
    start_side_traffic(600, 100);
    drain(400000);
    reconcile();
    check_credits_idle();
    report();
  endtask

  // After a peer reset the contexts of that device start again at zero
  task automatic test_peer_reset();
    for (int k = 0; k < 40; k++) add_burst(x_beat_q, DEV_W'(3 + k % 2), TC_W'(k), $urandom_range(3, 1), 0);
    while (x_beat_q.size() > 0 || x_beat_valid) @(posedge clk);
    run_cycles(20);
    x_peer_reset_valid <= 1'b1;
    x_peer_reset_dev   <= DEV_W'(3);
    @(posedge clk);
    x_peer_reset_valid <= 1'b0;
    model_x.reset_device(DEV_W'(3));
    for (int k = 0; k < 40; k++) add_burst(x_beat_q, DEV_W'(3 + k % 2), TC_W'(k), $urandom_range(3, 1), 0);
    // Packets dequeued after the reset carry the device's new generation
    foreach (x_beat_q[k]) if (x_beat_q[k].dst_dev == DEV_W'(3)) x_beat_q[k].gen = VOQ_GEN_W'(1);
    while (x_beat_q.size() > 0 || x_beat_valid) @(posedge clk);
    run_cycles(20);
    if (model_x.pending_bytes() != 0) fail("bytes left unpacked");
    $display("INFO %s: %0d cells checked", test_name, model_x.cells);
  endtask

  // One table access, answer within 16 cycles
  task automatic table_access(bit write, logic [15:0] addr, logic [31:0] wdata, output logic [31:0] rdata);
    bit answered;
    tbl_req   <= '{write: write, table_id: TBL_REACH, addr: addr, wdata: wdata};
    tbl_valid <= 1'b1;
    @(posedge clk);
    tbl_valid <= 1'b0;
    answered = 1'b0;
    rdata    = '0;
    repeat (16) begin
      @(posedge clk);
      if (tbl_rsp_a.valid) begin
        if (answered) fail("two answers to one table access");
        answered = 1'b1;
        rdata    = tbl_rsp_a.rdata;
      end
    end
    if (!answered) fail("no answer to a table access");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "traffic";
    model_a             = new("a");
    model_x             = new("x");
    ready_pct           = 65;
    rx_ready_pct        = 90;
    gap_pct             = 10;
    corrupt_per_mil     = 0;
    corrupt_type_due    = 0;
    reach_period        = 256;
    ctrl_pct            = 5;
    b_cell_pct          = 30;
    b_cells_left        = 0;
    a_ctrl_left         = 0;
    b_ctrl_left         = 0;
    direct_left         = 0;
    direct_mode         = 1'b0;
    direct_honour_ready = 1'b1;
    stall_runs          = 1'b0;
    next_ctrl_id        = 1;
    seg_returned        = 0;
    check_ctx_order     = 1'b0;
    seg_reserved        = 0;
    seg_cells           = 0;
    ahead_pct           = 100;
    ready_low           = 0;
    seg_pool            = 0;
    skew_dev            = -1;
    reset_pools();
    tbl_valid           = 1'b0;
    tbl_req             = '0;
    for (int side = 0; side < 2; side++) begin
      corrupted[side]      = 0;
      delivered[side]      = 0;
      ctrl_delivered[side] = 0;
      discards[side]       = 0;
      crc_errors[side]     = 0;
      malformed[side]      = 0;
      cut[side]            = 0;
      start_hits[side]     = 0;
      for (int kind = 0; kind < 2; kind++) begin
        run_ready[side][kind]  = 1'b0;
        run_left[side][kind]   = 0;
        idle_ready[side][kind] = 0;
        ctrl_backlog[side]     = '0;
      end
      for (int l = 0; l < LINKS; l++) begin
        link_delay[side][l]   = $urandom_range(20, 1);
        trk_left[side][l]     = 0;
        hold[side][l]         = 0;
        taint[side][l]        = 0;
        reach_due[side][l]    = 1'b0;
        reach_on[side][l]     = 1'b0;
        ready_cycles[side][l] = 0;
        word_cycles[side][l]  = 0;
        data_on_link[side][l] = 0;
        for (int d = 0; d < 16; d++) dev_on_link[side][d][l] = 0;
      end
      for (int c = 0; c < MAX_DEVICES * CLASSES; c++) gen_seq[side][c] = 0;
    end
    for (int d = 0; d < MAX_DEVICES; d++) delivered_to[d] = 0;
    for (int d = 0; d < DEVICES; d++) direct_packet[d] = 1;
    for (int d = 0; d < DEVICES; d++) epoch[d] = EPOCH_W'(d);

    cfg_a                   = '0;
    cfg_a.dev_id            = DEV_A;
    cfg_a.keepalive         = KEEPALIVE_RESET;
    cfg_a.link_data_credits = LINK_DATA_CRED_RESET;
    cfg_a.link_ctrl_credits = LINK_CTRL_CRED_RESET;
    cfg_a.spray_threshold   = SPRAY_THRESHOLD_RESET;
    cfg_a.reach_age         = 16'd1500;
    cfg_a.mesh_peer[0]      = DEV_B;
    cfg_b                   = cfg_a;
    cfg_b.dev_id            = DEV_B;
    cfg_b.mesh_peer[0]      = DEV_A;

    rst_n                   = 1'b0;
    reset_cycles            = 10;
    wait (rst_n);
    @(posedge clk);

    case (test_name)
      "seg_rate":   test_seg_rate();
      "traffic":    test_traffic();
      "corrupt":    test_corrupt();
      "flap":       test_flap();
      "no_route":   test_no_route();
      "side_queue": test_side_queue();
      "reset":      test_reset();
      "rx_stall":   test_rx_stall();
      "peer_reset": test_peer_reset();
      "pool_burst": test_pool_burst();
      "pool_surplus": test_pool_surplus();
      "pool_link_down": test_pool_link_down();
      "pool_move": test_pool_move();
      "pool_plane": test_pool_plane();
      "pool_spread": test_pool_spread();
      "pool_skew": test_pool_skew();
      "pool_fewest": test_pool_fewest();
      "silent_link": test_silent_link();
      default:      fail({"unknown test ", test_name});
    endcase
    finish_test();
  end

endmodule
