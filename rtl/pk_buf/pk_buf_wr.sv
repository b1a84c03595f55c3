// =============================================================================
// pk_buf_wr.sv : ingress buffer write side and page frees
// =============================================================================

module pk_buf_wr
  import pk_pkg::*;
#(
  parameter  build_t      BUILD       = BUILD_DEFAULT,
  localparam int unsigned PAGES       = BUILD.buf_pages,
  localparam int unsigned PAGE_ADDR_W = $clog2(PAGES)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Beats from pk_ing_rx
  input  logic         i_wr_valid,
  output logic         o_wr_ready,
  input  buf_wr_t      i_wr,
  output logic         o_wr_done_valid,
  output buf_wr_done_t o_wr_done,

  // Page memory allocation and write
  input  logic                   i_alloc_valid,
  input  logic                   i_alloc_valid_nxt,
  input  logic [PAGE_ADDR_W-1:0] i_alloc_page,
  output logic                   o_alloc_take,
  output logic                   o_mem_wr_valid,
  input  logic                   i_mem_wr_ready,
  input  logic                   i_mem_wr_ready_nxt,
  output logic [PAGE_ADDR_W-1:0] o_mem_wr_page,
  output logic                   o_mem_wr_beat,
  output logic [     BEAT_W-1:0] o_mem_wr_data,

  // Page chain links
  output logic                   o_chain_wr_valid,
  output logic [PAGE_ADDR_W-1:0] o_chain_wr_page,
  output logic [PAGE_ADDR_W-1:0] o_chain_wr_next,

  // Page frees from the reader and the abort drain
  input  logic                   i_rd_free_valid,
  input  logic [PAGE_ADDR_W-1:0] i_rd_free_page,
  output logic                   o_free_valid,
  output logic [PAGE_ADDR_W-1:0] o_free_page,
  output logic                   o_free_hold
);

  // ---------------------------------------------------------------------------
  // Packet in progress
  // ---------------------------------------------------------------------------

  logic                           need_page_r;
  logic                           in_packet_r;
  logic         [PAGE_ADDR_W-1:0] page_r;
  logic         [PAGE_ADDR_W-1:0] first_page_r;
  logic         [PKT_PAGES_W-1:0] pages_r;
  logic         [PAGE_ADDR_W-1:0] held_r        [MAX_PKT_PAGES];
  logic                           draining_r;
  logic         [PKT_PAGES_W-1:0] drain_index_r;
  logic         [PKT_PAGES_W-1:0] drain_count_r;
  logic                           done_valid_r;
  buf_wr_done_t                   done_r;

  logic                           ready_r;
  logic                           ready_nxt;
  logic                           need_page_nxt;
  logic                           in_packet_nxt;
  logic                           draining_nxt;
  logic                           take;
  logic         [PAGE_ADDR_W-1:0] page;
  logic         [PAGE_ADDR_W-1:0] first_page;
  logic         [PKT_PAGES_W-1:0] pages;
  logic                           drain_step;

  // The ready flop is loaded with the value its conditions take in the next
  // cycle: room in the page memory, an offered page where the beat starts a
  // page, and no abort drain ahead of a packet start. A packet does not start
  // while an aborted chain is still being freed, because the drain reads the
  // page list that the packet would overwrite.
  assign take          = i_wr_valid && ready_r;
  assign need_page_nxt = take ? (i_wr.eop || !need_page_r) : need_page_r;
  assign in_packet_nxt = take ? !i_wr.eop : in_packet_r;
  assign ready_nxt     = i_mem_wr_ready_nxt && (!need_page_nxt || i_alloc_valid_nxt) &&
                         !(draining_nxt && !in_packet_nxt);
  assign o_wr_ready    = ready_r;

  assign page = need_page_r ? i_alloc_page : page_r;
  assign first_page = in_packet_r ? first_page_r : page;
  assign pages = !need_page_r ? pages_r : (in_packet_r ? pages_r + 1'b1 : PKT_PAGES_W'(1));

  assign o_alloc_take = take && need_page_r;
  assign o_mem_wr_valid = take;
  assign o_mem_wr_page = page;
  assign o_mem_wr_beat = !need_page_r;
  assign o_mem_wr_data = i_wr.data;

  assign o_chain_wr_valid = take && need_page_r && in_packet_r;
  assign o_chain_wr_page = page_r;
  assign o_chain_wr_next = i_alloc_page;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r      <= 1'b0;
      need_page_r  <= 1'b1;
      in_packet_r  <= 1'b0;
      done_valid_r <= 1'b0;
    end else begin
      ready_r      <= ready_nxt;
      need_page_r  <= need_page_nxt;
      in_packet_r  <= in_packet_nxt;
      done_valid_r <= take && i_wr.eop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      page_r       <= page;
      first_page_r <= first_page;
      pages_r      <= pages;
      if (need_page_r && (pages <= PKT_PAGES_W'(MAX_PKT_PAGES))) begin
        held_r[pages-1'b1] <= page;
      end
    end
    if (take && i_wr.eop) begin
      done_r.first_page                  <= '0;
      done_r.first_page[PAGE_ADDR_W-1:0] <= first_page;
      done_r.pages                       <= pages;
      done_r.aborted                     <= i_wr.discard;
    end
  end

  assign o_wr_done_valid = done_valid_r;
  assign o_wr_done       = done_r;

  // ---------------------------------------------------------------------------
  // Abort drain and free port
  // ---------------------------------------------------------------------------

  // The reader's frees take the port first. While the drain runs, the reader
  // holds back page frees, so the drain finishes within a packet's page count.
  assign drain_step      = draining_r && !i_rd_free_valid;
  assign o_free_valid    = i_rd_free_valid || draining_r;
  assign o_free_page     = i_rd_free_valid ? i_rd_free_page : held_r[drain_index_r];
  assign o_free_hold     = draining_r;

  always_comb begin
    draining_nxt = draining_r;
    if (take && i_wr.eop && i_wr.discard) begin
      draining_nxt = 1'b1;
    end else if (drain_step && (drain_index_r + 1'b1 == drain_count_r)) begin
      draining_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      draining_r    <= 1'b0;
      drain_index_r <= '0;
      drain_count_r <= '0;
    end else begin
      draining_r <= draining_nxt;
      if (take && i_wr.eop && i_wr.discard) begin
        drain_index_r <= '0;
        drain_count_r <= pages;
      end else if (drain_step) begin
        drain_index_r <= drain_index_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_sop_starts_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> (i_wr.sop == !in_packet_r))
  else $error("pk_buf_wr: sop flag does not match the packet boundary");

  a_packet_pages_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (take && need_page_r) |-> (pages <= PKT_PAGES_W'(MAX_PKT_PAGES)))
  else $error("pk_buf_wr: packet longer than %0d pages", MAX_PKT_PAGES);

  a_abort_with_eop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (take && i_wr.discard) |-> i_wr.eop)
  else $error("pk_buf_wr: abort without eop");

  a_no_abort_while_draining :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (take && i_wr.eop && i_wr.discard) |-> !draining_r)
  else $error("pk_buf_wr: abort while the previous chain drains");

  a_take_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> (i_mem_wr_ready && (!need_page_r || i_alloc_valid) && !(draining_r && !in_packet_r)))
  else $error("pk_buf_wr: beat taken without room, page or drain clear");

  a_wr_valid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_wr_valid && !o_wr_ready) |=> (!i_rst_n || (i_wr_valid && $stable(
      i_wr
  ))))
  else $error("pk_buf_wr: write beat changed while waiting");
`endif

endmodule
