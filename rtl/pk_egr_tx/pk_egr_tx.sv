// =============================================================================
// pk_egr_tx.sv : egress packet buffer and host transmit
// =============================================================================

module pk_egr_tx
  import pk_pkg::*;
#(
  parameter build_t BUILD = BUILD_DEFAULT
) (
  input  logic                                       i_clk,
  input  logic                                       i_rst_n,
  input  regs_cfg_t                                  i_cfg,
  input  logic                                       i_beat_valid,
  output logic                                       o_beat_ready,
  input  egr_beat_t                                  i_beat,
  output logic                                       o_tvalid,
  input  logic                                       i_tready,
  output logic          [     BEAT_W-1:0]            o_tdata,
  output logic          [ BEAT_BYTES-1:0]            o_tkeep,
  output logic                                       o_tlast,
  output logic          [EGR_TUSER_W-1:0]            o_tuser,
  input  logic          [  EGR_PORTS-1:0]            i_xoff,
  output logic          [  EGR_PORTS-1:0][OCC_W-1:0] o_port_occupancy,
  output logic                                       o_arrival_valid,
  output egr_arrival_t                               o_arrival,
  output egr_tx_stats_t                              o_stats
);

  localparam int unsigned PAGES = BUILD.egr_pages;
  localparam int unsigned PG_W = $clog2(PAGES);
  localparam int unsigned CONTEXTS = BUILD.reo_contexts;
  localparam int unsigned CTXI_W = $clog2(CONTEXTS);
  localparam int unsigned SRC_W = $clog2(BUILD.devices);
  localparam int unsigned QID_W = PORT_W + TC_W;
  localparam int unsigned PAGE_SHIFT = $clog2(PAGE_BYTES);
  localparam int unsigned NEED_W = LEN_W + 1 - PAGE_SHIFT;
  localparam int unsigned PAGE_BANKS = 4;
  localparam int unsigned BANK_W = $clog2(PAGE_BANKS);
  localparam int unsigned WRITE_SLOTS = 16;
  localparam int unsigned WRITE_SLOT_W = $clog2(WRITE_SLOTS);
  localparam int unsigned POOL_DEPTH = 6;
  localparam int unsigned ABORT_DEPTH = 4;
  localparam int unsigned PKT_DESC_W = LEN_W + SYSPORT_W + PG_W;

  // Open packet of one reorder context
  typedef struct packed {
    logic                 open;
    logic                 admitted;
    logic                 bad;
    logic                 odd;
    logic [PG_W-1:0]      head;
    logic [PG_W-1:0]      tail;
    logic [PG_W-1:0]      second;
    logic [NEED_W-1:0]    pages;
    logic [NEED_W-1:0]    pages_left;
    logic [PORT_W-1:0]    port;
    logic [TC_W-1:0]      tc;
    logic [SYSPORT_W-1:0] src_sysport;
    logic [LEN_W-1:0]     length;
  } ctx_state_t;

  // Beat as it moves down the context pipeline, data excluded
  typedef struct packed {
    logic                 sop;
    logic                 eop;
    logic                 drop;
    logic [WRITE_SLOT_W-1:0]    slot;
    logic [CTXI_W-1:0]    ctx;
    logic [PORT_W-1:0]    port;
    logic [TC_W-1:0]      tc;
    logic [SYSPORT_W-1:0] src_sysport;
    logic [LEN_W-1:0]     length;
  } beat_info_t;

  // Buffer write, or a placeholder for a beat that is not written
  typedef struct packed {
    logic              write;
    logic [PG_W-1:0]   page;
    logic              beat;
    logic              enqueue;
    logic              drop_chain;
    logic [QID_W-1:0]  qid;
    logic [PG_W-1:0]   head;
    logic [NEED_W-1:0] pages;
  } wr_cmd_t;

  // Occupancy change of one port in pages
  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] port;
    logic [NEED_W-1:0] pages;
  } occ_event_t;

  // ---------------------------------------------------------------------------
  // Page memory
  // ---------------------------------------------------------------------------

  logic              alloc_valid;
  logic              alloc_valid_nxt;
  logic [  PG_W-1:0] alloc_page;
  logic              alloc_take;
  logic              mem_wr_valid;
  logic              mem_wr_ready;
  logic              mem_wr_ready_nxt;
  logic [  PG_W-1:0] mem_wr_page;
  logic              mem_wr_beat;
  logic [BEAT_W-1:0] mem_wr_data;
  logic              mem_rd_valid;
  logic [  PG_W-1:0] mem_rd_page;
  logic              mem_rd_beat;
  logic              mem_rd_next_bank_valid;
  logic [BANK_W-1:0] mem_rd_next_bank;
  logic              mem_rd_data_valid;
  logic [BEAT_W-1:0] mem_rd_data;
  logic              mem_free_valid;
  logic [  PG_W-1:0] mem_free_page;
  logic [    PG_W:0] mem_free_pages;

  pk_page_mem #(
    .PAGES (PAGES),
    .BEAT_W(BEAT_W),
    .BANKS (PAGE_BANKS)
  ) u_page_mem (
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
    .i_free_valid        (mem_free_valid),
    .i_free_page         (mem_free_page),
    .o_free_pages        (mem_free_pages)
  );

  // ---------------------------------------------------------------------------
  // Page pool
  // ---------------------------------------------------------------------------

  // A few pages are taken ahead, so the context pipeline never waits on the
  // allocator's bank choice in the cycle it needs a page.
  logic                            pool_push_ready;
  logic                            pool_valid;
  logic                            pool_pop;
  logic [                PG_W-1:0] pool_page;
  logic [$clog2(POOL_DEPTH+1)-1:0] pool_count;

  assign alloc_take = alloc_valid && pool_push_ready;

  pk_fifo #(
    .WIDTH(PG_W),
    .DEPTH(POOL_DEPTH)
  ) u_pool (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(alloc_take),
    .o_ready(pool_push_ready),
    .i_data (alloc_page),
    .o_valid(pool_valid),
    .i_ready(pool_pop),
    .o_data (pool_page),
    .o_count(pool_count)
  );

  // ---------------------------------------------------------------------------
  // Input and context read
  // ---------------------------------------------------------------------------

  logic                      accept;
  logic       [  CTXI_W-1:0] in_ctx;
  logic       [         1:0] in_flight;
  logic                      x1_valid_r;
  beat_info_t                x1_r;
  logic                      x2_valid_r;
  beat_info_t                x2_r;
  logic       [  NEED_W-1:0] x2_need_r;
  ctx_state_t                ctx_rd_data;

  // Slot pointers of the write path, one bit wider than a slot index
  logic       [    WRITE_SLOT_W:0] in_ptr_r;
  logic       [    WRITE_SLOT_W:0] done_ptr_r;
  logic       [    WRITE_SLOT_W:0] issue_ptr_r;
  logic       [    WRITE_SLOT_W:0] commit_ptr_r;
  logic       [    WRITE_SLOT_W:0] slots_used;

  assign in_ctx     = {i_beat.ctx[TC_W+:SRC_W], i_beat.ctx[TC_W-1:0]};
  assign in_flight  = 2'(x1_valid_r) + 2'(x2_valid_r);
  assign slots_used = in_ptr_r - commit_ptr_r;

  // A beat holds its slot from X0 until its write command is committed. The
  // ready flop looks one cycle ahead, so it counts the beat taken in this
  // cycle and ignores this cycle's commit. Pages are held for the two beats
  // ahead in the same way.
  logic ready_r;
  logic ready_nxt;
  logic queue_init_done;
  logic ctx_clear_busy_r;

  assign ready_nxt = queue_init_done && !ctx_clear_busy_r &&
                     ((slots_used + (WRITE_SLOT_W + 1)'(accept)) < (WRITE_SLOT_W + 1)'(WRITE_SLOTS)) &&
                     (pool_count > ($clog2(POOL_DEPTH + 1))'(in_flight + 2'(accept)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= ready_nxt;
    end
  end

  assign o_beat_ready = ready_r;
  assign accept = i_beat_valid && ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x1_valid_r <= 1'b0;
      x2_valid_r <= 1'b0;
      in_ptr_r   <= '0;
    end else begin
      x1_valid_r <= accept;
      x2_valid_r <= x1_valid_r;
      if (accept) begin
        in_ptr_r <= in_ptr_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      x1_r.sop         <= i_beat.sop;
      x1_r.eop         <= i_beat.eop;
      x1_r.drop        <= i_beat.drop;
      x1_r.slot        <= in_ptr_r[WRITE_SLOT_W-1:0];
      x1_r.ctx         <= in_ctx;
      x1_r.port        <= i_beat.egr_port;
      x1_r.tc          <= i_beat.tc;
      x1_r.src_sysport <= i_beat.src_sysport;
      x1_r.length      <= i_beat.length;
    end
    if (x1_valid_r) begin
      x2_r <= x1_r;
      x2_need_r <= NEED_W'(({1'b0, x1_r.length} + (LEN_W + 1)'(PAGE_BYTES - 1)) >> PAGE_SHIFT) +
                   NEED_W'(x1_r.length == '0);
    end
  end

  logic                    ctx_wr_en;
  logic       [CTXI_W-1:0] ctx_wr_addr;
  ctx_state_t              ctx_wr_data;

  pk_ram_1r1w #(
    .WIDTH($bits(ctx_state_t)),
    .DEPTH(CONTEXTS)
  ) u_ctx_ram (
    .i_clk    (i_clk),
    .i_wr_en  (ctx_wr_en),
    .i_wr_addr(ctx_wr_addr),
    .i_wr_data(ctx_wr_data),
    .i_rd_en  (accept),
    .i_rd_addr(in_ctx),
    .o_rd_data(ctx_rd_data)
  );

  // Payload store, read again when the write command is issued
  logic              payload_rd_en;
  logic [WRITE_SLOT_W-1:0] payload_rd_slot;
  logic [BEAT_W-1:0] payload_rd_data;

  pk_ram_1r1w #(
    .WIDTH      (BEAT_W),
    .DEPTH      (WRITE_SLOTS),
    .HOLD_OUTPUT(1'b0)
  ) u_payload_ram (
    .i_clk    (i_clk),
    .i_wr_en  (accept),
    .i_wr_addr(in_ptr_r[WRITE_SLOT_W-1:0]),
    .i_wr_data(i_beat.data),
    .i_rd_en  (payload_rd_en),
    .i_rd_addr(payload_rd_slot),
    .o_rd_data(payload_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Execute stage
  // ---------------------------------------------------------------------------

  // Context writes of the last two cycles, which the RAM read missed
  logic                        hist1_valid_r;
  logic       [    CTXI_W-1:0] hist1_addr_r;
  ctx_state_t                  hist1_data_r;
  logic                        hist2_valid_r;
  logic       [    CTXI_W-1:0] hist2_addr_r;
  ctx_state_t                  hist2_data_r;

  logic       [        PG_W:0] avail_r;
  logic       [        PG_W:0] avail_nxt;
  logic       [    NEED_W-1:0] ret_pages_r;
  logic                        free_seen_r;

  ctx_state_t                  cur;
  ctx_state_t                  nxt;
  logic                        admit;
  logic                        take_page;
  logic                        link_valid;
  logic       [      PG_W-1:0] link_from;
  wr_cmd_t                     cmd;
  logic                        close_normal;
  logic       [    NEED_W-1:0] ret_pages;
  logic       [    PORT_W-1:0] ret_port;
  logic                        desc_wr_valid;
  logic       [      PG_W-1:0] desc_wr_page;
  logic       [PKT_DESC_W-1:0] desc_wr_data;
  occ_event_t                  add_event;
  occ_event_t                  ret_event;
  logic                        arrival_valid;
  logic                        stat_overflow;
  logic                        stat_aborted;
  logic                        stat_protocol;

  always_comb begin
    cur = ctx_rd_data;
    if (hist2_valid_r && (hist2_addr_r == x2_r.ctx)) begin
      cur = hist2_data_r;
    end
    if (hist1_valid_r && (hist1_addr_r == x2_r.ctx)) begin
      cur = hist1_data_r;
    end
  end

  always_comb begin
    nxt           = cur;
    admit         = 1'b0;
    take_page     = 1'b0;
    link_valid    = 1'b0;
    link_from     = cur.tail;
    cmd           = '0;
    cmd.qid       = {cur.port, cur.tc};
    cmd.head      = cur.head;
    close_normal  = 1'b0;
    ret_pages     = '0;
    ret_port      = cur.port;
    add_event     = '0;
    arrival_valid = 1'b0;
    stat_overflow = 1'b0;
    stat_aborted  = 1'b0;
    stat_protocol = 1'b0;

    if (x2_valid_r) begin
      // A start on a context that still has a packet open discards the old one
      if (x2_r.sop && cur.open) begin
        stat_protocol = 1'b1;
        if (cur.admitted) begin
          nxt.admitted     = 1'b0;
          cmd.drop_chain   = 1'b1;
          cmd.head         = cur.head;
          cmd.pages        = cur.pages;
          ret_pages        = cur.pages_left;
          ret_port         = cur.port;
        end
      end

      // First beat and admission
      if (x2_r.sop) begin
        arrival_valid   = 1'b1;
        nxt.open        = 1'b1;
        nxt.admitted    = 1'b0;
        nxt.bad         = 1'b0;
        nxt.port        = x2_r.port;
        nxt.tc          = x2_r.tc;
        nxt.src_sysport = x2_r.src_sysport;
        nxt.length      = x2_r.length;
        nxt.pages       = '0;
        nxt.pages_left  = '0;
        if (x2_r.drop || (cur.open && cur.admitted)) begin
          // The new packet is discarded when its context broke the protocol
          nxt.admitted = 1'b0;
        end else if ((PG_W + 1)'(x2_need_r) <= avail_r) begin
          admit            = 1'b1;
          take_page        = 1'b1;
          nxt.admitted     = 1'b1;
          nxt.odd          = 1'b1;
          nxt.head         = pool_page;
          nxt.tail         = pool_page;
          nxt.second       = pool_page;
          nxt.pages        = NEED_W'(1'b1);
          nxt.pages_left   = x2_need_r - NEED_W'(1'b1);
          cmd.write        = 1'b1;
          cmd.page         = pool_page;
          cmd.beat         = 1'b0;
          add_event.valid  = 1'b1;
          add_event.port   = x2_r.port;
          add_event.pages  = x2_need_r;
        end else begin
          stat_overflow = 1'b1;
        end
      end else if (!cur.open) begin
        stat_protocol = 1'b1;
      end else if (cur.admitted && !cur.bad && !x2_r.drop) begin
        // Second beat of the page, or a new page
        if (cur.odd) begin
          cmd.write = 1'b1;
          cmd.page  = cur.tail;
          cmd.beat  = 1'b1;
          nxt.odd   = 1'b0;
        end else if (cur.pages_left != '0) begin
          take_page      = 1'b1;
          link_valid     = 1'b1;
          cmd.write      = 1'b1;
          cmd.page       = pool_page;
          cmd.beat       = 1'b0;
          nxt.odd        = 1'b1;
          nxt.tail       = pool_page;
          nxt.pages      = cur.pages + NEED_W'(1'b1);
          nxt.pages_left = cur.pages_left - NEED_W'(1'b1);
          if (cur.pages == NEED_W'(1'b1)) begin
            nxt.second = pool_page;
          end
        end else begin
          nxt.bad = 1'b1;
        end
      end

      // Close the packet at its last beat
      if (x2_r.eop && nxt.open) begin
        nxt.open = 1'b0;
        if (nxt.admitted && (x2_r.drop || nxt.bad)) begin
          stat_aborted     = 1'b1;
          cmd.drop_chain   = 1'b1;
          cmd.qid          = {nxt.port, nxt.tc};
          cmd.head         = nxt.head;
          cmd.pages        = nxt.pages;
          ret_pages        = nxt.pages_left;
          ret_port         = nxt.port;
        end else if (nxt.admitted) begin
          close_normal = 1'b1;
          cmd.enqueue  = 1'b1;
          cmd.qid      = {nxt.port, nxt.tc};
          cmd.head     = nxt.head;
          ret_pages    = nxt.pages_left;
          ret_port     = nxt.port;
        end else if (x2_r.drop) begin
          stat_aborted = 1'b1;
        end
      end
    end
  end

  assign ret_event.valid = (ret_pages != '0);
  assign ret_event.port  = ret_port;
  assign ret_event.pages = ret_pages;

  assign pool_pop      = take_page;
  assign desc_wr_valid = close_normal;
  assign desc_wr_page  = nxt.head;
  assign desc_wr_data  = {nxt.length, nxt.src_sysport, nxt.second};

  // The context table is cleared by a walk after reset, and no beat is
  // taken before the walk ends
  logic [CTXI_W-1:0] ctx_clear_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_clear_busy_r <= 1'b1;
      ctx_clear_addr_r <= '0;
    end else if (ctx_clear_busy_r) begin
      ctx_clear_addr_r <= ctx_clear_addr_r + 1'b1;
      if (ctx_clear_addr_r == CTXI_W'(CONTEXTS - 1)) begin
        ctx_clear_busy_r <= 1'b0;
      end
    end
  end

  assign ctx_wr_en     = x2_valid_r || ctx_clear_busy_r;
  assign ctx_wr_addr   = ctx_clear_busy_r ? ctx_clear_addr_r : x2_r.ctx;
  assign ctx_wr_data   = ctx_clear_busy_r ? '0 : nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist1_valid_r <= 1'b0;
      hist2_valid_r <= 1'b0;
    end else begin
      hist1_valid_r <= ctx_wr_en;
      hist2_valid_r <= hist1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    hist1_addr_r <= ctx_wr_addr;
    hist1_data_r <= ctx_wr_data;
    hist2_addr_r <= hist1_addr_r;
    hist2_data_r <= hist1_data_r;
  end

  // ---------------------------------------------------------------------------
  // Page accounting
  // ---------------------------------------------------------------------------

  // Free pages minus the pages promised to admitted packets still arriving.
  // Frees and returned promises land a cycle late, which only delays reuse.
  always_comb begin
    avail_nxt = avail_r + (PG_W + 1)'(free_seen_r) + (PG_W + 1)'(ret_pages_r);
    if (admit) begin
      avail_nxt = avail_nxt - (PG_W + 1)'(x2_need_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      avail_r     <= (PG_W + 1)'(PAGES);
      ret_pages_r <= '0;
      free_seen_r <= 1'b0;
    end else begin
      avail_r     <= avail_nxt;
      ret_pages_r <= ret_pages;
      free_seen_r <= mem_free_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer writes
  // ---------------------------------------------------------------------------

  // Each slot's command is written at X2 and read together with its payload
  // when it is issued. A command commits at W2, two cycles after its issue.
  // A slot may issue as soon as its payload is written, at X1, and a command
  // that is not yet in the RAM at issue is taken from the X2 result registers,
  // so an input that keeps up commits at X3. A write that the page memory
  // refuses is issued again from its own slot, and the younger command already
  // in W1 is dropped with it.
  localparam logic [1:0] CMD_FROM_RAM   = 2'd0;
  localparam logic [1:0] CMD_FROM_LATE  = 2'd1;
  localparam logic [1:0] CMD_FROM_EARLY = 2'd2;

  logic                  issue;
  logic [           1:0] issue_from;
  logic                  w1_valid_r;
  logic [WRITE_SLOT_W:0] w1_ptr_r;
  logic [           1:0] w1_from_r;
  logic                  w2_valid_r;
  logic [WRITE_SLOT_W:0] w2_ptr_r;
  logic [           1:0] w2_from_r;
  wr_cmd_t               cmd_ram_rd;
  wr_cmd_t               x3_cmd_r;
  wr_cmd_t               x4_cmd_r;
  wr_cmd_t               cmd_head;
  logic                  commit;
  logic                  refuse;
  logic                  abort_push;
  logic                  abort_push_ready;
  logic                  enq_valid;

  pk_ram_1r1w #(
    .WIDTH       ($bits(wr_cmd_t)),
    .DEPTH       (WRITE_SLOTS),
    .FORCE_MACROS(1'b1),
    .HOLD_OUTPUT (1'b0)
  ) u_cmd_ram (
    .i_clk    (i_clk),
    .i_wr_en  (x2_valid_r),
    .i_wr_addr(x2_r.slot),
    .i_wr_data(cmd),
    .i_rd_en  (issue),
    .i_rd_addr(issue_ptr_r[WRITE_SLOT_W-1:0]),
    .o_rd_data(cmd_ram_rd)
  );

  // A slot at X2 now finds its command two registers on at W2, and a slot at
  // X1 one register on
  always_comb begin
    if (issue_ptr_r == done_ptr_r) begin
      issue_from = x2_valid_r ? CMD_FROM_LATE : CMD_FROM_EARLY;
    end else if (issue_ptr_r == done_ptr_r + 1'b1) begin
      issue_from = CMD_FROM_EARLY;
    end else begin
      issue_from = CMD_FROM_RAM;
    end
  end

  always_ff @(posedge i_clk) begin
    x3_cmd_r <= cmd;
    x4_cmd_r <= x3_cmd_r;
  end

  always_comb begin
    case (w2_from_r)
      CMD_FROM_LATE:  cmd_head = x4_cmd_r;
      CMD_FROM_EARLY: cmd_head = x3_cmd_r;
      default:        cmd_head = cmd_ram_rd;
    endcase
  end

  assign issue           = (issue_ptr_r != in_ptr_r) && !refuse;
  assign payload_rd_en   = issue;
  assign payload_rd_slot = issue_ptr_r[WRITE_SLOT_W-1:0];

  // A packet is queued, and an aborted chain freed, only once every earlier
  // write has reached the page memory, so no read or reuse meets a stale page.
  assign mem_wr_valid = w2_valid_r && cmd_head.write;
  assign mem_wr_page  = cmd_head.page;
  assign mem_wr_beat  = cmd_head.beat;
  assign mem_wr_data  = payload_rd_data;
  assign abort_push   = w2_valid_r && cmd_head.drop_chain && !cmd_head.write;
  assign commit       = w2_valid_r && (cmd_head.write ? mem_wr_ready :
                                       (!cmd_head.drop_chain || abort_push_ready));
  assign refuse       = w2_valid_r && !commit;
  assign enq_valid    = commit && cmd_head.enqueue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_ptr_r   <= '0;
      issue_ptr_r  <= '0;
      commit_ptr_r <= '0;
      w1_valid_r   <= 1'b0;
      w2_valid_r   <= 1'b0;
    end else begin
      if (x2_valid_r) begin
        done_ptr_r <= done_ptr_r + 1'b1;
      end
      if (refuse) begin
        issue_ptr_r <= w2_ptr_r;
      end else if (issue) begin
        issue_ptr_r <= issue_ptr_r + 1'b1;
      end
      if (commit) begin
        commit_ptr_r <= commit_ptr_r + 1'b1;
      end
      w1_valid_r <= issue;
      w2_valid_r <= w1_valid_r && !refuse;
    end
  end

  always_ff @(posedge i_clk) begin
    w1_ptr_r  <= issue_ptr_r;
    w1_from_r <= issue_from;
    w2_ptr_r  <= w1_ptr_r;
    w2_from_r <= w1_from_r;
  end

  // ---------------------------------------------------------------------------
  // Queues and transmit
  // ---------------------------------------------------------------------------

  logic                 pkt_valid;
  logic                 pkt_ready;
  logic [     PG_W-1:0] pkt_head;
  logic [     PG_W-1:0] pkt_second;
  logic [    LEN_W-1:0] pkt_length;
  logic [SYSPORT_W-1:0] pkt_src_sysport;
  logic [   PORT_W-1:0] pkt_port;
  logic [     TC_W-1:0] pkt_tc;
  logic                 pkt_listed;
  logic [EGR_PORTS-1:0] xoff_r;
  logic [EGR_PORTS-1:0] held;
  logic                 start_valid;
  logic                 start_listed;
  logic [   PORT_W-1:0] start_port;
  logic                 hold_valid;
  logic                 hold_listed;
  logic [   PORT_W-1:0] hold_port;
  logic [     TC_W-1:0] hold_tc;
  logic [     PG_W-1:0] hold_page;

  // One register serves the selection and the reader's check at the first beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xoff_r <= '0;
    end else begin
      xoff_r <= i_xoff;
    end
  end

  pk_egr_tx_queue #(
    .PAGES(PAGES)
  ) u_queue (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_enq_valid    (enq_valid),
    .i_enq_qid      (cmd_head.qid),
    .i_enq_page     (cmd_head.head),
    .i_desc_wr_valid(desc_wr_valid),
    .i_desc_wr_page (desc_wr_page),
    .i_desc_wr_data (desc_wr_data),
    .i_xoff         (xoff_r),
    .o_pkt_valid    (pkt_valid),
    .i_pkt_ready    (pkt_ready),
    .o_pkt_head     (pkt_head),
    .o_pkt_second   (pkt_second),
    .o_pkt_length   (pkt_length),
    .o_pkt_src      (pkt_src_sysport),
    .o_pkt_port     (pkt_port),
    .o_pkt_tc       (pkt_tc),
    .o_pkt_listed   (pkt_listed),
    .i_start_valid  (start_valid),
    .i_start_listed (start_listed),
    .i_start_port   (start_port),
    .i_hold_valid   (hold_valid),
    .i_hold_listed  (hold_listed),
    .i_hold_port    (hold_port),
    .i_hold_tc      (hold_tc),
    .i_hold_page    (hold_page),
    .o_held         (held),
    .o_init_done    (queue_init_done)
  );

  logic                    next_rd_en;
  logic       [  PG_W-1:0] next_rd_addr;
  logic       [  PG_W-1:0] next_rd_data;
  logic       [PORT_W-1:0] free_port;
  logic                    abort_valid;
  logic                    abort_ready;
  logic       [  PG_W-1:0] abort_head;
  logic       [NEED_W-1:0] abort_pages;
  logic       [PORT_W-1:0] abort_port;
  logic [$clog2(ABORT_DEPTH+1)-1:0] abort_count;
  logic                    stat_sent;

  pk_ram_1r1w #(
    .WIDTH(PG_W),
    .DEPTH(PAGES)
  ) u_next_ram (
    .i_clk    (i_clk),
    .i_wr_en  (link_valid),
    .i_wr_addr(link_from),
    .i_wr_data(pool_page),
    .i_rd_en  (next_rd_en),
    .i_rd_addr(next_rd_addr),
    .o_rd_data(next_rd_data)
  );

  pk_fifo #(
    .WIDTH(PG_W + NEED_W + PORT_W),
    .DEPTH(ABORT_DEPTH)
  ) u_abort_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(abort_push),
    .o_ready(abort_push_ready),
    .i_data ({cmd_head.head, cmd_head.pages, cmd_head.qid[QID_W-1-:PORT_W]}),
    .o_valid(abort_valid),
    .i_ready(abort_ready),
    .o_data ({abort_head, abort_pages, abort_port}),
    .o_count(abort_count)
  );

  pk_egr_tx_read #(
    .PAGES (PAGES),
    .BANK_W(BANK_W)
  ) u_read (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_pkt_valid          (pkt_valid),
    .o_pkt_ready          (pkt_ready),
    .i_pkt_head           (pkt_head),
    .i_pkt_second         (pkt_second),
    .i_pkt_length         (pkt_length),
    .i_pkt_src            (pkt_src_sysport),
    .i_pkt_port           (pkt_port),
    .i_pkt_tc             (pkt_tc),
    .i_pkt_listed         (pkt_listed),
    .i_xoff               (xoff_r),
    .i_held               (held),
    .o_start_valid        (start_valid),
    .o_start_listed       (start_listed),
    .o_start_port         (start_port),
    .o_hold_valid         (hold_valid),
    .o_hold_listed        (hold_listed),
    .o_hold_port          (hold_port),
    .o_hold_tc            (hold_tc),
    .o_hold_page          (hold_page),
    .i_abort_valid        (abort_valid),
    .o_abort_ready        (abort_ready),
    .i_abort_head         (abort_head),
    .i_abort_pages        (abort_pages),
    .i_abort_port         (abort_port),
    .o_next_rd_en         (next_rd_en),
    .o_next_rd_addr       (next_rd_addr),
    .i_next_rd_data       (next_rd_data),
    .o_mem_rd_valid       (mem_rd_valid),
    .o_mem_rd_page        (mem_rd_page),
    .o_mem_rd_beat        (mem_rd_beat),
    .o_mem_next_bank_valid(mem_rd_next_bank_valid),
    .o_mem_next_bank      (mem_rd_next_bank),
    .i_mem_rd_valid       (mem_rd_data_valid),
    .i_mem_rd_data        (mem_rd_data),
    .o_free_valid         (mem_free_valid),
    .o_free_page          (mem_free_page),
    .o_free_port          (free_port),
    .o_tvalid             (o_tvalid),
    .i_tready             (i_tready),
    .o_tdata              (o_tdata),
    .o_tkeep              (o_tkeep),
    .o_tlast              (o_tlast),
    .o_tuser              (o_tuser),
    .o_sent               (stat_sent)
  );

  // ---------------------------------------------------------------------------
  // Port occupancy and arrival report
  // ---------------------------------------------------------------------------

  // A packet is charged its whole page count at admission. Pages it never
  // took come back when it closes or is dropped, and every page it took comes
  // back when the reader or the chain walker frees it. The three events of a
  // cycle are merged into at most three changes for distinct ports, so each
  // counter adds one signed change. Events pass two register stages to the
  // counters, and the arrival report is delayed to leave in the cycle the
  // occupancy first includes the packet.
  localparam int unsigned OCC_PG_W = PG_W + 1;
  localparam int unsigned DELTA_W = NEED_W + 2;
  localparam int unsigned CHANGES = 3;

  typedef struct packed {
    logic               valid;
    logic [PORT_W-1:0]  port;
    logic [DELTA_W-1:0] delta;
  } occ_change_t;

  occ_event_t                                   add_r;
  occ_event_t                                   ret_r;
  logic                                         free_r;
  logic         [     PORT_W-1:0]               free_port_r;
  occ_change_t  [    CHANGES-1:0]               change;
  occ_change_t  [    CHANGES-1:0]               change_r;
  logic         [  EGR_PORTS-1:0][OCC_PG_W-1:0] occ_r;
  logic         [            2:0]               arrival_valid_r;
  egr_arrival_t [            2:0]               arrival_r;

  // Merge by port: the admission takes a return and a free of its own port,
  // and the return takes a free of its port
  always_comb begin
    logic ret_on_add;
    logic free_on_add;
    logic free_on_ret;
    ret_on_add  = ret_r.valid && add_r.valid && (ret_r.port == add_r.port);
    free_on_add = free_r && add_r.valid && (free_port_r == add_r.port);
    free_on_ret = free_r && ret_r.valid && (free_port_r == ret_r.port) && !free_on_add;

    change[0].valid = add_r.valid;
    change[0].port  = add_r.port;
    change[0].delta = DELTA_W'(add_r.pages) - (ret_on_add ? DELTA_W'(ret_r.pages) : '0) -
                      DELTA_W'(free_on_add);
    change[1].valid = ret_r.valid && !ret_on_add;
    change[1].port  = ret_r.port;
    change[1].delta = '0 - DELTA_W'(ret_r.pages) - DELTA_W'(free_on_ret);
    change[2].valid = free_r && !free_on_add && !free_on_ret;
    change[2].port  = free_port_r;
    change[2].delta = '1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      add_r           <= '0;
      ret_r           <= '0;
      free_r          <= 1'b0;
      change_r        <= '0;
      occ_r           <= '0;
      arrival_valid_r <= '0;
    end else begin
      add_r    <= add_event;
      ret_r    <= ret_event;
      free_r   <= mem_free_valid;
      change_r <= change;
      for (int unsigned port = 0; port < EGR_PORTS; port++) begin
        logic [DELTA_W-1:0] delta;
        delta = '0;
        for (int unsigned index = 0; index < CHANGES; index++) begin
          if (change_r[index].valid && (change_r[index].port == PORT_W'(port))) begin
            delta = delta | change_r[index].delta;
          end
        end
        occ_r[port] <= occ_r[port] + {{(OCC_PG_W - DELTA_W) {delta[DELTA_W-1]}}, delta};
      end
      arrival_valid_r <= {arrival_valid_r[1:0], arrival_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    free_port_r <= free_port;
  end

  always_ff @(posedge i_clk) begin
    arrival_r[0].port    <= x2_r.port;
    arrival_r[0].tc      <= x2_r.tc;
    arrival_r[0].src_dev <= x2_r.src_sysport[SYSPORT_W-1-:DEV_W];
    arrival_r[0].length  <= x2_r.length;
    arrival_r[1]         <= arrival_r[0];
    arrival_r[2]         <= arrival_r[1];
  end

  always_comb begin
    for (int unsigned port = 0; port < EGR_PORTS; port++) begin
      o_port_occupancy[port] = OCC_W'({occ_r[port], PAGE_SHIFT'(0)});
    end
  end

  assign o_arrival_valid  = arrival_valid_r[2];
  assign o_arrival        = arrival_r[2];

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_stats <= '0;
    end else begin
      o_stats.pkt_sent      <= stat_sent;
      o_stats.drop_overflow <= stat_overflow;
      o_stats.pkt_aborted   <= stat_aborted;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // The configuration serves other units, the page memory's free count is
  // read by the checks only, and the pool and the write commands take the
  // page memory's offer and ready as they stand
  logic unused;
  assign unused = ^{i_cfg, mem_free_pages, abort_count, alloc_valid_nxt, mem_wr_ready_nxt};
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_page_when_needed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_page |-> pool_valid)
  else $error("pk_egr_tx: page pool empty at the execute stage");

  a_slot_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((in_ptr_r - done_ptr_r) <= (WRITE_SLOT_W + 1)'(2'd2)) &&
    ((issue_ptr_r - commit_ptr_r) <= (in_ptr_r - commit_ptr_r)) &&
    (slots_used <= (WRITE_SLOT_W + 1)'(WRITE_SLOTS)))
  else $error("pk_egr_tx: write slot pointers out of order");

  a_commit_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w2_valid_r |-> (w2_ptr_r == commit_ptr_r))
  else $error("pk_egr_tx: write command committed out of order");

  a_context_protocol :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !stat_protocol)
  else $error("pk_egr_tx: beat breaks the one-open-packet rule of its context");

  a_no_beat_while_clearing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctx_clear_busy_r |-> !x2_valid_r)
  else $error("pk_egr_tx: beat in the context pipeline during the table clear");

  a_no_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) x2_valid_r |-> !(nxt.bad && !cur.bad))
  else $error("pk_egr_tx: packet longer than its length field");

  a_avail_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) avail_r <= (PG_W + 1)'(PAGES))
  else $error("pk_egr_tx: page accounting out of range");

  a_avail_covers_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    avail_r <= mem_free_pages + (PG_W + 1)'(pool_count))
  else $error("pk_egr_tx: more pages promised than the memory holds");

  a_occ_changes_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(change_r[0].valid && change_r[1].valid && (change_r[0].port == change_r[1].port)) &&
    !(change_r[0].valid && change_r[2].valid && (change_r[0].port == change_r[2].port)) &&
    !(change_r[1].valid && change_r[2].valid && (change_r[1].port == change_r[2].port)))
  else $error("pk_egr_tx: two occupancy changes for one port in a cycle");

  a_input_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_beat_valid && !o_beat_ready) |=> (i_beat_valid && $stable(
      i_beat
  )))
  else $error("pk_egr_tx: input beat changed while waiting");
`endif

endmodule
