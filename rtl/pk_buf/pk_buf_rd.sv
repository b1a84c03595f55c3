// =============================================================================
// pk_buf_rd.sv : reference counts and page chain reader
// =============================================================================

module pk_buf_rd
  import pk_pkg::*;
#(
  parameter  build_t      BUILD       = BUILD_DEFAULT,
  parameter  int unsigned PQ_DEPTH    = 16,
  parameter  int unsigned BANKS       = 4,
  localparam int unsigned PAGES       = BUILD.buf_pages,
  localparam int unsigned PAGE_ADDR_W = $clog2(PAGES),
  localparam int unsigned BANK_W      = $clog2(BANKS),
  localparam int unsigned RECORD_W    = PAGE_ADDR_W + LEN_W + PORT_W + PKT_PAGES_W + 1
) (
  input logic i_clk,
  input logic i_rst_n,

  // Popped packets from the dequeue engine
  input  logic                i_pkt_valid,
  input  logic [   VOQ_W-1:0] i_pkt_voq,
  input  logic [RECORD_W-1:0] i_pkt_record,
  input  logic                i_pkt_flush,
  input  logic                i_pkt_burst_end,
  input  logic [   DEV_W-1:0] i_pkt_dst_dev,
  input  logic [  PORT_W-1:0] i_pkt_dst_port,
  input  logic [VOQ_GEN_W-1:0] i_pkt_gen,
  input  logic [   POOL_W-1:0] i_pkt_pool,
  input  logic [PKT_CELLS_W-1:0] i_pkt_cells,
  output logic                o_pkt_release,

  // Reference count tables
  output logic                   o_refs_rd_en,
  output logic [PAGE_ADDR_W-1:0] o_refs_rd_page,
  input  logic [  MC_REFS_W-1:0] i_refs_rd_data,
  input  logic [  MC_REFS_W-1:0] i_taken_rd_data,
  output logic                   o_taken_wr_valid,
  output logic [PAGE_ADDR_W-1:0] o_taken_wr_page,
  output logic [  MC_REFS_W-1:0] o_taken_wr_data,

  // Page chain reads
  output logic                   o_chain_rd_en,
  output logic [PAGE_ADDR_W-1:0] o_chain_rd_page,
  input  logic [PAGE_ADDR_W-1:0] i_chain_rd_data,

  // Page memory reads
  output logic                   o_mem_rd_valid,
  output logic [PAGE_ADDR_W-1:0] o_mem_rd_page,
  output logic                   o_mem_rd_beat,
  output logic                   o_mem_rd_next_bank_valid,
  output logic [     BANK_W-1:0] o_mem_rd_next_bank,
  input  logic                   i_mem_rd_valid,
  input  logic [     BEAT_W-1:0] i_mem_rd_data,

  // Page frees, held back while an aborted chain drains
  output logic                   o_free_valid,
  output logic [PAGE_ADDR_W-1:0] o_free_page,
  input  logic                   i_free_hold,

  // Beats to pk_seg
  output logic      o_seg_valid,
  input  logic      i_seg_ready,
  output seg_beat_t o_seg,

  output logic       o_page_rel_valid,
  output page_rel_t  o_page_rel,
  output buf_stats_t o_stats
);

  // Beats read and not yet taken by pk_seg. Eight cover the eight cycles
  // from the read decision through the page memory, the output queue RAM
  // and the output register to the credit return.
  localparam int unsigned OUT_DEPTH  = 8;
  localparam int unsigned CREDIT_W   = $clog2(OUT_DEPTH + 1);

  // Page memory data returns three cycles after the read, which leaves one
  // cycle after the decision
  localparam int unsigned READ_DELAY = 4;
  localparam int unsigned META_CNT_W = $clog2(READ_DELAY + 1);

  // Output queue RAM, holding the credits that the two output slots do not
  localparam int unsigned OUT_RAM_DEPTH = OUT_DEPTH - 2;
  localparam int unsigned OUT_CNT_W     = $clog2(OUT_RAM_DEPTH + 4);
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned BEAT_IDX_W = LEN_W - BEAT_SHIFT;

  // ---------------------------------------------------------------------------
  // Local types
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [PAGE_ADDR_W-1:0] first_page;
    logic [LEN_W-1:0]       length;
    logic [PORT_W-1:0]      src_port;
    logic [PKT_PAGES_W-1:0] pages;
    logic                   mc;
  } record_t;

  typedef struct packed {
    logic [VOQ_W-1:0]     voq;
    record_t              record;
    logic                 flush;
    logic                 burst_end;
    logic [DEV_W-1:0]     dst_dev;
    logic [PORT_W-1:0]    dst_port;
    logic [VOQ_GEN_W-1:0] gen;
    logic [POOL_W-1:0]    pool;
    logic [PKT_CELLS_W-1:0] cells;
    logic                 taken_held;
    logic [MC_REFS_W-1:0] taken;
  } ref_op_t;

  // One packet for the reader
  typedef struct packed {
    logic [PAGE_ADDR_W-1:0] first_page;
    logic [LEN_W-1:0]       length;
    logic [BEAT_IDX_W-1:0]  last_beat;
    logic [BEAT_CNT_W-1:0]  last_bytes;
    logic [PORT_W-1:0]      src_port;
    logic [TC_W-1:0]        tc;
    logic                   mc;
    logic                   free;
    logic                   flush;
    logic                   burst_end;
    logic [DEV_W-1:0]       dst_dev;
    logic [PORT_W-1:0]      dst_port;
    logic [VOQ_GEN_W-1:0]   gen;
    logic [POOL_W-1:0]      pool;
    logic [PKT_CELLS_W-1:0] cells;
  } entry_t;

  typedef struct packed {
    entry_t               entry;
    logic                 taken_write;
    logic [MC_REFS_W-1:0] taken;
    page_rel_t            page_rel;
  } ref_done_t;

  // Everything of an output beat but its data
  typedef struct packed {
    logic [BEAT_CNT_W-1:0] bytes;
    logic                  sop;
    logic                  eop;
    logic                  burst_end;
    logic [DEV_W-1:0]      dst_dev;
    logic [TC_W-1:0]       tc;
    logic [PORT_W-1:0]     dst_port;
    logic [PORT_W-1:0]     src_port;
    logic [LEN_W-1:0]      length;
    logic                  mc;
    logic [VOQ_GEN_W-1:0]  gen;
    logic [POOL_W-1:0]     pool;
    logic [PKT_CELLS_W-1:0] cells;
  } meta_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);
  localparam int unsigned META_W  = $bits(meta_t);

  // ---------------------------------------------------------------------------
  // Reference counts
  // ---------------------------------------------------------------------------

  // A multicast chain has a count of readers started. The reader that
  // reaches the replica count clears it and frees the pages. Stage 0 reads
  // both tables, stage 2 decides and stage 3 writes, so stages 0 to 2 keep
  // the newest count written for their page.
  logic      r1_valid_r;
  logic      r2_valid_r;
  logic      r3_valid_r;
  ref_op_t   r0_op;
  ref_op_t   r1_r;
  ref_op_t   r1_nxt;
  ref_op_t   r2_r;
  ref_done_t r3_r;
  ref_done_t r3_nxt;

  logic      r3_count_write;

  assign r3_count_write = r3_valid_r && r3_r.taken_write;

  always_comb begin
    r0_op           = '0;
    r0_op.voq       = i_pkt_voq;
    r0_op.record    = record_t'(i_pkt_record);
    r0_op.flush     = i_pkt_flush;
    r0_op.burst_end = i_pkt_burst_end;
    r0_op.dst_dev   = i_pkt_dst_dev;
    r0_op.dst_port  = i_pkt_dst_port;
    r0_op.gen       = i_pkt_gen;
    r0_op.pool      = i_pkt_pool;
    r0_op.cells     = i_pkt_cells;
    if (r3_count_write && (o_taken_wr_page == r0_op.record.first_page)) begin
      r0_op.taken_held = 1'b1;
      r0_op.taken      = r3_r.taken;
    end

    r1_nxt = r1_r;
    if (r3_count_write && (o_taken_wr_page == r1_r.record.first_page)) begin
      r1_nxt.taken_held = 1'b1;
      r1_nxt.taken      = r3_r.taken;
    end
  end

  assign o_refs_rd_en   = i_pkt_valid && r0_op.record.mc;
  assign o_refs_rd_page = r0_op.record.first_page;

  logic [MC_REFS_W-1:0] taken;
  logic [MC_REFS_W-1:0] taken_next;
  logic                 last_reader;
  logic [    LEN_W-1:0] length_m1;

  always_comb begin
    if (r3_count_write && (o_taken_wr_page == r2_r.record.first_page)) begin
      taken = r3_r.taken;
    end else if (r2_r.taken_held) begin
      taken = r2_r.taken;
    end else begin
      taken = i_taken_rd_data;
    end
    taken_next              = taken + 1'b1;
    last_reader             = !r2_r.record.mc || (taken_next == i_refs_rd_data);
    length_m1               = r2_r.record.length - 1'b1;

    r3_nxt                  = '0;
    r3_nxt.entry.first_page = r2_r.record.first_page;
    r3_nxt.entry.length     = r2_r.record.length;
    r3_nxt.entry.last_beat  = length_m1[LEN_W-1:BEAT_SHIFT];
    r3_nxt.entry.last_bytes = BEAT_CNT_W'(length_m1[BEAT_SHIFT-1:0]) + 1'b1;
    r3_nxt.entry.src_port   = r2_r.record.src_port;
    r3_nxt.entry.tc         = r2_r.voq[TC_W-1:0];
    r3_nxt.entry.mc         = r2_r.record.mc;
    r3_nxt.entry.free       = last_reader;
    r3_nxt.entry.flush      = r2_r.flush;
    r3_nxt.entry.burst_end  = r2_r.burst_end;
    r3_nxt.entry.dst_dev    = r2_r.dst_dev;
    r3_nxt.entry.dst_port   = r2_r.dst_port;
    r3_nxt.entry.gen        = r2_r.gen;
    r3_nxt.entry.pool       = r2_r.pool;
    r3_nxt.entry.cells      = r2_r.cells;
    r3_nxt.taken_write      = r2_r.record.mc;
    r3_nxt.taken            = last_reader ? '0 : taken_next;
    r3_nxt.page_rel.mc      = r2_r.record.mc;
    r3_nxt.page_rel.voq     = r2_r.voq;
    r3_nxt.page_rel.pages   = last_reader ? r2_r.record.pages : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_valid_r <= 1'b0;
      r2_valid_r <= 1'b0;
      r3_valid_r <= 1'b0;
    end else begin
      r1_valid_r <= i_pkt_valid;
      r2_valid_r <= r1_valid_r;
      r3_valid_r <= r2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    r1_r <= r0_op;
    r2_r <= r1_nxt;
    r3_r <= r3_nxt;
  end

  assign o_taken_wr_valid = r3_count_write;
  assign o_taken_wr_page  = r3_r.entry.first_page;
  assign o_taken_wr_data  = r3_r.taken;

  assign o_page_rel_valid = r3_valid_r;
  assign o_page_rel       = r3_r.page_rel;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_stats <= '0;
    end else begin
      o_stats              <= '0;
      o_stats.pkt_dequeued <= r2_valid_r && !r2_r.flush;
      o_stats.pkt_flushed  <= r2_valid_r && r2_r.flush;
    end
  end

  // ---------------------------------------------------------------------------
  // Packet queue
  // ---------------------------------------------------------------------------

  localparam int unsigned PQ_COUNT_W = $clog2(PQ_DEPTH + 1);

  logic                    pq_ready;
  logic                    pq_valid;
  logic                    pq_pop;
  logic   [   ENTRY_W-1:0] pq_data;
  // verilator lint_off UNUSEDSIGNAL
  // The dequeue engine's slot count keeps the queue from overflowing
  logic   [PQ_COUNT_W-1:0] pq_count;
  // verilator lint_on UNUSEDSIGNAL
  entry_t                  pq_head;

  pk_fifo_ram #(
    .WIDTH       (ENTRY_W),
    .DEPTH       (PQ_DEPTH),
    .FORCE_MACROS(1'b1)
  ) u_packets (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(r3_valid_r),
    .o_ready(pq_ready),
    .i_data (r3_r.entry),
    .o_valid(pq_valid),
    .i_ready(pq_pop),
    .o_data (pq_data),
    .o_count(pq_count)
  );

  assign pq_head       = entry_t'(pq_data);
  assign o_pkt_release = pq_pop;

  // ---------------------------------------------------------------------------
  // Chain reader
  // ---------------------------------------------------------------------------

  // Beat b of a packet is beat b[0] of its page b / 2. The next page is read
  // from the chain table at the first beat of a page and is back two cycles
  // later, when the first beat of that page is due.
  logic                     cur_valid_r;
  entry_t                   cur_r;
  logic   [ BEAT_IDX_W-1:0] beat_r;
  logic   [PAGE_ADDR_W-1:0] page_r;
  logic   [PAGE_ADDR_W-1:0] next_page_r;
  logic                     next_valid_r;
  logic                     chain_d1_r;
  logic                     chain_d2_r;
  logic   [   CREDIT_W-1:0] credit_r;

  logic                     new_page;
  logic   [PAGE_ADDR_W-1:0] next_page;
  logic                     next_known;
  logic   [PAGE_ADDR_W-1:0] page;
  logic                     page_known;
  logic                     last;
  logic                     page_end;
  logic                     frees;
  logic                     skip;
  logic                     reads;
  logic                     issue;
  logic                     done;
  logic                     load;
  logic                     more_pages;
  logic                     out_pop;

  always_comb begin
    new_page   = (beat_r != '0) && !beat_r[0];
    next_page  = chain_d2_r ? i_chain_rd_data : next_page_r;
    next_known = chain_d2_r || next_valid_r;
    if (beat_r == '0) begin
      page = cur_r.first_page;
    end else if (new_page) begin
      page = next_page;
    end else begin
      page = page_r;
    end
    page_known = !new_page || next_known;
    last = (beat_r == cur_r.last_beat);
    page_end = beat_r[0] || last;
    frees = cur_r.free && page_end;
    more_pages = (beat_r[BEAT_IDX_W-1:1] != cur_r.last_beat[BEAT_IDX_W-1:1]);

    // A flushed packet that frees nothing has no page to visit. One that
    // frees its chain walks it at the read rate without reading.
    skip = cur_r.flush && !cur_r.free;
    reads = !cur_r.flush;
    issue      = cur_valid_r && !skip && page_known && (!reads || (credit_r != '0)) &&
                 !(frees && i_free_hold);
    done = cur_valid_r && (skip || (issue && last));
    load = !cur_valid_r || done;
  end

  assign pq_pop          = load && pq_valid;
  assign o_chain_rd_en   = issue && !beat_r[0] && more_pages;
  assign o_chain_rd_page = page;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r  <= 1'b0;
      beat_r       <= '0;
      next_valid_r <= 1'b0;
      chain_d1_r   <= 1'b0;
      chain_d2_r   <= 1'b0;
      credit_r     <= CREDIT_W'(OUT_DEPTH);
    end else begin
      if (load) begin
        cur_valid_r <= pq_valid;
        beat_r      <= '0;
      end else if (issue) begin
        beat_r <= beat_r + 1'b1;
      end
      if (issue && new_page) begin
        next_valid_r <= 1'b0;
      end else if (chain_d2_r) begin
        next_valid_r <= 1'b1;
      end
      chain_d1_r <= o_chain_rd_en;
      chain_d2_r <= chain_d1_r;
      credit_r   <= credit_r - CREDIT_W'(issue && reads) + CREDIT_W'(out_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      cur_r <= pq_head;
    end
    if (issue) begin
      page_r <= page;
    end
    if (chain_d2_r) begin
      next_page_r <= i_chain_rd_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Page memory reads and frees
  // ---------------------------------------------------------------------------

  // The read goes out one cycle after the decision, and the page memory
  // avoids allocating in the bank of the page decided now.
  logic                   rd_valid_r;
  logic [PAGE_ADDR_W-1:0] rd_page_r;
  logic                   rd_beat_r;
  logic                   free_d1_r;
  logic                   free_d2_r;
  logic [PAGE_ADDR_W-1:0] free_page_d1_r;
  logic [PAGE_ADDR_W-1:0] free_page_d2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
      free_d1_r  <= 1'b0;
      free_d2_r  <= 1'b0;
    end else begin
      rd_valid_r <= issue && reads;
      free_d1_r  <= issue && frees;
      free_d2_r  <= free_d1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_page_r      <= page;
    rd_beat_r      <= beat_r[0];
    free_page_d1_r <= page;
    free_page_d2_r <= free_page_d1_r;
  end

  assign o_mem_rd_valid = rd_valid_r;
  assign o_mem_rd_page  = rd_page_r;
  assign o_mem_rd_beat  = rd_beat_r;

  always_comb begin
    if (cur_valid_r) begin
      o_mem_rd_next_bank_valid = reads && !skip && page_known;
      o_mem_rd_next_bank       = page[BANK_W-1:0];
    end else begin
      o_mem_rd_next_bank_valid = pq_valid && !pq_head.flush;
      o_mem_rd_next_bank       = pq_head.first_page[BANK_W-1:0];
    end
  end

  // Frees go out two cycles after the last read of the page, which is after
  // the page memory has taken the read.
  assign o_free_valid = free_d2_r;
  assign o_free_page  = free_page_d2_r;

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------

  meta_t                     issue_meta;
  logic  [   READ_DELAY-1:0] meta_valid_r;
  meta_t                     meta_r       [READ_DELAY];
  logic  [   META_CNT_W-1:0] meta_count;
  logic                      out_valid;
  logic  [BEAT_W+META_W-1:0] out_data;
  logic  [    OUT_CNT_W-1:0] out_count;
  meta_t                     out_meta;

  always_comb begin
    issue_meta.bytes     = last ? cur_r.last_bytes : BEAT_CNT_W'(BEAT_BYTES);
    issue_meta.sop       = (beat_r == '0);
    issue_meta.eop       = last;
    issue_meta.burst_end = last && cur_r.burst_end;
    issue_meta.dst_dev   = cur_r.dst_dev;
    issue_meta.tc        = cur_r.tc;
    issue_meta.dst_port  = cur_r.dst_port;
    issue_meta.src_port  = cur_r.src_port;
    issue_meta.length    = cur_r.length;
    issue_meta.mc        = cur_r.mc;
    issue_meta.gen       = cur_r.gen;
    issue_meta.pool      = cur_r.pool;
    issue_meta.cells     = cur_r.cells;
  end

  // The beat's metadata follows its read at the fixed read delay
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_valid_r <= '0;
    end else begin
      meta_valid_r <= {meta_valid_r[READ_DELAY-2:0], issue && reads};
    end
  end

  always_ff @(posedge i_clk) begin
    meta_r[0] <= issue_meta;
    for (int unsigned stage = 1; stage < READ_DELAY; stage++) begin
      meta_r[stage] <= meta_r[stage-1];
    end
  end

  always_comb begin
    meta_count = '0;
    for (int unsigned stage = 0; stage < READ_DELAY; stage++) begin
      meta_count = meta_count + META_CNT_W'(meta_valid_r[stage]);
    end
  end

  pk_buf_out #(
    .WIDTH(BEAT_W + META_W),
    .DEPTH(OUT_RAM_DEPTH)
  ) u_out (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_mem_rd_valid),
    .i_data ({i_mem_rd_data, meta_r[READ_DELAY-1]}),
    .o_valid(out_valid),
    .i_ready(i_seg_ready),
    .o_data (out_data),
    .o_count(out_count)
  );

  assign out_pop     = out_valid && i_seg_ready;
  assign out_meta    = meta_t'(out_data[META_W-1:0]);
  assign o_seg_valid = out_valid;

  always_comb begin
    o_seg           = '0;
    o_seg.data      = out_data[BEAT_W+META_W-1:META_W];
    o_seg.bytes     = out_meta.bytes;
    o_seg.sop       = out_meta.sop;
    o_seg.eop       = out_meta.eop;
    o_seg.burst_end = out_meta.burst_end;
    o_seg.dst_dev   = out_meta.dst_dev;
    o_seg.tc        = out_meta.tc;
    o_seg.dst_port  = out_meta.dst_port;
    o_seg.src_port  = out_meta.src_port;
    o_seg.length    = out_meta.length;
    o_seg.mc        = out_meta.mc;
    o_seg.gen       = out_meta.gen;
    o_seg.pool      = out_meta.pool;
    o_seg.cells     = out_meta.cells;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_packet_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r3_valid_r |-> pq_ready)
  else $error("pk_buf_rd: packet queue overflows");

  a_meta_with_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mem_rd_valid == meta_valid_r[READ_DELAY-1])
  else $error("pk_buf_rd: read data out of step with its metadata");

  a_credit_matches_queues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(credit_r) + int'(meta_count) + int'(out_count) == int'(OUT_DEPTH))
  else $error("pk_buf_rd: output credit does not match the queued beats");

  a_chain_page_returned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chain_d2_r |-> !next_valid_r)
  else $error("pk_buf_rd: chain read returned over an unused page");

  a_refs_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (r2_valid_r && r2_r.record.mc) |-> (i_refs_rd_data != '0) && (taken < i_refs_rd_data))
  else $error("pk_buf_rd: page %0d read by more replicas than its count", r2_r.record.first_page);

  a_seg_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_seg_valid && !i_seg_ready) |=> (!i_rst_n || (o_seg_valid && $stable(
      o_seg
  ))))
  else $error("pk_buf_rd: beat changed while waiting");
`endif

endmodule
