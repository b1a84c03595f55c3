// =============================================================================
// pk_egr_tx_read.sv : egress page reader, chain free and AXI transmit
// =============================================================================

module pk_egr_tx_read
  import pk_pkg::*;
#(
  parameter int unsigned PAGES = 1024,
  parameter int unsigned BANK_W = 2,
  localparam int unsigned PG_W = $clog2(PAGES),
  localparam int unsigned PAGE_SHIFT = $clog2(PAGE_BYTES),
  localparam int unsigned NEED_W = LEN_W + 1 - PAGE_SHIFT
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  logic                   i_pkt_valid,
  output logic                   o_pkt_ready,
  input  logic [       PG_W-1:0] i_pkt_head,
  input  logic [       PG_W-1:0] i_pkt_second,
  input  logic [      LEN_W-1:0] i_pkt_length,
  input  logic [  SYSPORT_W-1:0] i_pkt_src,
  input  logic [     PORT_W-1:0] i_pkt_port,
  input  logic [       TC_W-1:0] i_pkt_tc,
  input  logic                   i_pkt_listed,
  input  logic [  EGR_PORTS-1:0] i_xoff,
  input  logic [  EGR_PORTS-1:0] i_held,
  output logic                   o_start_valid,
  output logic                   o_start_listed,
  output logic [     PORT_W-1:0] o_start_port,
  output logic                   o_hold_valid,
  output logic                   o_hold_listed,
  output logic [     PORT_W-1:0] o_hold_port,
  output logic [       TC_W-1:0] o_hold_tc,
  output logic [       PG_W-1:0] o_hold_page,
  input  logic                   i_abort_valid,
  output logic                   o_abort_ready,
  input  logic [       PG_W-1:0] i_abort_head,
  input  logic [     NEED_W-1:0] i_abort_pages,
  input  logic [     PORT_W-1:0] i_abort_port,
  output logic                   o_next_rd_en,
  output logic [       PG_W-1:0] o_next_rd_addr,
  input  logic [       PG_W-1:0] i_next_rd_data,
  output logic                   o_mem_rd_valid,
  output logic [       PG_W-1:0] o_mem_rd_page,
  output logic                   o_mem_rd_beat,
  output logic                   o_mem_next_bank_valid,
  output logic [     BANK_W-1:0] o_mem_next_bank,
  input  logic                   i_mem_rd_valid,
  input  logic [     BEAT_W-1:0] i_mem_rd_data,
  output logic                   o_free_valid,
  output logic [       PG_W-1:0] o_free_page,
  output logic [     PORT_W-1:0] o_free_port,
  output logic                   o_tvalid,
  input  logic                   i_tready,
  output logic [     BEAT_W-1:0] o_tdata,
  output logic [ BEAT_BYTES-1:0] o_tkeep,
  output logic                   o_tlast,
  output logic [EGR_TUSER_W-1:0] o_tuser,
  output logic                   o_sent
);

  // A beat holds an output credit from its read until it is loaded into the
  // host register, which takes five cycles when it passes the store RAM.
  // Six credits keep one beat per cycle on that path as well.
  localparam int unsigned RD_LATENCY = 3;
  localparam int unsigned OUT_DEPTH = 6;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned KEEP_CNT_W = $clog2(BEAT_BYTES) + 1;

  typedef struct packed {
    logic [KEEP_CNT_W-1:0] bytes;
    logic                  last;
    egr_tuser_t            tuser;
    logic                  free;
    logic [PG_W-1:0]       page;
  } meta_t;

  typedef struct packed {
    logic [KEEP_CNT_W-1:0] bytes;
    logic                  last;
    egr_tuser_t            tuser;
  } side_t;

  // ---------------------------------------------------------------------------
  // Packet state
  // ---------------------------------------------------------------------------

  // The chain is followed one page ahead. q0 is the page after the current
  // one and q1 the page after that, each either held or still on its way
  // from the next-pointer RAM.
  logic                 busy_r;
  logic [     PG_W-1:0] cur_r;
  logic [     PG_W-1:0] q0_r;
  logic                 q0_pending_r;
  logic [     PG_W-1:0] q1_r;
  logic                 q1_pending_r;
  logic                 beat_r;
  logic [    LEN_W-1:0] remaining_r;
  logic [   NEED_W-1:0] prem_r;
  logic [   PORT_W-1:0] port_r;
  logic [     TC_W-1:0] tc_r;
  logic [SYSPORT_W-1:0] src_r;
  logic                 first_r;
  logic                 listed_r;
  logic [          1:0] due_r;

  logic                 credit_ok;
  logic                 hold;
  logic                 issue;
  logic                 last;
  logic                 advance;
  logic                 load;
  logic                 chain_read;
  logic                 due_now;
  logic [     PG_W-1:0] q0_eff;
  logic [   NEED_W-1:0] load_pages;

  // xoff is checked again at the first beat. A packet of a port in xoff, or
  // one that would overtake a held packet of its port, goes back to the queue
  // unit unread.
  assign hold        = busy_r && first_r && (i_xoff[port_r] || (!listed_r && i_held[port_r]));
  assign issue       = busy_r && credit_ok && !hold;
  assign last        = (remaining_r <= LEN_W'(BEAT_BYTES));
  assign advance     = issue && !last && beat_r;
  assign load        = i_pkt_valid && (!busy_r || (issue && last) || hold);
  assign due_now     = due_r[1];
  assign q0_eff      = (q0_pending_r && due_now) ? i_next_rd_data : q0_r;

  // Reading page k asks for the page two ahead of it
  assign chain_read  = issue && !beat_r && (prem_r >= NEED_W'(2'd2));

  assign load_pages  = NEED_W'(({1'b0, i_pkt_length} + (LEN_W + 1)'(PAGE_BYTES - 1)) >> PAGE_SHIFT);
  assign o_pkt_ready = load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r       <= 1'b0;
      q0_pending_r <= 1'b0;
      q1_pending_r <= 1'b0;
      due_r        <= '0;
    end else begin
      due_r <= {due_r[0], chain_read};
      if (load) begin
        busy_r <= 1'b1;
      end else if ((issue && last) || hold) begin
        busy_r <= 1'b0;
      end

      if (load) begin
        q0_pending_r <= 1'b0;
        q1_pending_r <= 1'b0;
      end else if (advance) begin
        q0_pending_r <= q1_pending_r && !due_now;
        q1_pending_r <= 1'b0;
      end else begin
        if (due_now) begin
          q0_pending_r <= 1'b0;
          q1_pending_r <= q1_pending_r && q0_pending_r;
        end
        if (chain_read) begin
          q1_pending_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      cur_r       <= i_pkt_head;
      q0_r        <= i_pkt_second;
      beat_r      <= 1'b0;
      remaining_r <= i_pkt_length;
      prem_r      <= load_pages - NEED_W'(1'b1);
      port_r      <= i_pkt_port;
      tc_r        <= i_pkt_tc;
      src_r       <= i_pkt_src;
      first_r     <= 1'b1;
      listed_r    <= i_pkt_listed;
    end else begin
      if (due_now) begin
        if (q0_pending_r) begin
          q0_r <= i_next_rd_data;
        end else begin
          q1_r <= i_next_rd_data;
        end
      end
      if (issue) begin
        remaining_r <= remaining_r - LEN_W'(BEAT_BYTES);
        beat_r      <= !beat_r;
        first_r     <= 1'b0;
      end
      if (advance) begin
        cur_r  <= q0_eff;
        q0_r   <= (q1_pending_r && due_now) ? i_next_rd_data : q1_r;
        prem_r <= prem_r - NEED_W'(1'b1);
      end
    end
  end

  // The bank read after the current page is published for the allocator
  always_comb begin
    o_mem_next_bank_valid = 1'b0;
    o_mem_next_bank       = i_pkt_head[BANK_W-1:0];
    if (busy_r && (prem_r != '0)) begin
      o_mem_next_bank_valid = !q0_pending_r || due_now;
      o_mem_next_bank       = q0_eff[BANK_W-1:0];
    end else if (i_pkt_valid) begin
      o_mem_next_bank_valid = 1'b1;
    end
  end

  assign o_mem_rd_valid = issue;
  assign o_mem_rd_page = cur_r;
  assign o_mem_rd_beat = beat_r;

  assign o_start_valid  = issue && first_r;
  assign o_start_listed = listed_r;
  assign o_start_port   = port_r;

  assign o_hold_valid   = hold;
  assign o_hold_listed  = listed_r;
  assign o_hold_port    = port_r;
  assign o_hold_tc      = tc_r;
  assign o_hold_page    = cur_r;

  // ---------------------------------------------------------------------------
  // Read returns and transmit
  // ---------------------------------------------------------------------------

  // Beat on its way to the host register, sideband with it
  typedef struct packed {
    side_t             side;
    logic [BEAT_W-1:0] data;
  } out_word_t;

  localparam int unsigned STORE_PTR_W = $clog2(OUT_DEPTH);
  localparam logic [STORE_PTR_W-1:0] STORE_LAST = STORE_PTR_W'(OUT_DEPTH - 1);

  logic      [RD_LATENCY:1] meta_valid_r;
  meta_t                    meta_r         [RD_LATENCY:1];
  meta_t                    meta_in;
  meta_t                    meta_out;
  out_word_t                ret_word;

  // Read metadata
  always_comb begin
    meta_in                   = '0;
    meta_in.bytes             = last ? KEEP_CNT_W'(remaining_r) : KEEP_CNT_W'(BEAT_BYTES);
    meta_in.last              = last;
    meta_in.tuser.src_sysport = src_r;
    meta_in.tuser.tc          = tc_r;
    meta_in.tuser.port        = port_r;
    meta_in.free              = last || beat_r;
    meta_in.page              = cur_r;
  end

  // The page memory returns every read after a fixed latency, so the
  // metadata moves beside it in a plain pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_valid_r <= '0;
    end else begin
      meta_valid_r <= {meta_valid_r[RD_LATENCY-1:1], issue};
    end
  end

  always_ff @(posedge i_clk) begin
    meta_r[1] <= meta_in;
    for (int unsigned stage = 2; stage <= RD_LATENCY; stage++) begin
      meta_r[stage] <= meta_r[stage-1];
    end
  end

  assign meta_out            = meta_r[RD_LATENCY];
  assign ret_word.side.bytes = meta_out.bytes;
  assign ret_word.side.last  = meta_out.last;
  assign ret_word.side.tuser = meta_out.tuser;
  assign ret_word.data       = i_mem_rd_data;

  // Output credits: beats read and not yet in the host register
  logic [OUT_CNT_W-1:0] used_r;
  logic                 out_load;

  assign credit_ok = (used_r < OUT_CNT_W'(OUT_DEPTH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
    end else begin
      used_r <= used_r + OUT_CNT_W'(issue) - OUT_CNT_W'(out_load);
    end
  end

  // A returning beat goes straight to the host register when nothing is
  // ahead of it. Otherwise it waits in the skid register, or in the store
  // RAM behind older words. The store head is read in the cycle before it
  // is loaded, and the read address follows this cycle's load, so the
  // store gives one word per cycle. A word written in this cycle cannot be
  // read until the next, so a beat that would be the only word of the store
  // goes to the skid register instead and no bubble reaches the stream.
  logic                   tvalid_r;
  logic                   can_load;
  logic                   skid_valid_r;
  out_word_t              skid_r;
  logic [  OUT_CNT_W-1:0] store_count_r;
  logic [  OUT_CNT_W-1:0] store_left;
  logic [STORE_PTR_W-1:0] store_wr_r;
  logic [STORE_PTR_W-1:0] store_rd_r;
  logic [STORE_PTR_W-1:0] store_rd_nxt;
  logic                   store_ready_r;
  out_word_t              store_word;
  logic                   load_skid;
  logic                   load_store;
  logic                   load_return;
  logic                   return_to_skid;
  logic                   return_to_store;
  out_word_t              out_word;

  assign can_load        = !tvalid_r || i_tready;
  assign load_skid       = can_load && skid_valid_r;
  assign load_store      = can_load && !skid_valid_r && store_ready_r;
  assign load_return     = can_load && !skid_valid_r && (store_count_r == '0) && i_mem_rd_valid;
  assign out_load        = load_skid || load_store || load_return;
  assign store_left      = store_count_r - OUT_CNT_W'(load_store);
  assign return_to_skid  = i_mem_rd_valid && !load_return && (store_left == '0) &&
                           (!skid_valid_r || load_skid);
  assign return_to_store = i_mem_rd_valid && !load_return && !return_to_skid;

  always_comb begin
    store_rd_nxt = store_rd_r;
    if (load_store) begin
      store_rd_nxt = (store_rd_r == STORE_LAST) ? '0 : store_rd_r + 1'b1;
    end
  end

  pk_ram_1r1w #(
    .WIDTH     ($bits(out_word_t)),
    .DEPTH     (OUT_DEPTH),
    .OUTPUT_REG(1'b0)
  ) u_store (
    .i_clk    (i_clk),
    .i_wr_en  (return_to_store),
    .i_wr_addr(store_wr_r),
    .i_wr_data(ret_word),
    .i_rd_en  (store_left != '0),
    .i_rd_addr(store_rd_nxt),
    .o_rd_data(store_word)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      store_count_r <= '0;
      store_wr_r    <= '0;
      store_rd_r    <= '0;
      store_ready_r <= 1'b0;
      skid_valid_r  <= 1'b0;
    end else begin
      store_count_r <= store_left + OUT_CNT_W'(return_to_store);
      store_rd_r    <= store_rd_nxt;
      store_ready_r <= (store_left != '0);
      if (return_to_store) begin
        store_wr_r <= (store_wr_r == STORE_LAST) ? '0 : store_wr_r + 1'b1;
      end
      if (return_to_skid) begin
        skid_valid_r <= 1'b1;
      end else if (load_skid) begin
        skid_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (return_to_skid) begin
      skid_r <= ret_word;
    end
  end

  // The three loads exclude each other, so the host register takes an AND-OR
  // of its sources and its own word, with no priority select per bit
  localparam int unsigned OUT_WORD_W = $bits(out_word_t);

  typedef logic [OUT_WORD_W-1:0] out_bits_t;

  out_word_t out_held;
  out_word_t out_word_nxt;

  assign out_held.data       = o_tdata;
  assign out_held.side.last  = o_tlast;
  assign out_held.side.tuser = o_tuser;
  assign out_held.side.bytes = '0;

  assign out_word = out_word_t'(({OUT_WORD_W{load_skid}} & out_bits_t'(skid_r)) |
                                ({OUT_WORD_W{load_store}} & out_bits_t'(store_word)) |
                                ({OUT_WORD_W{load_return}} & out_bits_t'(ret_word)));
  assign out_word_nxt = out_word_t'(out_bits_t'(out_word) |
                                    ({OUT_WORD_W{!out_load}} & out_bits_t'(out_held)));

  // Host stream register
  assign o_tvalid = tvalid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tvalid_r <= 1'b0;
      o_sent   <= 1'b0;
    end else begin
      if (out_load) begin
        tvalid_r <= 1'b1;
      end else if (i_tready) begin
        tvalid_r <= 1'b0;
      end
      o_sent <= tvalid_r && i_tready && o_tlast;
    end
  end

  always_ff @(posedge i_clk) begin
    o_tdata <= out_word_nxt.data;
    o_tlast <= out_word_nxt.side.last;
    o_tuser <= out_word_nxt.side.tuser;
    if (out_load) begin
      for (int unsigned index = 0; index < BEAT_BYTES; index++) begin
        o_tkeep[index] <= (KEEP_CNT_W'(index) < out_word.side.bytes);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Chain free after a drop
  // ---------------------------------------------------------------------------

  // Pages of a dropped packet are followed with the read slots and free
  // cycles that the reader leaves unused.
  logic              walk_busy_r;
  logic              walk_busy_nxt;
  logic              abort_ready_r;
  logic [  PG_W-1:0] walk_page_r;
  logic [NEED_W-1:0] walk_left_r;
  logic [PORT_W-1:0] walk_port_r;
  logic [  PG_W-1:0] walk_next_r;
  logic              walk_have_next_r;
  logic              walk_freed_r;
  logic [       1:0] walk_due_r;
  logic              walk_read;
  logic              walk_free;
  logic              walk_step;
  logic              reader_free;

  assign reader_free = i_mem_rd_valid && meta_out.free;
  assign walk_read     = walk_busy_r && (walk_left_r > NEED_W'(1'b1)) && !walk_have_next_r &&
                         (walk_due_r == '0) && !chain_read;
  assign walk_free = walk_busy_r && !walk_freed_r && !reader_free;
  assign walk_step     = walk_busy_r && walk_freed_r &&
                         ((walk_left_r == NEED_W'(1'b1)) || walk_have_next_r);
  // The ready is a flop holding the next value of the idle walker, and it is
  // low from the first edge of reset
  assign o_abort_ready = abort_ready_r;

  always_comb begin
    walk_busy_nxt = walk_busy_r;
    if (i_abort_valid && o_abort_ready) begin
      walk_busy_nxt = 1'b1;
    end else if (walk_step && (walk_left_r == NEED_W'(1'b1))) begin
      walk_busy_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_busy_r      <= 1'b0;
      abort_ready_r    <= 1'b0;
      walk_have_next_r <= 1'b0;
      walk_freed_r     <= 1'b0;
      walk_due_r       <= '0;
    end else begin
      walk_busy_r   <= walk_busy_nxt;
      abort_ready_r <= !walk_busy_nxt;
      walk_due_r    <= {walk_due_r[0], walk_read};
      if (i_abort_valid && o_abort_ready) begin
        walk_have_next_r <= 1'b0;
        walk_freed_r     <= 1'b0;
      end else begin
        if (walk_due_r[1]) begin
          walk_have_next_r <= 1'b1;
        end
        if (walk_free) begin
          walk_freed_r <= 1'b1;
        end
        if (walk_step) begin
          walk_have_next_r <= 1'b0;
          walk_freed_r     <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_abort_valid && o_abort_ready) begin
      walk_page_r <= i_abort_head;
      walk_left_r <= i_abort_pages;
      walk_port_r <= i_abort_port;
    end else begin
      if (walk_due_r[1]) begin
        walk_next_r <= i_next_rd_data;
      end
      if (walk_step) begin
        walk_page_r <= walk_next_r;
        walk_left_r <= walk_left_r - NEED_W'(1'b1);
      end
    end
  end

  // Shared next-pointer read and free port
  assign o_next_rd_en = chain_read || walk_read;
  assign o_next_rd_addr = chain_read ? q0_eff : walk_page_r;

  assign o_free_valid = reader_free || walk_free;
  assign o_free_page = reader_free ? meta_out.page : walk_page_r;
  assign o_free_port = reader_free ? meta_out.tuser.port : walk_port_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_return_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mem_rd_valid == meta_valid_r[RD_LATENCY])
  else $error("pk_egr_tx_read: read data out of step with its request");

  a_credits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (used_r <= OUT_CNT_W'(OUT_DEPTH)) &&
    (used_r == OUT_CNT_W'(unsigned'($countones(meta_valid_r))) + store_count_r + OUT_CNT_W'(skid_valid_r)))
  else $error("pk_egr_tx_read: output credits out of step with the beats held");

  a_store_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((store_count_r != '0) && !skid_valid_r) |-> store_ready_r)
  else $error("pk_egr_tx_read: store head not read ahead of its load");

  a_return_placed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    return_to_skid |-> (!skid_valid_r || load_skid))
  else $error("pk_egr_tx_read: skid register overwritten");

  a_no_start_in_xoff :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_start_valid |-> !i_xoff[port_r])
  else $error("pk_egr_tx_read: first beat read for a port in xoff");

  a_chain_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) advance |-> (!q0_pending_r || due_now))
  else $error("pk_egr_tx_read: next page not known when the current page ends");

  a_one_chain_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chain_read |-> !due_r[0])
  else $error("pk_egr_tx_read: two chain reads in flight");

  a_abort_ready_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_abort_ready |-> !walk_busy_r)
  else $error("pk_egr_tx_read: abort taken while the walker is busy");

  a_tvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_tvalid && !i_tready) |=> (o_tvalid && $stable(
      o_tdata
  ) && $stable(
      o_tkeep
  ) && $stable(
      o_tlast
  ) && $stable(
      o_tuser
  )))
  else $error("pk_egr_tx_read: AXI beat changed before it was taken");
`endif

endmodule
