// =============================================================================
// pk_buf_enq.sv : descriptor enqueue pipeline of the ingress buffer
// =============================================================================

module pk_buf_enq
  import pk_pkg::*;
#(
  parameter  build_t      BUILD       = BUILD_DEFAULT,
  localparam int unsigned VOQS        = BUILD.voqs,
  localparam int unsigned DESCS       = BUILD.descriptors,
  localparam int unsigned PAGES       = BUILD.buf_pages,
  localparam int unsigned VOQ_ADDR_W  = $clog2(VOQS),
  localparam int unsigned DESC_ADDR_W = $clog2(DESCS),
  localparam int unsigned PAGE_ADDR_W = $clog2(PAGES),
  localparam int unsigned COUNT_W     = DESC_ADDR_W + 1,
  localparam int unsigned COST_W      = LEN_W + 1,
  localparam int unsigned LIST_LINK_W = DESC_ADDR_W + COST_W + PKT_CELLS_W,
  localparam int unsigned LIST_W      = COUNT_W + 2 * DESC_ADDR_W + 2 * LIST_LINK_W,
  localparam int unsigned RECORD_W    = PAGE_ADDR_W + LEN_W + PORT_W + PKT_PAGES_W + 1
) (
  input logic       i_clk,
  input logic       i_rst_n,
  input logic [7:0] i_pkt_overhead,
  input logic       i_init_done,

  // Descriptors from pk_voq
  input  logic                 i_desc_valid,
  output logic                 o_desc_ready,
  input  desc_enq_t            i_desc,
  output logic      [DESC_W:0] o_free_descs,

  // Descriptors returned by the dequeue engine
  input logic                   i_desc_free_valid,
  input logic [DESC_ADDR_W-1:0] i_desc_free,

  // Dequeue counts, as written by the dequeue engine
  input logic                  i_deq_wr_valid,
  input logic [VOQ_ADDR_W-1:0] i_deq_wr_voq,
  input logic [   COUNT_W-1:0] i_deq_wr_count,

  // List state and dequeue count reads
  output logic                  o_rd_en,
  output logic [VOQ_ADDR_W-1:0] o_rd_voq,
  input  logic [    LIST_W-1:0] i_list_rd_data,
  input  logic [   COUNT_W-1:0] i_deq_rd_data,

  // Table writes
  output logic                   o_list_wr_valid,
  output logic [ VOQ_ADDR_W-1:0] o_list_wr_voq,
  output logic [     LIST_W-1:0] o_list_wr_data,
  output logic                   o_link_wr_valid,
  output logic [DESC_ADDR_W-1:0] o_link_wr_desc,
  output logic [LIST_LINK_W-1:0] o_link_wr_data,
  output logic                   o_record_wr_valid,
  output logic [DESC_ADDR_W-1:0] o_record_wr_desc,
  output logic [   RECORD_W-1:0] o_record_wr_data,
  output logic                   o_refs_wr_valid,
  output logic [PAGE_ADDR_W-1:0] o_refs_wr_page,
  output logic [  MC_REFS_W-1:0] o_refs_wr_data
);

  // ---------------------------------------------------------------------------
  // Local types
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [DESC_ADDR_W-1:0] desc;
    logic [COST_W-1:0]      cost;
    logic [PKT_CELLS_W-1:0] cells;
  } link_t;

  // Enqueue-side state of a VOQ list. Element n of the VOQ goes to sub-list
  // n[0]. The first field holds the element that found its sub-list empty.
  typedef struct packed {
    logic [COUNT_W-1:0]          count;
    logic [1:0][DESC_ADDR_W-1:0] tail;
    link_t [1:0]                 first;
  } list_t;

  typedef struct packed {
    logic [PAGE_ADDR_W-1:0] first_page;
    logic [LEN_W-1:0]       length;
    logic [PORT_W-1:0]      src_port;
    logic [PKT_PAGES_W-1:0] pages;
    logic                   mc;
  } record_t;

  typedef struct packed {
    logic [VOQ_ADDR_W-1:0]  voq;
    logic [DESC_ADDR_W-1:0] desc;
    record_t                record;
    logic                   set_refs;
    logic [MC_REFS_W-1:0]   refs;
    logic [COST_W-1:0]      cost;
    logic                   list_held;
    list_t                  list;
    logic                   deq_held;
    logic [COUNT_W-1:0]     deq;
  } stage_t;

  typedef struct packed {
    logic [VOQ_ADDR_W-1:0]  voq;
    logic [DESC_ADDR_W-1:0] desc;
    record_t                record;
    logic                   refs_valid;
    logic [MC_REFS_W-1:0]   refs;
    list_t                  list;
    logic                   link_valid;
    logic [DESC_ADDR_W-1:0] link_desc;
    link_t                  link;
  } write_t;

  // ---------------------------------------------------------------------------
  // Descriptor allocation
  // ---------------------------------------------------------------------------

  // Never-used descriptors are handed out in order before the free list, so
  // the free list needs no initialization after reset.
  localparam int unsigned FIFO_COUNT_W = $clog2(DESCS + 1);

  logic [   DESC_ADDR_W:0] fresh_r;
  logic                    fresh_left;
  logic                    free_list_valid;
  logic                    free_list_ready;
  logic [ DESC_ADDR_W-1:0] free_list_desc;
  logic [FIFO_COUNT_W-1:0] free_list_count;
  logic [        DESC_W:0] free_descs_r;
  logic                    ready_r;
  logic                    accept;
  logic                    take_fresh;
  logic                    take_listed;
  logic [   DESC_ADDR_W:0] fresh_nxt;
  logic [FIFO_COUNT_W-1:0] free_list_count_nxt;
  logic [ DESC_ADDR_W-1:0] new_desc;

  // The ready is loaded with the next cycle's value. The free list shows a
  // word whenever it holds one, so its count tells whether it will.
  assign fresh_left   = (fresh_r != (DESC_ADDR_W + 1)'(DESCS));
  assign o_desc_ready = ready_r;
  assign accept       = i_desc_valid && ready_r;
  assign take_fresh   = accept && fresh_left;
  assign take_listed  = accept && !fresh_left;
  assign new_desc     = fresh_left ? fresh_r[DESC_ADDR_W-1:0] : free_list_desc;

  assign fresh_nxt           = fresh_r + (DESC_ADDR_W + 1)'(take_fresh);
  assign free_list_count_nxt = free_list_count + FIFO_COUNT_W'(i_desc_free_valid)
                             - FIFO_COUNT_W'(take_listed);

  pk_fifo_ram #(
    .WIDTH(DESC_ADDR_W),
    .DEPTH(DESCS)
  ) u_free_list (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_desc_free_valid),
    .o_ready(free_list_ready),
    .i_data (i_desc_free),
    .o_valid(free_list_valid),
    .i_ready(take_listed),
    .o_data (free_list_desc),
    .o_count(free_list_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r      <= '0;
      free_descs_r <= (DESC_W + 1)'(DESCS);
      ready_r      <= 1'b0;
    end else begin
      fresh_r      <= fresh_nxt;
      free_descs_r <= free_descs_r - (DESC_W + 1)'(accept) + (DESC_W + 1)'(i_desc_free_valid);
      ready_r      <= i_init_done && ((fresh_nxt != (DESC_ADDR_W + 1)'(DESCS))
                                   || (free_list_count_nxt != '0));
    end
  end

  assign o_free_descs = free_descs_r;

  // ---------------------------------------------------------------------------
  // Pipeline
  // ---------------------------------------------------------------------------

  // Stage 0 reads the list state and the dequeue count, stage 2 sees the
  // data, and stage 3 writes. Writes to the same VOQ in stages 0 to 2 are
  // not in the read data, so each stage holds the newest one it has seen.
  logic   s1_valid_r;
  logic   s2_valid_r;
  logic   s3_valid_r;
  stage_t s1_r;
  stage_t s2_r;
  write_t s3_r;
  stage_t s1_nxt;
  stage_t s2_nxt;
  write_t s3_nxt;

  assign o_rd_en  = accept;
  assign o_rd_voq = i_desc.voq[VOQ_ADDR_W-1:0];

  always_comb begin
    s1_nxt                   = '0;
    s1_nxt.voq               = i_desc.voq[VOQ_ADDR_W-1:0];
    s1_nxt.desc              = new_desc;
    s1_nxt.record.first_page = i_desc.first_page[PAGE_ADDR_W-1:0];
    s1_nxt.record.length     = i_desc.length;
    s1_nxt.record.src_port   = i_desc.src_port;
    s1_nxt.record.pages      = i_desc.pages;
    s1_nxt.record.mc         = i_desc.mc;
    s1_nxt.set_refs          = i_desc.mc && i_desc.set_refs;
    s1_nxt.refs              = i_desc.refs;
    if (s3_valid_r && (s3_r.voq == s1_nxt.voq)) begin
      s1_nxt.list_held = 1'b1;
      s1_nxt.list      = s3_r.list;
    end
    if (i_deq_wr_valid && (i_deq_wr_voq == s1_nxt.voq)) begin
      s1_nxt.deq_held = 1'b1;
      s1_nxt.deq      = i_deq_wr_count;
    end
  end

  always_comb begin
    s2_nxt      = s1_r;
    s2_nxt.cost = COST_W'(s1_r.record.length) + COST_W'(i_pkt_overhead);
    if (s3_valid_r && (s3_r.voq == s1_r.voq)) begin
      s2_nxt.list_held = 1'b1;
      s2_nxt.list      = s3_r.list;
    end
    if (i_deq_wr_valid && (i_deq_wr_voq == s1_r.voq)) begin
      s2_nxt.deq_held = 1'b1;
      s2_nxt.deq      = i_deq_wr_count;
    end
  end

  // Cells a packet can make in its pool: its cost covers the length, and the
  // packet header and the cell payload come from the cell format. The count
  // goes with the cost in the link, so the pop needs no compare chain.
  localparam int unsigned COST_SUM_W = COST_W + 1;

  function automatic logic [PKT_CELLS_W-1:0] pkt_cells(logic [COST_W-1:0] cost);
    logic [PKT_CELLS_W-1:0] cells;
    cells = PKT_CELLS_W'(1);
    for (int unsigned k = 1; k < PKT_CELLS_MAX; k++) begin
      if (COST_SUM_W'(cost) + COST_SUM_W'(PKT_HDR_BYTES) > COST_SUM_W'(k * CELL_MAX_PAYLOAD)) begin
        cells = PKT_CELLS_W'(k + 1);
      end
    end
    return cells;
  endfunction

  // Stage 2 decides where the descriptor goes. An element whose sub-list is
  // empty, counting every pop up to the previous cycle, becomes that
  // sub-list's first. Any other element is linked behind the sub-list tail.
  list_t               list;
  logic  [COUNT_W-1:0] deq;
  logic  [COUNT_W-1:0] backlog;
  logic                sub;
  logic                empty_sub;
  link_t               new_link;

  always_comb begin
    if (s3_valid_r && (s3_r.voq == s2_r.voq)) begin
      list = s3_r.list;
    end else if (s2_r.list_held) begin
      list = s2_r.list;
    end else begin
      list = list_t'(i_list_rd_data);
    end

    if (i_deq_wr_valid && (i_deq_wr_voq == s2_r.voq)) begin
      deq = i_deq_wr_count;
    end else if (s2_r.deq_held) begin
      deq = s2_r.deq;
    end else begin
      deq = i_deq_rd_data;
    end

    backlog               = list.count - deq;
    sub                   = list.count[0];
    empty_sub             = (backlog[COUNT_W-1:1] == '0);
    new_link              = '{desc: s2_r.desc, cost: s2_r.cost, cells: pkt_cells(s2_r.cost)};

    s3_nxt                = '0;
    s3_nxt.voq            = s2_r.voq;
    s3_nxt.desc           = s2_r.desc;
    s3_nxt.record         = s2_r.record;
    s3_nxt.refs_valid     = s2_r.set_refs;
    s3_nxt.refs           = s2_r.refs;
    s3_nxt.list           = list;
    s3_nxt.list.count     = list.count + 1'b1;
    s3_nxt.list.tail[sub] = s2_r.desc;
    if (empty_sub) begin
      s3_nxt.list.first[sub] = new_link;
    end
    s3_nxt.link_valid = !empty_sub;
    s3_nxt.link_desc  = list.tail[sub];
    s3_nxt.link       = new_link;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= accept;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_r <= s1_nxt;
    s2_r <= s2_nxt;
    s3_r <= s3_nxt;
  end

  // ---------------------------------------------------------------------------
  // Table writes
  // ---------------------------------------------------------------------------

  assign o_list_wr_valid   = s3_valid_r;
  assign o_list_wr_voq     = s3_r.voq;
  assign o_list_wr_data    = s3_r.list;
  assign o_link_wr_valid   = s3_valid_r && s3_r.link_valid;
  assign o_link_wr_desc    = s3_r.link_desc;
  assign o_link_wr_data    = s3_r.link;
  assign o_record_wr_valid = s3_valid_r;
  assign o_record_wr_desc  = s3_r.desc;
  assign o_record_wr_data  = s3_r.record;
  assign o_refs_wr_valid   = s3_valid_r && s3_r.refs_valid;
  assign o_refs_wr_page    = s3_r.record.first_page;
  assign o_refs_wr_data    = s3_r.refs;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  bit desc_held_r[DESCS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int desc = 0; desc < int'(DESCS); desc++) begin
        desc_held_r[desc] <= 1'b0;
      end
    end else begin
      if (i_desc_free_valid) begin
        desc_held_r[i_desc_free] <= 1'b0;
      end
      if (accept) begin
        desc_held_r[new_desc] <= 1'b1;
      end
    end
  end

  a_desc_free_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_desc_free_valid |-> desc_held_r[i_desc_free])
  else $error("pk_buf_enq: descriptor %0d freed while free", i_desc_free);

  a_desc_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !desc_held_r[new_desc])
  else $error("pk_buf_enq: descriptor %0d allocated twice", new_desc);

  a_desc_free_when_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> (i_init_done && (fresh_left || free_list_valid)))
  else $error("pk_buf_enq: descriptor taken while none is free");

  a_descs_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(free_descs_r) == int'(DESCS) - int'(fresh_r) + int'(free_list_count))
  else $error("pk_buf_enq: free descriptor count does not match the free list");

  a_free_list_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_desc_free_valid |-> free_list_ready)
  else $error("pk_buf_enq: descriptor free list overflows");

  a_backlog_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r |-> (int'(backlog) <= int'(DESCS)))
  else $error("pk_buf_enq: VOQ %0d list counts inconsistent", s2_r.voq);

  a_desc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_desc_valid && !o_desc_ready) |=> (!i_rst_n || (i_desc_valid && $stable(
      i_desc
  ))))
  else $error("pk_buf_enq: descriptor changed while waiting");
`endif

endmodule
