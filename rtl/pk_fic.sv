// =============================================================================
// pk_fic.sv : Pukaki-FIC fabric interface controller top level
// =============================================================================

module pk_fic
  import pk_pkg::*;
#(
  parameter int unsigned  TOPOLOGY = TOPO_FABRIC,
  parameter int unsigned  PROFILE  = PROFILE_FULL,
  localparam build_t      BUILD    = make_build(topology_e'(TOPOLOGY), profile_e'(PROFILE)),
  localparam int unsigned LINKS    = BUILD.links
) (
  input  logic                        i_clk,
  input  logic                        i_rst_n,

  // Host ingress stream
  input  logic                        i_ing_tvalid,
  output logic                        o_ing_tready,
  input  logic [BEAT_W-1:0]           i_ing_tdata,
  input  logic [BEAT_BYTES-1:0]       i_ing_tkeep,
  input  logic                        i_ing_tlast,
  input  logic [ING_TUSER_W-1:0]      i_ing_tuser,

  // Host egress stream
  output logic                        o_egr_tvalid,
  input  logic                        i_egr_tready,
  output logic [BEAT_W-1:0]           o_egr_tdata,
  output logic [BEAT_BYTES-1:0]       o_egr_tkeep,
  output logic                        o_egr_tlast,
  output logic [EGR_TUSER_W-1:0]      o_egr_tuser,
  input  logic [EGR_PORTS-1:0]        i_egr_xoff,

  // Fabric links
  output logic [LINKS-1:0][WORD_W-1:0] o_tx_data,
  output logic [LINKS-1:0]            o_tx_valid,
  input  logic [LINKS-1:0]            i_tx_ready,
  input  logic [LINKS-1:0]            i_link_up,
  input  logic [LINKS-1:0][WORD_W-1:0] i_rx_data,
  input  logic [LINKS-1:0]            i_rx_valid,

  // Registers
  input  logic                        i_pclk,
  input  logic                        i_presetn,
  input  logic                        i_psel,
  input  logic                        i_penable,
  input  logic                        i_pwrite,
  input  logic [APB_ADDR_W-1:0]       i_paddr,
  input  logic [31:0]                 i_pwdata,
  input  logic [3:0]                  i_pstrb,
  input  logic [2:0]                  i_pprot,
  output logic [31:0]                 o_prdata,
  output logic                        o_pready,
  output logic                        o_pslverr,
  output logic                        o_irq
);

  localparam int unsigned DEVICES = BUILD.devices;

  // ---------------------------------------------------------------------------
  // Registers and tables
  // ---------------------------------------------------------------------------

  regs_cfg_t        cfg;
  regs_cmd_t        cmd;
  logic             tbl_valid;
  tbl_req_t         tbl_req;
  tbl_rsp_t         tbl_rsp;
  tbl_rsp_t         ing_rx_tbl_rsp;
  tbl_rsp_t         voq_tbl_rsp;
  tbl_rsp_t         ftx_tbl_rsp;

  ing_rx_stats_t    ing_rx_stats;
  buf_stats_t       buf_stats;
  voq_stats_t       voq_stats;
  ing_sched_stats_t ing_sched_stats;
  seg_stats_t       seg_stats;
  ftx_stats_t       ftx_stats;
  frx_stats_t       frx_stats;
  reo_stats_t       reo_stats;
  egr_sched_stats_t egr_sched_stats;
  ctl_stats_t       ctl_stats;
  egr_tx_stats_t    egr_tx_stats;

  // Only the owner of a table answers, so the responses are merged by OR
  assign tbl_rsp = ing_rx_tbl_rsp | voq_tbl_rsp | ftx_tbl_rsp;

  // ---------------------------------------------------------------------------
  // Host and link handshakes
  // ---------------------------------------------------------------------------

  logic             ing_tready;
  logic             egr_tvalid;
  logic [LINKS-1:0] tx_valid;

  // The unit outputs come from flops, which a synchronous reset clears only
  // at its first edge. The external handshakes are gated here so that they
  // are low in every cycle of reset, that first edge included.
  assign o_ing_tready = i_rst_n && ing_tready;
  assign o_egr_tvalid = i_rst_n && egr_tvalid;
  assign o_tx_valid   = i_rst_n ? tx_valid : '0;

  // ---------------------------------------------------------------------------
  // Ingress channels
  // ---------------------------------------------------------------------------

  logic             buf_wr_valid;
  logic             buf_wr_ready;
  buf_wr_t          buf_wr;
  logic             buf_wr_done_valid;
  buf_wr_done_t     buf_wr_done;
  logic [PAGE_W:0]  free_pages;
  logic [DESC_W:0]  free_descs;
  logic             page_rel_valid;
  page_rel_t        page_rel;
  logic             enq_valid;
  logic             enq_ready;
  enq_req_t         enq;
  logic             desc_valid;
  logic             desc_ready;
  desc_enq_t        desc;
  logic             burst_req_valid;
  logic             burst_req_ready;
  burst_req_t       burst_req;
  logic             burst_valid;
  logic             burst_ready;
  burst_t           burst;
  logic             burst_rpt_valid;
  burst_rpt_t       burst_rpt;
  logic             elig_valid;
  elig_evt_t        elig;
  logic             seg_beat_valid;
  logic             seg_beat_ready;
  seg_beat_t        seg_beat;

  // ---------------------------------------------------------------------------
  // Cell, link and egress channels
  // ---------------------------------------------------------------------------

  logic                         seg_cell_valid;
  logic                         seg_cell_ready;
  cell_t                        seg_cell;
  logic                         ctrl_tx_valid;
  logic                         ctrl_tx_ready;
  ctrl_cell_t                   ctrl_tx;
  logic                         lb_valid;
  lb_cell_t                     lb_cell;
  logic                         lb_data_return;
  logic                         lb_ctrl_return;
  link_credit_t [LINKS-1:0]     link_credit;
  logic                         reach_valid;
  reach_upd_t                   reach;
  logic [DEVICES-1:0][LINKS-1:0] usable_links;
  logic [DEVICES-1:0]           dev_ready;

  // Cell pools
  logic [DEVICES-1:0][POOL_W-1:0] dev_pool;
  logic [MAX_POOLS-1:0]           pool_live;
  logic [MAX_POOLS-1:0][1:0]      pool_free;
  logic [MAX_POOLS-1:0]           pool_open;
  logic [MAX_POOLS-1:0]           pool_idle;
  logic [MAX_POOLS-1:0][POOL_ROOM_W-1:0] pool_room;
  logic [MAX_POOLS-1:0]           pool_owner_valid;
  logic [MAX_POOLS-1:0][DEV_W-1:0] pool_owner;
  logic                           pool_ret_valid;
  pool_ret_t                      pool_ret;
  logic [POOL_W-1:0]              seg_cell_pool;
  logic                         rx_cell_valid;
  logic                         rx_cell_ready;
  rx_cell_t                     rx_cell;
  logic                         rx_ctrl_valid;
  logic                         rx_ctrl_ready;
  rx_ctrl_t                     rx_ctrl;
  logic                         egr_beat_valid;
  logic                         egr_beat_ready;
  egr_beat_t                    egr_beat;
  logic [EGR_PORTS-1:0][OCC_W-1:0] port_occupancy;
  logic [SLOT_W:0]              reo_free_slots;
  logic                         egr_arrival_valid;
  egr_arrival_t                 egr_arrival;

  // ---------------------------------------------------------------------------
  // Control plane channels
  // ---------------------------------------------------------------------------

  logic                         voq_to_ctl_valid;
  logic                         voq_to_ctl_ready;
  peer_msg_t                    voq_to_ctl;
  logic                         ctl_to_voq_valid;
  logic                         ctl_to_voq_ready;
  peer_msg_t                    ctl_to_voq;
  logic                         sched_to_ctl_valid;
  logic                         sched_to_ctl_ready;
  peer_msg_t                    sched_to_ctl;
  logic                         ctl_to_sched_valid;
  logic                         ctl_to_sched_ready;
  peer_msg_t                    ctl_to_sched;
  logic                         buf_rsv_valid;
  rsv_req_t                     buf_rsv;
  logic                         buf_rsv_rsp_valid;
  rsv_rsp_t                     buf_rsv_rsp;
  logic                         rate_rsv_valid;
  rsv_req_t                     rate_rsv;
  logic                         rate_rsv_rsp_valid;
  rsv_rsp_t                     rate_rsv_rsp;
  logic                         voq_rsv_valid;
  voq_rsv_t                     voq_rsv;
  logic                         setup_rsp_valid;
  rsv_rsp_t                     setup_rsp;
  logic [DEVICES-1:0]           peer_synced;
  logic [DEVICES-1:0][EPOCH_W-1:0] tx_epoch;
  logic [DEVICES-1:0][EPOCH_W-1:0] rx_epoch;
  logic                         peer_reset_valid;
  logic [DEV_W-1:0]             peer_reset_dev;
  logic                         peer_reset_restart;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  pk_regs #(
    .BUILD (BUILD)
  ) u_regs (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_pclk              (i_pclk),
    .i_presetn           (i_presetn),
    .i_psel              (i_psel),
    .i_penable           (i_penable),
    .i_pwrite            (i_pwrite),
    .i_paddr             (i_paddr),
    .i_pwdata            (i_pwdata),
    .i_pstrb             (i_pstrb),
    .i_pprot             (i_pprot),
    .o_prdata            (o_prdata),
    .o_pready            (o_pready),
    .o_pslverr           (o_pslverr),
    .o_irq               (o_irq),
    .o_cfg               (cfg),
    .o_cmd               (cmd),
    .o_tbl_valid         (tbl_valid),
    .o_tbl_req           (tbl_req),
    .i_tbl_rsp           (tbl_rsp),
    .i_link_up           (i_link_up),
    .i_free_pages        (free_pages),
    .i_free_descs        (free_descs),
    .i_reo_free_slots    (reo_free_slots),
    .i_peer_synced       (peer_synced),
    .i_setup_rsp_valid   (setup_rsp_valid),
    .i_setup_rsp         (setup_rsp),
    .i_ing_rx_stats      (ing_rx_stats),
    .i_buf_stats         (buf_stats),
    .i_voq_stats         (voq_stats),
    .i_ing_sched_stats   (ing_sched_stats),
    .i_seg_stats         (seg_stats),
    .i_ftx_stats         (ftx_stats),
    .i_frx_stats         (frx_stats),
    .i_reo_stats         (reo_stats),
    .i_egr_sched_stats   (egr_sched_stats),
    .i_ctl_stats         (ctl_stats),
    .i_egr_tx_stats      (egr_tx_stats)
  );

  // ---------------------------------------------------------------------------
  // Ingress path
  // ---------------------------------------------------------------------------

  pk_ing_rx #(
    .BUILD (BUILD)
  ) u_ing_rx (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_cfg               (cfg),
    .i_tbl_valid         (tbl_valid),
    .i_tbl_req           (tbl_req),
    .o_tbl_rsp           (ing_rx_tbl_rsp),
    .i_tvalid            (i_ing_tvalid),
    .o_tready            (ing_tready),
    .i_tdata             (i_ing_tdata),
    .i_tkeep             (i_ing_tkeep),
    .i_tlast             (i_ing_tlast),
    .i_tuser             (i_ing_tuser),
    .o_buf_wr_valid      (buf_wr_valid),
    .i_buf_wr_ready      (buf_wr_ready),
    .o_buf_wr            (buf_wr),
    .i_buf_wr_done_valid (buf_wr_done_valid),
    .i_buf_wr_done       (buf_wr_done),
    .i_free_pages        (free_pages),
    .i_free_descs        (free_descs),
    .i_page_rel_valid    (page_rel_valid),
    .i_page_rel          (page_rel),
    .o_enq_valid         (enq_valid),
    .i_enq_ready         (enq_ready),
    .o_enq               (enq),
    .i_rsv_valid         (buf_rsv_valid),
    .i_rsv               (buf_rsv),
    .o_rsv_rsp_valid     (buf_rsv_rsp_valid),
    .o_rsv_rsp           (buf_rsv_rsp),
    .o_stats             (ing_rx_stats)
  );

  pk_buf #(
    .BUILD (BUILD)
  ) u_buf (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_cfg               (cfg),
    .i_wr_valid          (buf_wr_valid),
    .o_wr_ready          (buf_wr_ready),
    .i_wr                (buf_wr),
    .o_wr_done_valid     (buf_wr_done_valid),
    .o_wr_done           (buf_wr_done),
    .o_free_pages        (free_pages),
    .o_free_descs        (free_descs),
    .o_page_rel_valid    (page_rel_valid),
    .o_page_rel          (page_rel),
    .i_desc_valid        (desc_valid),
    .o_desc_ready        (desc_ready),
    .i_desc              (desc),
    .i_burst_valid       (burst_valid),
    .o_burst_ready       (burst_ready),
    .i_burst             (burst),
    .o_rpt_valid         (burst_rpt_valid),
    .o_rpt               (burst_rpt),
    .o_seg_valid         (seg_beat_valid),
    .i_seg_ready         (seg_beat_ready),
    .o_seg               (seg_beat),
    .i_peer_reset_valid  (peer_reset_valid),
    .i_peer_reset_dev    (peer_reset_dev),
    .i_dev_pool          (dev_pool),
    .i_pool_live         (pool_live),
    .i_pool_free         (pool_free),
    .i_pool_ret_valid    (pool_ret_valid),
    .i_pool_ret          (pool_ret),
    .o_pool_open         (pool_open),
    .o_pool_idle         (pool_idle),
    .o_pool_room         (pool_room),
    .o_pool_owner_valid  (pool_owner_valid),
    .o_pool_owner        (pool_owner),
    .o_stats             (buf_stats)
  );

  pk_voq #(
    .BUILD (BUILD)
  ) u_voq (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_cfg               (cfg),
    .i_cmd               (cmd),
    .i_tbl_valid         (tbl_valid),
    .i_tbl_req           (tbl_req),
    .o_tbl_rsp           (voq_tbl_rsp),
    .i_enq_valid         (enq_valid),
    .o_enq_ready         (enq_ready),
    .i_enq               (enq),
    .o_desc_valid        (desc_valid),
    .i_desc_ready        (desc_ready),
    .o_desc              (desc),
    .i_burst_req_valid   (burst_req_valid),
    .o_burst_req_ready   (burst_req_ready),
    .i_burst_req         (burst_req),
    .o_burst_valid       (burst_valid),
    .i_burst_ready       (burst_ready),
    .o_burst             (burst),
    .i_rpt_valid         (burst_rpt_valid),
    .i_rpt               (burst_rpt),
    .o_elig_valid        (elig_valid),
    .o_elig              (elig),
    .i_ctl_msg_valid     (ctl_to_voq_valid),
    .o_ctl_msg_ready     (ctl_to_voq_ready),
    .i_ctl_msg           (ctl_to_voq),
    .o_ctl_msg_valid     (voq_to_ctl_valid),
    .i_ctl_msg_ready     (voq_to_ctl_ready),
    .o_ctl_msg           (voq_to_ctl),
    .i_voq_rsv_valid     (voq_rsv_valid),
    .i_voq_rsv           (voq_rsv),
    .i_peer_synced       (peer_synced),
    .i_peer_reset_valid  (peer_reset_valid),
    .i_peer_reset_dev    (peer_reset_dev),
    .o_stats             (voq_stats)
  );

  pk_ing_sched #(
    .BUILD (BUILD)
  ) u_ing_sched (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_elig_valid        (elig_valid),
    .i_elig              (elig),
    .o_burst_req_valid   (burst_req_valid),
    .i_burst_req_ready   (burst_req_ready),
    .o_burst_req         (burst_req),
    .i_dev_ready         (dev_ready),
    .i_peer_synced       (peer_synced),
    .i_dev_pool          (dev_pool),
    .i_pool_open         (pool_open),
    .i_pool_owner_valid  (pool_owner_valid),
    .i_pool_owner        (pool_owner),
    .o_stats             (ing_sched_stats)
  );

  pk_seg #(
    .BUILD (BUILD)
  ) u_seg (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_cfg               (cfg),
    .i_beat_valid        (seg_beat_valid),
    .o_beat_ready        (seg_beat_ready),
    .i_beat              (seg_beat),
    .o_cell_valid        (seg_cell_valid),
    .i_cell_ready        (seg_cell_ready),
    .o_cell              (seg_cell),
    .o_cell_pool         (seg_cell_pool),
    .o_pool_ret_valid    (pool_ret_valid),
    .o_pool_ret          (pool_ret),
    .i_tx_epoch          (tx_epoch),
    .i_peer_reset_valid  (peer_reset_valid),
    .i_peer_reset_dev    (peer_reset_dev),
    .i_peer_reset_restart(peer_reset_restart),
    .o_stats             (seg_stats)
  );

  // ---------------------------------------------------------------------------
  // Fabric transmit and receive
  // ---------------------------------------------------------------------------

  pk_ftx #(
    .BUILD (BUILD)
  ) u_ftx (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_cfg               (cfg),
    .i_tbl_valid         (tbl_valid),
    .i_tbl_req           (tbl_req),
    .o_tbl_rsp           (ftx_tbl_rsp),
    .i_cell_valid        (seg_cell_valid),
    .o_cell_ready        (seg_cell_ready),
    .i_cell              (seg_cell),
    .i_cell_pool         (seg_cell_pool),
    .i_ctrl_valid        (ctrl_tx_valid),
    .o_ctrl_ready        (ctrl_tx_ready),
    .i_ctrl              (ctrl_tx),
    .o_tx_data           (o_tx_data),
    .o_tx_valid          (tx_valid),
    .i_tx_ready          (i_tx_ready),
    .i_link_up           (i_link_up),
    .i_link_credit       (link_credit),
    .i_reach_valid       (reach_valid),
    .i_reach             (reach),
    .i_lb_data_return    (lb_data_return),
    .i_lb_ctrl_return    (lb_ctrl_return),
    .o_lb_valid          (lb_valid),
    .o_lb_cell           (lb_cell),
    .o_usable_links      (usable_links),
    .o_dev_ready         (dev_ready),
    .o_pool_free         (pool_free),
    .i_pool_open         (pool_open),
    .i_pool_idle         (pool_idle),
    .i_pool_room         (pool_room),
    .o_dev_pool          (dev_pool),
    .o_pool_live         (pool_live),
    .o_stats             (ftx_stats)
  );

  pk_frx #(
    .BUILD (BUILD)
  ) u_frx (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_cfg               (cfg),
    .i_rx_data           (i_rx_data),
    .i_rx_valid          (i_rx_valid),
    .i_link_up           (i_link_up),
    .i_lb_valid          (lb_valid),
    .i_lb_cell           (lb_cell),
    .o_cell_valid        (rx_cell_valid),
    .i_cell_ready        (rx_cell_ready),
    .o_cell              (rx_cell),
    .o_ctrl_valid        (rx_ctrl_valid),
    .i_ctrl_ready        (rx_ctrl_ready),
    .o_ctrl              (rx_ctrl),
    .o_link_credit       (link_credit),
    .o_lb_data_return    (lb_data_return),
    .o_lb_ctrl_return    (lb_ctrl_return),
    .o_reach_valid       (reach_valid),
    .o_reach             (reach),
    .o_stats             (frx_stats)
  );

  // ---------------------------------------------------------------------------
  // Egress path
  // ---------------------------------------------------------------------------

  pk_reo #(
    .BUILD (BUILD)
  ) u_reo (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_cfg               (cfg),
    .i_cell_valid        (rx_cell_valid),
    .o_cell_ready        (rx_cell_ready),
    .i_cell              (rx_cell),
    .o_beat_valid        (egr_beat_valid),
    .i_beat_ready        (egr_beat_ready),
    .o_beat              (egr_beat),
    .i_rx_epoch          (rx_epoch),
    .i_peer_synced       (peer_synced),
    .i_peer_reset_valid  (peer_reset_valid),
    .i_peer_reset_dev    (peer_reset_dev),
    .i_peer_reset_restart(peer_reset_restart),
    .o_free_slots        (reo_free_slots),
    .o_stats             (reo_stats)
  );

  pk_egr_tx #(
    .BUILD (BUILD)
  ) u_egr_tx (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_cfg               (cfg),
    .i_beat_valid        (egr_beat_valid),
    .o_beat_ready        (egr_beat_ready),
    .i_beat              (egr_beat),
    .o_tvalid            (egr_tvalid),
    .i_tready            (i_egr_tready),
    .o_tdata             (o_egr_tdata),
    .o_tkeep             (o_egr_tkeep),
    .o_tlast             (o_egr_tlast),
    .o_tuser             (o_egr_tuser),
    .i_xoff              (i_egr_xoff),
    .o_port_occupancy    (port_occupancy),
    .o_arrival_valid     (egr_arrival_valid),
    .o_arrival           (egr_arrival),
    .o_stats             (egr_tx_stats)
  );

  pk_egr_sched #(
    .BUILD (BUILD)
  ) u_egr_sched (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_cfg               (cfg),
    .i_port_occupancy    (port_occupancy),
    .i_reo_free_slots    (reo_free_slots),
    .i_arrival_valid     (egr_arrival_valid),
    .i_arrival           (egr_arrival),
    .i_ctl_msg_valid     (ctl_to_sched_valid),
    .o_ctl_msg_ready     (ctl_to_sched_ready),
    .i_ctl_msg           (ctl_to_sched),
    .o_credit_valid      (sched_to_ctl_valid),
    .i_credit_ready      (sched_to_ctl_ready),
    .o_credit            (sched_to_ctl),
    .i_rsv_valid         (rate_rsv_valid),
    .i_rsv               (rate_rsv),
    .o_rsv_rsp_valid     (rate_rsv_rsp_valid),
    .o_rsv_rsp           (rate_rsv_rsp),
    .i_peer_reset_valid  (peer_reset_valid),
    .i_peer_reset_dev    (peer_reset_dev),
    .o_stats             (egr_sched_stats)
  );

  // ---------------------------------------------------------------------------
  // Control plane
  // ---------------------------------------------------------------------------

  pk_ctl #(
    .BUILD (BUILD)
  ) u_ctl (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_cfg               (cfg),
    .i_cmd               (cmd),
    .o_ctrl_valid        (ctrl_tx_valid),
    .i_ctrl_ready        (ctrl_tx_ready),
    .o_ctrl              (ctrl_tx),
    .i_ctrl_valid        (rx_ctrl_valid),
    .o_ctrl_ready        (rx_ctrl_ready),
    .i_ctrl              (rx_ctrl),
    .i_usable_links      (usable_links),
    .i_voq_msg_valid     (voq_to_ctl_valid),
    .o_voq_msg_ready     (voq_to_ctl_ready),
    .i_voq_msg           (voq_to_ctl),
    .o_voq_msg_valid     (ctl_to_voq_valid),
    .i_voq_msg_ready     (ctl_to_voq_ready),
    .o_voq_msg           (ctl_to_voq),
    .i_sched_msg_valid   (sched_to_ctl_valid),
    .o_sched_msg_ready   (sched_to_ctl_ready),
    .i_sched_msg         (sched_to_ctl),
    .o_sched_msg_valid   (ctl_to_sched_valid),
    .i_sched_msg_ready   (ctl_to_sched_ready),
    .o_sched_msg         (ctl_to_sched),
    .o_buf_rsv_valid     (buf_rsv_valid),
    .o_buf_rsv           (buf_rsv),
    .i_buf_rsv_rsp_valid (buf_rsv_rsp_valid),
    .i_buf_rsv_rsp       (buf_rsv_rsp),
    .o_rate_rsv_valid    (rate_rsv_valid),
    .o_rate_rsv          (rate_rsv),
    .i_rate_rsv_rsp_valid(rate_rsv_rsp_valid),
    .i_rate_rsv_rsp      (rate_rsv_rsp),
    .o_voq_rsv_valid     (voq_rsv_valid),
    .o_voq_rsv           (voq_rsv),
    .o_setup_rsp_valid   (setup_rsp_valid),
    .o_setup_rsp         (setup_rsp),
    .o_peer_synced       (peer_synced),
    .o_tx_epoch          (tx_epoch),
    .o_rx_epoch          (rx_epoch),
    .o_peer_reset_valid  (peer_reset_valid),
    .o_peer_reset_dev    (peer_reset_dev),
    .o_peer_reset_restart(peer_reset_restart),
    .o_stats             (ctl_stats)
  );

endmodule
