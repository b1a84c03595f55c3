// =============================================================================
// pk_buf.sv : paged ingress buffer with VOQ lists
// =============================================================================

module pk_buf
  import pk_pkg::*;
#(
  parameter build_t BUILD = BUILD_DEFAULT
) (
  input logic      i_clk,
  input logic      i_rst_n,
  // verilator lint_off UNUSEDSIGNAL
  // Only the packet overhead is read from the configuration
  input regs_cfg_t i_cfg,
  // verilator lint_on UNUSEDSIGNAL

  // Beats from pk_ing_rx
  input  logic                    i_wr_valid,
  output logic                    o_wr_ready,
  input  buf_wr_t                 i_wr,
  output logic                    o_wr_done_valid,
  output buf_wr_done_t            o_wr_done,
  output logic         [PAGE_W:0] o_free_pages,
  output logic         [DESC_W:0] o_free_descs,
  output logic                    o_page_rel_valid,
  output page_rel_t               o_page_rel,

  // Descriptors from pk_voq
  input  logic      i_desc_valid,
  output logic      o_desc_ready,
  input  desc_enq_t i_desc,

  // Bursts from pk_voq
  input  logic       i_burst_valid,
  output logic       o_burst_ready,
  input  burst_t     i_burst,
  output logic       o_rpt_valid,
  output burst_rpt_t o_rpt,

  // Beats to pk_seg
  output logic      o_seg_valid,
  input  logic      i_seg_ready,
  output seg_beat_t o_seg,

  // Peer resets from pk_ctl
  input logic             i_peer_reset_valid,
  input logic [DEV_W-1:0] i_peer_reset_dev,

  // Cell pools of pk_ftx, and the units that pk_seg did not use
  input  logic      [BUILD.devices-1:0][     POOL_W-1:0] i_dev_pool,
  input  logic      [    MAX_POOLS-1:0]                  i_pool_live,
  input  logic      [    MAX_POOLS-1:0][            1:0] i_pool_free,
  input  logic                                           i_pool_ret_valid,
  input  pool_ret_t                                      i_pool_ret,
  output logic      [    MAX_POOLS-1:0]                  o_pool_open,
  output logic      [    MAX_POOLS-1:0]                  o_pool_idle,
  output logic      [    MAX_POOLS-1:0][POOL_ROOM_W-1:0] o_pool_room,
  output logic      [    MAX_POOLS-1:0]                  o_pool_owner_valid,
  output logic      [    MAX_POOLS-1:0][      DEV_W-1:0] o_pool_owner,

  output buf_stats_t o_stats
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned VOQS        = BUILD.voqs;
  localparam int unsigned DESCS       = BUILD.descriptors;
  localparam int unsigned PAGES       = BUILD.buf_pages;
  localparam int unsigned BANKS       = 4;
  localparam int unsigned PQ_DEPTH    = 16;
  localparam int unsigned VOQ_ADDR_W  = $clog2(VOQS);
  localparam int unsigned DESC_ADDR_W = $clog2(DESCS);
  localparam int unsigned PAGE_ADDR_W = $clog2(PAGES);
  localparam int unsigned BANK_W      = $clog2(BANKS);
  localparam int unsigned COUNT_W     = DESC_ADDR_W + 1;
  localparam int unsigned COST_W      = LEN_W + 1;
  localparam int unsigned LIST_LINK_W = DESC_ADDR_W + COST_W + PKT_CELLS_W;
  localparam int unsigned HEAD_W      = LIST_LINK_W + 1;
  localparam int unsigned ENQ_VIEW_W  = COUNT_W + 2 * LIST_LINK_W;
  localparam int unsigned LIST_W      = COUNT_W + 2 * DESC_ADDR_W + 2 * LIST_LINK_W;
  localparam int unsigned RECORD_W    = PAGE_ADDR_W + LEN_W + PORT_W + PKT_PAGES_W + 1;

  // ---------------------------------------------------------------------------
  // Table initialization
  // ---------------------------------------------------------------------------

  // The VOQ list tables and the reader counts start from zero. Descriptors
  // and bursts wait until the walk is done, one entry per cycle.
  localparam int unsigned INIT_DEPTH = (VOQS > PAGES) ? VOQS : PAGES;
  localparam int unsigned INIT_W     = $clog2(INIT_DEPTH + 1);

  logic [INIT_W-1:0] init_index_r;
  logic              init_done;
  logic              init_voq;
  logic              init_page;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_index_r <= '0;
    end else if (!init_done) begin
      init_index_r <= init_index_r + 1'b1;
    end
  end

  assign init_done = (init_index_r == INIT_W'(INIT_DEPTH));
  assign init_voq  = !init_done && (init_index_r < INIT_W'(VOQS));
  assign init_page = !init_done && (init_index_r < INIT_W'(PAGES));

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------

  // Page memory
  logic                               alloc_valid;
  logic                               alloc_valid_nxt;
  logic [PAGE_ADDR_W-1:0]             alloc_page;
  logic                               alloc_take;
  logic                               mem_wr_valid;
  logic                               mem_wr_ready;
  logic                               mem_wr_ready_nxt;
  logic [PAGE_ADDR_W-1:0]             mem_wr_page;
  logic                               mem_wr_beat;
  logic [     BEAT_W-1:0]             mem_wr_data;
  logic                               mem_rd_valid;
  logic [PAGE_ADDR_W-1:0]             mem_rd_page;
  logic                               mem_rd_beat;
  logic                               mem_rd_next_bank_valid;
  logic [     BANK_W-1:0]             mem_rd_next_bank;
  logic                               mem_rd_data_valid;
  logic [     BEAT_W-1:0]             mem_rd_data;
  logic                               free_valid;
  logic [PAGE_ADDR_W-1:0]             free_page;
  logic                               free_hold;
  logic                               rd_free_valid;
  logic [PAGE_ADDR_W-1:0]             rd_free_page;
  logic [  PAGE_ADDR_W:0]             mem_free_pages;

  // Page chains
  logic                               chain_wr_valid;
  logic [PAGE_ADDR_W-1:0]             chain_wr_page;
  logic [PAGE_ADDR_W-1:0]             chain_wr_next;
  logic                               chain_rd_en;
  logic [PAGE_ADDR_W-1:0]             chain_rd_page;
  logic [PAGE_ADDR_W-1:0]             chain_rd_data;

  // Enqueue side
  logic                               enq_rd_en;
  logic [ VOQ_ADDR_W-1:0]             enq_rd_voq;
  logic [     LIST_W-1:0]             list_rd_data;
  logic [    COUNT_W-1:0]             enq_deq_rd_data;
  logic                               list_wr_valid;
  logic [ VOQ_ADDR_W-1:0]             list_wr_voq;
  logic [     LIST_W-1:0]             list_wr_data;
  logic [ ENQ_VIEW_W-1:0]             enq_view_wr_data;
  logic                               link_wr_valid;
  logic [DESC_ADDR_W-1:0]             link_wr_desc;
  logic [LIST_LINK_W-1:0]             link_wr_data;
  logic                               record_wr_valid;
  logic [DESC_ADDR_W-1:0]             record_wr_desc;
  logic [   RECORD_W-1:0]             record_wr_data;
  logic                               refs_wr_valid;
  logic [PAGE_ADDR_W-1:0]             refs_wr_page;
  logic [  MC_REFS_W-1:0]             refs_wr_data;
  logic                               desc_free_valid;
  logic [DESC_ADDR_W-1:0]             desc_free;

  // Dequeue side
  logic                               view_rd_en;
  logic [ VOQ_ADDR_W-1:0]             view_rd_voq;
  logic [    COUNT_W-1:0]             view_deq_rd_data;
  logic [            1:0][HEAD_W-1:0] view_head_rd_data;
  logic [ ENQ_VIEW_W-1:0]             view_list_rd_data;
  logic                               deq_wr_valid;
  logic [ VOQ_ADDR_W-1:0]             deq_wr_voq;
  logic [    COUNT_W-1:0]             deq_wr_count;
  logic [            1:0]             head_wr_valid;
  logic [ VOQ_ADDR_W-1:0]             head_wr_voq;
  logic [     HEAD_W-1:0]             head_wr_data;
  logic                               desc_rd_en;
  logic [DESC_ADDR_W-1:0]             desc_rd_addr;
  logic [   RECORD_W-1:0]             record_rd_data;
  logic [LIST_LINK_W-1:0]             link_rd_data;

  // Popped packets
  logic                               pkt_valid;
  logic [      VOQ_W-1:0]             pkt_voq;
  logic [   RECORD_W-1:0]             pkt_record;
  logic                               pkt_flush;
  logic                               pkt_burst_end;
  logic [      DEV_W-1:0]             pkt_dst_dev;
  logic [     PORT_W-1:0]             pkt_dst_port;
  logic [  VOQ_GEN_W-1:0]             pkt_gen;
  logic [     POOL_W-1:0]             pkt_pool;
  logic [PKT_CELLS_W-1:0]             pkt_cells;
  logic                               pkt_release;

  // Reference counts
  logic                               refs_rd_en;
  logic [PAGE_ADDR_W-1:0]             refs_rd_page;
  logic [  MC_REFS_W-1:0]             refs_rd_data;
  logic [  MC_REFS_W-1:0]             taken_rd_data;
  logic                               taken_wr_valid;
  logic [PAGE_ADDR_W-1:0]             taken_wr_page;
  logic [  MC_REFS_W-1:0]             taken_wr_data;

  // The list-state write also carries the engine's copy: count and firsts
  assign enq_view_wr_data = {list_wr_data[LIST_W-1-:COUNT_W], list_wr_data[2*LIST_LINK_W-1:0]};

  // ---------------------------------------------------------------------------
  // Write side and page memory
  // ---------------------------------------------------------------------------

  pk_buf_wr #(
    .BUILD(BUILD)
  ) u_wr (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_wr_valid        (i_wr_valid),
    .o_wr_ready        (o_wr_ready),
    .i_wr              (i_wr),
    .o_wr_done_valid   (o_wr_done_valid),
    .o_wr_done         (o_wr_done),
    .i_alloc_valid     (alloc_valid),
    .i_alloc_valid_nxt (alloc_valid_nxt),
    .i_alloc_page      (alloc_page),
    .o_alloc_take      (alloc_take),
    .o_mem_wr_valid    (mem_wr_valid),
    .i_mem_wr_ready    (mem_wr_ready),
    .i_mem_wr_ready_nxt(mem_wr_ready_nxt),
    .o_mem_wr_page     (mem_wr_page),
    .o_mem_wr_beat     (mem_wr_beat),
    .o_mem_wr_data     (mem_wr_data),
    .o_chain_wr_valid  (chain_wr_valid),
    .o_chain_wr_page   (chain_wr_page),
    .o_chain_wr_next   (chain_wr_next),
    .i_rd_free_valid   (rd_free_valid),
    .i_rd_free_page    (rd_free_page),
    .o_free_valid      (free_valid),
    .o_free_page       (free_page),
    .o_free_hold       (free_hold)
  );

  pk_page_mem #(
    .PAGES (PAGES),
    .BEAT_W(BEAT_W),
    .BANKS (BANKS)
  ) u_pages (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .o_alloc_valid       (alloc_valid),
    .o_alloc_valid_nxt   (alloc_valid_nxt),
    .o_alloc_page        (alloc_page),
    .i_alloc_take        (alloc_take),
    .i_wr_valid          (mem_wr_valid),
    .o_wr_ready          (mem_wr_ready),
    .o_wr_ready_nxt      (mem_wr_ready_nxt),
    .i_wr_page           (mem_wr_page),
    .i_wr_beat           (mem_wr_beat),
    .i_wr_data           (mem_wr_data),
    .i_rd_valid          (mem_rd_valid),
    .i_rd_page           (mem_rd_page),
    .i_rd_beat           (mem_rd_beat),
    .i_rd_next_bank_valid(mem_rd_next_bank_valid),
    .i_rd_next_bank      (mem_rd_next_bank),
    .o_rd_valid          (mem_rd_data_valid),
    .o_rd_data           (mem_rd_data),
    .i_free_valid        (free_valid),
    .i_free_page         (free_page),
    .o_free_pages        (mem_free_pages)
  );

  always_comb begin
    o_free_pages                = '0;
    o_free_pages[PAGE_ADDR_W:0] = mem_free_pages;
  end

  pk_ram_1r1w #(
    .WIDTH(PAGE_ADDR_W),
    .DEPTH(PAGES)
  ) u_chain (
    .i_clk    (i_clk),
    .i_wr_en  (chain_wr_valid),
    .i_wr_addr(chain_wr_page),
    .i_wr_data(chain_wr_next),
    .i_rd_en  (chain_rd_en),
    .i_rd_addr(chain_rd_page),
    .o_rd_data(chain_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Enqueue
  // ---------------------------------------------------------------------------

  pk_buf_enq #(
    .BUILD(BUILD)
  ) u_enq (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_pkt_overhead   (i_cfg.pkt_overhead),
    .i_init_done      (init_done),
    .i_desc_valid     (i_desc_valid),
    .o_desc_ready     (o_desc_ready),
    .i_desc           (i_desc),
    .o_free_descs     (o_free_descs),
    .i_desc_free_valid(desc_free_valid),
    .i_desc_free      (desc_free),
    .i_deq_wr_valid   (deq_wr_valid),
    .i_deq_wr_voq     (deq_wr_voq),
    .i_deq_wr_count   (deq_wr_count),
    .o_rd_en          (enq_rd_en),
    .o_rd_voq         (enq_rd_voq),
    .i_list_rd_data   (list_rd_data),
    .i_deq_rd_data    (enq_deq_rd_data),
    .o_list_wr_valid  (list_wr_valid),
    .o_list_wr_voq    (list_wr_voq),
    .o_list_wr_data   (list_wr_data),
    .o_link_wr_valid  (link_wr_valid),
    .o_link_wr_desc   (link_wr_desc),
    .o_link_wr_data   (link_wr_data),
    .o_record_wr_valid(record_wr_valid),
    .o_record_wr_desc (record_wr_desc),
    .o_record_wr_data (record_wr_data),
    .o_refs_wr_valid  (refs_wr_valid),
    .o_refs_wr_page   (refs_wr_page),
    .o_refs_wr_data   (refs_wr_data)
  );

  pk_ram_1r1w #(
    .WIDTH(LIST_W),
    .DEPTH(VOQS)
  ) u_list (
    .i_clk    (i_clk),
    .i_wr_en  (init_voq || list_wr_valid),
    .i_wr_addr(init_voq ? VOQ_ADDR_W'(init_index_r) : list_wr_voq),
    .i_wr_data(init_voq ? '0 : list_wr_data),
    .i_rd_en  (enq_rd_en),
    .i_rd_addr(enq_rd_voq),
    .o_rd_data(list_rd_data)
  );

  pk_ram_1r1w #(
    .WIDTH(COUNT_W),
    .DEPTH(VOQS)
  ) u_enq_deq_count (
    .i_clk    (i_clk),
    .i_wr_en  (init_voq || deq_wr_valid),
    .i_wr_addr(init_voq ? VOQ_ADDR_W'(init_index_r) : deq_wr_voq),
    .i_wr_data(init_voq ? '0 : deq_wr_count),
    .i_rd_en  (enq_rd_en),
    .i_rd_addr(enq_rd_voq),
    .o_rd_data(enq_deq_rd_data)
  );

  pk_ram_1r1w #(
    .WIDTH(RECORD_W),
    .DEPTH(DESCS)
  ) u_record (
    .i_clk    (i_clk),
    .i_wr_en  (record_wr_valid),
    .i_wr_addr(record_wr_desc),
    .i_wr_data(record_wr_data),
    .i_rd_en  (desc_rd_en),
    .i_rd_addr(desc_rd_addr),
    .o_rd_data(record_rd_data)
  );

  pk_ram_1r1w #(
    .WIDTH(LIST_LINK_W),
    .DEPTH(DESCS)
  ) u_link (
    .i_clk    (i_clk),
    .i_wr_en  (link_wr_valid),
    .i_wr_addr(link_wr_desc),
    .i_wr_data(link_wr_data),
    .i_rd_en  (desc_rd_en),
    .i_rd_addr(desc_rd_addr),
    .o_rd_data(link_rd_data)
  );

  pk_ram_1r1w #(
    .WIDTH(MC_REFS_W),
    .DEPTH(PAGES)
  ) u_refs (
    .i_clk    (i_clk),
    .i_wr_en  (refs_wr_valid),
    .i_wr_addr(refs_wr_page),
    .i_wr_data(refs_wr_data),
    .i_rd_en  (refs_rd_en),
    .i_rd_addr(refs_rd_page),
    .o_rd_data(refs_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Dequeue engine
  // ---------------------------------------------------------------------------

  pk_buf_deq #(
    .BUILD   (BUILD),
    .PQ_DEPTH(PQ_DEPTH)
  ) u_deq (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_init_done        (init_done),
    .i_burst_valid      (i_burst_valid),
    .o_burst_ready      (o_burst_ready),
    .i_burst            (i_burst),
    .o_rpt_valid        (o_rpt_valid),
    .o_rpt              (o_rpt),
    .i_list_wr_valid    (list_wr_valid),
    .i_list_wr_voq      (list_wr_voq),
    .i_list_wr_data     (enq_view_wr_data),
    .i_link_wr_valid    (link_wr_valid),
    .i_link_wr_desc     (link_wr_desc),
    .i_link_wr_data     (link_wr_data),
    .o_view_rd_en       (view_rd_en),
    .o_view_rd_voq      (view_rd_voq),
    .i_view_deq_rd_data (view_deq_rd_data),
    .i_view_head_rd_data(view_head_rd_data),
    .i_view_list_rd_data(view_list_rd_data),
    .o_deq_wr_valid     (deq_wr_valid),
    .o_deq_wr_voq       (deq_wr_voq),
    .o_deq_wr_count     (deq_wr_count),
    .o_head_wr_valid    (head_wr_valid),
    .o_head_wr_voq      (head_wr_voq),
    .o_head_wr_data     (head_wr_data),
    .o_desc_rd_en       (desc_rd_en),
    .o_desc_rd_addr     (desc_rd_addr),
    .i_record_rd_data   (record_rd_data),
    .i_link_rd_data     (link_rd_data),
    .o_desc_free_valid  (desc_free_valid),
    .o_desc_free        (desc_free),
    .o_pkt_valid        (pkt_valid),
    .o_pkt_voq          (pkt_voq),
    .o_pkt_record       (pkt_record),
    .o_pkt_flush        (pkt_flush),
    .o_pkt_burst_end    (pkt_burst_end),
    .o_pkt_dst_dev      (pkt_dst_dev),
    .o_pkt_dst_port     (pkt_dst_port),
    .o_pkt_gen          (pkt_gen),
    .o_pkt_pool         (pkt_pool),
    .o_pkt_cells        (pkt_cells),
    .i_pkt_release      (pkt_release),
    .i_peer_reset_valid (i_peer_reset_valid),
    .i_peer_reset_dev   (i_peer_reset_dev),
    .i_dev_pool         (i_dev_pool),
    .i_pool_live        (i_pool_live),
    .i_pool_free        (i_pool_free),
    .i_pool_ret_valid   (i_pool_ret_valid),
    .i_pool_ret         (i_pool_ret),
    .o_pool_open        (o_pool_open),
    .o_pool_idle        (o_pool_idle),
    .o_pool_room        (o_pool_room),
    .o_pool_owner_valid (o_pool_owner_valid),
    .o_pool_owner       (o_pool_owner)
  );

  pk_ram_1r1w #(
    .WIDTH(COUNT_W),
    .DEPTH(VOQS)
  ) u_deq_count (
    .i_clk    (i_clk),
    .i_wr_en  (init_voq || deq_wr_valid),
    .i_wr_addr(init_voq ? VOQ_ADDR_W'(init_index_r) : deq_wr_voq),
    .i_wr_data(init_voq ? '0 : deq_wr_count),
    .i_rd_en  (view_rd_en),
    .i_rd_addr(view_rd_voq),
    .o_rd_data(view_deq_rd_data)
  );

  pk_ram_1r1w #(
    .WIDTH(ENQ_VIEW_W),
    .DEPTH(VOQS)
  ) u_enq_view (
    .i_clk    (i_clk),
    .i_wr_en  (init_voq || list_wr_valid),
    .i_wr_addr(init_voq ? VOQ_ADDR_W'(init_index_r) : list_wr_voq),
    .i_wr_data(init_voq ? '0 : enq_view_wr_data),
    .i_rd_en  (view_rd_en),
    .i_rd_addr(view_rd_voq),
    .o_rd_data(view_list_rd_data)
  );

  for (genvar sub = 0; sub < 2; sub++) begin : g_head
    pk_ram_1r1w #(
      .WIDTH(HEAD_W),
      .DEPTH(VOQS)
    ) u_head (
      .i_clk    (i_clk),
      .i_wr_en  (init_voq || head_wr_valid[sub]),
      .i_wr_addr(init_voq ? VOQ_ADDR_W'(init_index_r) : head_wr_voq),
      .i_wr_data(init_voq ? '0 : head_wr_data),
      .i_rd_en  (view_rd_en),
      .i_rd_addr(view_rd_voq),
      .o_rd_data(view_head_rd_data[sub])
    );
  end

  // ---------------------------------------------------------------------------
  // Reader
  // ---------------------------------------------------------------------------

  pk_buf_rd #(
    .BUILD   (BUILD),
    .PQ_DEPTH(PQ_DEPTH),
    .BANKS   (BANKS)
  ) u_rd (
    .i_clk                   (i_clk),
    .i_rst_n                 (i_rst_n),
    .i_pkt_valid             (pkt_valid),
    .i_pkt_voq               (pkt_voq),
    .i_pkt_record            (pkt_record),
    .i_pkt_flush             (pkt_flush),
    .i_pkt_burst_end         (pkt_burst_end),
    .i_pkt_dst_dev           (pkt_dst_dev),
    .i_pkt_dst_port          (pkt_dst_port),
    .i_pkt_gen               (pkt_gen),
    .i_pkt_pool              (pkt_pool),
    .i_pkt_cells             (pkt_cells),
    .o_pkt_release           (pkt_release),
    .o_refs_rd_en            (refs_rd_en),
    .o_refs_rd_page          (refs_rd_page),
    .i_refs_rd_data          (refs_rd_data),
    .i_taken_rd_data         (taken_rd_data),
    .o_taken_wr_valid        (taken_wr_valid),
    .o_taken_wr_page         (taken_wr_page),
    .o_taken_wr_data         (taken_wr_data),
    .o_chain_rd_en           (chain_rd_en),
    .o_chain_rd_page         (chain_rd_page),
    .i_chain_rd_data         (chain_rd_data),
    .o_mem_rd_valid          (mem_rd_valid),
    .o_mem_rd_page           (mem_rd_page),
    .o_mem_rd_beat           (mem_rd_beat),
    .o_mem_rd_next_bank_valid(mem_rd_next_bank_valid),
    .o_mem_rd_next_bank      (mem_rd_next_bank),
    .i_mem_rd_valid          (mem_rd_data_valid),
    .i_mem_rd_data           (mem_rd_data),
    .o_free_valid            (rd_free_valid),
    .o_free_page             (rd_free_page),
    .i_free_hold             (free_hold),
    .o_seg_valid             (o_seg_valid),
    .i_seg_ready             (i_seg_ready),
    .o_seg                   (o_seg),
    .o_page_rel_valid        (o_page_rel_valid),
    .o_page_rel              (o_page_rel),
    .o_stats                 (o_stats)
  );

  pk_ram_1r1w #(
    .WIDTH(MC_REFS_W),
    .DEPTH(PAGES)
  ) u_taken (
    .i_clk    (i_clk),
    .i_wr_en  (init_page || taken_wr_valid),
    .i_wr_addr(init_page ? PAGE_ADDR_W'(init_index_r) : taken_wr_page),
    .i_wr_data(init_page ? '0 : taken_wr_data),
    .i_rd_en  (refs_rd_en),
    .i_rd_addr(refs_rd_page),
    .o_rd_data(taken_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Pages held by the packet being written, by stored chains and by an
  // aborted chain being freed, plus the free pages, make the whole buffer.
  int pages_writing_r;
  int pages_stored_r;
  int pages_draining_r;
  int descs_entering_r;
  int descs_listed_r;
  int descs_leaving_r;
  bit drain_free;
  bit page_held_r[PAGES];

  assign drain_free = free_valid && !rd_free_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pages_writing_r  <= 0;
      pages_stored_r   <= 0;
      pages_draining_r <= 0;
      descs_entering_r <= 0;
      descs_listed_r   <= 0;
      descs_leaving_r  <= 0;
      for (int page = 0; page < int'(PAGES); page++) begin
        page_held_r[page] <= 1'b0;
      end
    end else begin
      pages_writing_r <= pages_writing_r + int'(alloc_take) -
                         (o_wr_done_valid ? int'(o_wr_done.pages) : 0);
      pages_stored_r <= pages_stored_r +
                        ((o_wr_done_valid && !o_wr_done.aborted) ? int'(o_wr_done.pages) : 0) -
                        int'(rd_free_valid);
      pages_draining_r <= pages_draining_r +
                          ((o_wr_done_valid && o_wr_done.aborted) ? int'(o_wr_done.pages) : 0) -
                          int'(drain_free);
      descs_entering_r <= descs_entering_r + int'(i_desc_valid && o_desc_ready) -
                          int'(list_wr_valid);
      descs_listed_r <= descs_listed_r + int'(list_wr_valid) - int'(desc_rd_en);
      descs_leaving_r <= descs_leaving_r + int'(desc_rd_en) - int'(desc_free_valid);
      if (free_valid) begin
        page_held_r[free_page] <= 1'b0;
      end
      if (alloc_take) begin
        page_held_r[alloc_page] <= 1'b1;
      end
    end
  end

  a_pages_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(mem_free_pages) + pages_writing_r + pages_stored_r + pages_draining_r == int'(PAGES))
  else
    $error(
        "pk_buf: pages not conserved, free %0d writing %0d stored %0d draining %0d",
        mem_free_pages,
        pages_writing_r,
        pages_stored_r,
        pages_draining_r
    );

  a_page_freed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_valid |-> page_held_r[free_page])
  else $error("pk_buf: page %0d freed while free", free_page);

  a_descs_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(o_free_descs) + descs_entering_r + descs_listed_r + descs_leaving_r == int'(DESCS))
  else $error("pk_buf: descriptors not conserved");

  // The outputs are flops, which the reset clears at its first edge. The
  // first edge of the simulation is skipped, because the flops still hold
  // their start-up values there.
  bit started;

  initial started = 1'b0;

  always @(posedge i_clk) started <= 1'b1;

  a_quiet_in_reset :
  assert property (@(posedge i_clk)
    (started && !i_rst_n && $past(!i_rst_n))
    |-> !(o_wr_ready || o_desc_ready || o_burst_ready || o_seg_valid || o_rpt_valid ||
          o_page_rel_valid || o_wr_done_valid))
  else $error("pk_buf: handshake active in reset");
`endif

endmodule
