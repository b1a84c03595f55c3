// =============================================================================
// pk_page_mem.sv : banked two-beat page memory with allocator
// =============================================================================

module pk_page_mem #(
  parameter  int PAGES  = 1024,
  parameter  int BEAT_W = 1024,
  parameter  int BANKS  = 4,
  parameter  int SKID   = 4,
  localparam int PAGE_W = $clog2(PAGES),
  localparam int BANK_W = $clog2(BANKS)
) (
  input  logic              i_clk,
  input  logic              i_rst_n,
  // Allocation
  output logic              o_alloc_valid,
  output logic              o_alloc_valid_nxt,
  output logic [PAGE_W-1:0] o_alloc_page,
  input  logic              i_alloc_take,
  // Write
  input  logic              i_wr_valid,
  output logic              o_wr_ready,
  output logic              o_wr_ready_nxt,
  input  logic [PAGE_W-1:0] i_wr_page,
  input  logic              i_wr_beat,
  input  logic [BEAT_W-1:0] i_wr_data,
  // Read
  input  logic              i_rd_valid,
  input  logic [PAGE_W-1:0] i_rd_page,
  input  logic              i_rd_beat,
  input  logic              i_rd_next_bank_valid,
  input  logic [BANK_W-1:0] i_rd_next_bank,
  output logic              o_rd_valid,
  output logic [BEAT_W-1:0] o_rd_data,
  // Free
  input  logic              i_free_valid,
  input  logic [PAGE_W-1:0] i_free_page,
  output logic [  PAGE_W:0] o_free_pages
);

  // Read data appears three cycles after the request: input register, the
  // bank or skid read, and the output register behind the source select.
  localparam int RD_LATENCY = 3;

  localparam int ROWS         = PAGES / BANKS;
  localparam int ROW_W        = $clog2(ROWS);
  localparam int FRESH_W      = ROW_W + 1;
  localparam int BANK_DEPTH   = 2 * ROWS;
  localparam int BANK_ADDR_W  = ROW_W + 1;
  localparam int SLOT_W       = (SKID > 1) ? $clog2(SKID) : 1;

  // Macro rows per bank. Every row is one more input of the read select on
  // each of the 1,024 bits, so the banks take the tallest macro (2,048 words)
  // even where that leaves most of its words unused.
  localparam int BANK_MAX_ROWS = (BANK_DEPTH + 2047) / 2048;

  localparam logic [FRESH_W-1:0] ALL_ROWS   = FRESH_W'(ROWS);
  localparam logic [ PAGE_W:0]   PAGE_COUNT = (PAGE_W + 1)'(PAGES);

  // A beat is named by its page and beat number. The bank is the low page bits.
  typedef struct packed {
    logic [ROW_W-1:0]  row;
    logic [BANK_W-1:0] bank;
    logic              beat;
  } key_t;

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  // A read is registered and takes its bank in the next cycle. A write goes
  // to its bank or to the skid in the cycle it is accepted, so its beat can
  // be read from that cycle on with no forward of its own.
  logic rd_valid_r;
  key_t rd_key_r;
  logic wr_take;
  key_t wr_key;

  assign wr_take = i_wr_valid && o_wr_ready;
  assign wr_key  = {i_wr_page, i_wr_beat};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= i_rd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      rd_key_r <= {i_rd_page, i_rd_beat};
    end
  end

  // ---------------------------------------------------------------------------
  // Skid buffer
  // ---------------------------------------------------------------------------

  // A write that meets a read in its bank waits in the skid. The keys, the
  // valid bits and the age order are flops, the beats sit in a small RAM.
  // older_r[i][j] is set when slot i was filled before slot j. Each bank
  // drains its oldest slot first, and a read takes its youngest match.
  logic [  SKID-1:0] skid_valid_r;
  logic [  SKID-1:0] skid_valid_nxt;
  key_t              skid_key_r      [SKID];
  logic [  SKID-1:0] older_r         [SKID];
  logic [  SKID-1:0] older_nxt       [SKID];

  logic [ BANKS-1:0] bank_read;
  logic [ BANKS-1:0] bank_read_next;
  logic [ BANKS-1:0] bank_skid_busy;
  logic              wr_direct;
  logic              wr_to_skid;
  logic [SLOT_W-1:0] insert_slot;
  logic              slot_free;

  // A drain reads the skid RAM one cycle before its bank write. The read
  // request of this cycle names the only bank read in the next one, so a
  // drain is started only into a bank that is then free, and always lands.
  logic [  SKID-1:0] in_flight;
  logic [  SKID-1:0] drain_candidate;
  logic              drain_issue;
  logic [SLOT_W-1:0] drain_slot;
  logic              land_r;
  logic [SLOT_W-1:0] land_slot_r;
  logic [BANK_W-1:0] land_bank;

  // Forward of a read that finds its beat in the skid
  logic              forward_hit;
  logic [SLOT_W-1:0] forward_slot;
  logic              forward_read;
  logic [BEAT_W-1:0] skid_rdata;

  always_comb begin
    bank_read = '0;
    bank_read[rd_key_r.bank] = rd_valid_r;

    bank_read_next = '0;
    bank_read_next[i_rd_page[BANK_W-1:0]] = i_rd_valid;

    bank_skid_busy = '0;
    for (int slot = 0; slot < SKID; slot++) begin
      if (skid_valid_r[slot]) begin
        bank_skid_busy[skid_key_r[slot].bank] = 1'b1;
      end
    end

    // A write goes behind any slot of its own bank
    wr_direct  = wr_take && !bank_read[wr_key.bank] && !bank_skid_busy[wr_key.bank];
    wr_to_skid = wr_take && !wr_direct;

    insert_slot = '0;
    slot_free   = 1'b0;
    for (int slot = SKID - 1; slot >= 0; slot--) begin
      if (!skid_valid_r[slot]) begin
        insert_slot = SLOT_W'(unsigned'(slot));
        slot_free   = 1'b1;
      end
    end
  end

  // A slot may start when every older slot of its bank has landed or lands
  // in this cycle, so the copies of a beat reach the bank in age order.
  always_comb begin
    for (int slot = 0; slot < SKID; slot++) begin
      in_flight[slot]       = land_r && (int'(land_slot_r) == slot);
      drain_candidate[slot] = skid_valid_r[slot] && !in_flight[slot] &&
                              !bank_read_next[skid_key_r[slot].bank];
      for (int other = 0; other < SKID; other++) begin
        if (skid_valid_r[other] && !in_flight[other] && older_r[other][slot] &&
            (skid_key_r[other].bank == skid_key_r[slot].bank)) begin
          drain_candidate[slot] = 1'b0;
        end
      end
    end

    drain_slot = '0;
    for (int slot = SKID - 1; slot >= 0; slot--) begin
      if (drain_candidate[slot]) begin
        drain_slot = SLOT_W'(unsigned'(slot));
      end
    end
  end

  // The skid RAM read port serves the forward first
  assign drain_issue = (drain_candidate != '0) && !forward_read;
  assign land_bank   = skid_key_r[land_slot_r].bank;

  always_comb begin
    skid_valid_nxt = skid_valid_r;
    older_nxt      = older_r;
    if (land_r) begin
      skid_valid_nxt[land_slot_r] = 1'b0;
    end
    if (wr_to_skid) begin
      skid_valid_nxt[insert_slot] = 1'b1;
      for (int slot = 0; slot < SKID; slot++) begin
        older_nxt[insert_slot][slot] = 1'b0;
        older_nxt[slot][insert_slot] = (slot != int'(insert_slot));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skid_valid_r <= '0;
      land_r       <= 1'b0;
      for (int slot = 0; slot < SKID; slot++) begin
        older_r[slot] <= '0;
      end
    end else begin
      skid_valid_r <= skid_valid_nxt;
      older_r      <= older_nxt;
      land_r       <= drain_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    land_slot_r <= drain_slot;
    if (wr_to_skid) begin
      skid_key_r[insert_slot] <= wr_key;
    end
  end

  // A slot filled in the cycle before has its beat in the skid RAM already
  always_comb begin
    forward_hit  = 1'b0;
    forward_slot = '0;
    for (int slot = 0; slot < SKID; slot++) begin
      if (skid_valid_r[slot] && (skid_key_r[slot] == rd_key_r)) begin
        if (!forward_hit || older_r[forward_slot][slot]) begin
          forward_slot = SLOT_W'(unsigned'(slot));
        end
        forward_hit = 1'b1;
      end
    end
  end

  assign forward_read = rd_valid_r && forward_hit;

  pk_ram_1r1w #(
    .WIDTH       (BEAT_W),
    .DEPTH       (SKID),
    .FORCE_MACROS(1'b1),
    .OUTPUT_REG  (1'b0)
  ) u_skid (
    .i_clk    (i_clk),
    .i_wr_en  (wr_to_skid),
    .i_wr_addr(insert_slot),
    .i_wr_data(i_wr_data),
    .i_rd_en  (forward_read || drain_issue),
    .i_rd_addr(forward_read ? forward_slot : drain_slot),
    .o_rd_data(skid_rdata)
  );

  // A write is taken only while a slot is free, whether or not it needs one,
  // so the ready depends on no input
  assign o_wr_ready     = slot_free;
  assign o_wr_ready_nxt = (skid_valid_nxt != '1);

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------

  // The banks and the skid RAM leave their words unregistered. Only the
  // source select lies between a macro output and the output register, and
  // a drained beat goes from the skid RAM through the bank's write select.
  // Write data goes to the macros in the cycle it is accepted.
  logic [BEAT_W-1:0] bank_rdata[BANKS];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic                   direct;
    logic                   drained;
    logic [BANK_ADDR_W-1:0] write_addr;

    assign direct     = wr_direct && (int'(wr_key.bank) == bank);
    assign drained    = land_r && (int'(land_bank) == bank);
    assign write_addr = drained ? {skid_key_r[land_slot_r].row, skid_key_r[land_slot_r].beat}
                                : {wr_key.row, wr_key.beat};

    pk_ram_sp #(
      .WIDTH     (BEAT_W),
      .DEPTH     (BANK_DEPTH),
      .OUTPUT_REG(1'b0),
      .MAX_ROWS  (BANK_MAX_ROWS)
    ) u_ram (
      .i_clk  (i_clk),
      .i_en   (bank_read[bank] || direct || drained),
      .i_we   (!bank_read[bank]),
      .i_addr (bank_read[bank] ? {rd_key_r.row, rd_key_r.beat} : write_addr),
      .i_wdata(drained ? skid_rdata : i_wr_data),
      .o_rdata(bank_rdata[bank])
    );
  end

  // ---------------------------------------------------------------------------
  // Read pipeline
  // ---------------------------------------------------------------------------

  // The source of the output register is kept one-hot, so the select is an
  // AND-OR of five words with no decode per bit
  logic              read_s2_r;
  logic [ BANKS-1:0] bank_sel_s2_r;
  logic              forward_s2_r;
  logic              out_valid_r;
  logic [BEAT_W-1:0] out_data_nxt;
  logic [BEAT_W-1:0] out_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_s2_r   <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      read_s2_r   <= rd_valid_r;
      out_valid_r <= read_s2_r;
    end
  end

  always_comb begin
    out_data_nxt = {BEAT_W{forward_s2_r}} & skid_rdata;
    for (int bank = 0; bank < BANKS; bank++) begin
      out_data_nxt = out_data_nxt | ({BEAT_W{bank_sel_s2_r[bank]}} & bank_rdata[bank]);
    end
  end

  always_ff @(posedge i_clk) begin
    bank_sel_s2_r <= forward_read ? '0 : bank_read;
    forward_s2_r  <= forward_read;
    out_data_r    <= out_data_nxt;
  end

  assign o_rd_valid = out_valid_r;
  assign o_rd_data  = out_data_r;

  // ---------------------------------------------------------------------------
  // Allocator
  // ---------------------------------------------------------------------------

  // Each bank hands out its never-used rows in order before its free list,
  // so no initialization walk is needed after reset.
  //
  // The offered bank is chosen one cycle ahead and registered, so the offer
  // is a flop and a user can register its own ready from o_alloc_valid_nxt.
  // The choice avoids the bank of this cycle's read request, which reaches
  // its bank in the next cycle with the offered page's first beat, and the
  // published next bank. An offer stays on its bank until it is taken, and
  // the search then starts at the bank after it, so the pages taken in a
  // row go round the banks in order. A bank that gives a page in this cycle
  // is chosen again only when its next row is a fresh one, because its free
  // list may take cycles to show the next word after a pop.
  logic [  BANKS-1:0] candidate;
  logic [  ROW_W-1:0] candidate_row   [BANKS];
  logic [  BANKS-1:0] read_near;
  logic [  BANKS-1:0] bank_taken;
  logic [  BANKS-1:0] keeps_page;
  logic [  BANKS-1:0] eligible;
  logic [ BANK_W-1:0] search_start;
  logic [ BANK_W-1:0] next_bank;
  logic               next_valid;
  // verilator lint_off UNUSEDSIGNAL
  // The search is combinational and always valid
  logic               search_valid;
  // verilator lint_on UNUSEDSIGNAL
  logic               offer_valid_r;
  logic [ BANK_W-1:0] offer_bank_r;
  logic [  BANKS-1:0] fresh_left;
  logic [  BANKS-1:0] free_list_valid;
  logic [  ROW_W-1:0] free_list_row   [BANKS];
  logic [    ROW_W:0] free_list_count [BANKS];
  logic [FRESH_W-1:0] fresh_r         [BANKS];
  logic [   PAGE_W:0] free_pages_r;
  logic [   PAGE_W:0] free_pages_nxt;

  always_comb begin
    read_near = '0;
    if (i_rd_valid) begin
      read_near[i_rd_page[BANK_W-1:0]] = 1'b1;
    end
    if (i_rd_next_bank_valid) begin
      read_near[i_rd_next_bank] = 1'b1;
    end

    bank_taken = '0;
    bank_taken[offer_bank_r] = i_alloc_take;

    for (int bank = 0; bank < BANKS; bank++) begin
      fresh_left[bank]    = (fresh_r[bank] != ALL_ROWS);
      candidate[bank]     = fresh_left[bank] || free_list_valid[bank];
      candidate_row[bank] = fresh_left[bank] ? fresh_r[bank][ROW_W-1:0] : free_list_row[bank];
      keeps_page[bank]    = fresh_left[bank] &&
                            ((fresh_r[bank] != ALL_ROWS - 1'b1) || free_list_valid[bank]);
    end
  end

  assign eligible     = candidate & ~read_near & ~(bank_taken & ~keeps_page);
  assign search_start = i_alloc_take ? offer_bank_r + 1'b1 : offer_bank_r;

  pk_find_next #(
    .N       (BANKS),
    .PIPELINE(0)
  ) u_bank_search (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(1'b1),
    .i_vec  (eligible),
    .i_start(search_start),
    .o_valid(search_valid),
    .o_found(next_valid),
    .o_index(next_bank)
  );

  // Every bank has fresh rows after reset, so bank 0 is offered from the
  // first cycle after it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_valid_r <= 1'b1;
      offer_bank_r  <= '0;
    end else begin
      offer_valid_r <= next_valid;
      offer_bank_r  <= next_bank;
    end
  end

  assign o_alloc_valid     = offer_valid_r;
  assign o_alloc_valid_nxt = next_valid;
  assign o_alloc_page      = {candidate_row[offer_bank_r], offer_bank_r};

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_free_list
    logic take_fresh;
    logic take_listed;
    logic push;
    logic push_ready;

    assign take_fresh  = bank_taken[bank] && fresh_left[bank];
    assign take_listed = bank_taken[bank] && !fresh_left[bank];
    assign push        = i_free_valid && (int'(i_free_page[BANK_W-1:0]) == bank);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        fresh_r[bank] <= '0;
      end else if (take_fresh) begin
        fresh_r[bank] <= fresh_r[bank] + 1'b1;
      end
    end

    pk_fifo_ram #(
      .WIDTH       (ROW_W),
      .DEPTH       (ROWS),
      .FORCE_MACROS(1'b1)
    ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(push),
      .o_ready(push_ready),
      .i_data (i_free_page[PAGE_W-1:BANK_W]),
      .o_valid(free_list_valid[bank]),
      .i_ready(take_listed),
      .o_data (free_list_row[bank]),
      .o_count(free_list_count[bank])
    );

`ifndef SYNTHESIS
    a_free_list_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> push_ready)
    else $error("pk_page_mem: free list of bank %0d overflows", bank);
`endif
  end

  always_comb begin
    free_pages_nxt = free_pages_r;
    if (i_alloc_take && !i_free_valid) begin
      free_pages_nxt = free_pages_r - 1'b1;
    end else if (i_free_valid && !i_alloc_take) begin
      free_pages_nxt = free_pages_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_pages_r <= PAGE_COUNT;
    end else begin
      free_pages_r <= free_pages_nxt;
    end
  end

  assign o_free_pages = free_pages_r;

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------

  if (BANKS < 2 || (1 << BANK_W) != BANKS) begin : g_banks_check
    $error("pk_page_mem needs a power-of-two number of banks");
  end

  if (PAGES < 2 * BANKS || (1 << PAGE_W) != PAGES) begin : g_pages_check
    $error("pk_page_mem needs a power-of-two page count of at least two per bank");
  end

  if (SKID < 2 || SKID > 4) begin : g_skid_check
    $error("pk_page_mem takes a skid of two to four entries");
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  localparam logic [1:0] PAGE_UNUSED    = 2'd0;
  localparam logic [1:0] PAGE_ALLOCATED = 2'd1;
  localparam logic [1:0] PAGE_FREED     = 2'd2;

  // Page ownership and allocated count, for checks only
  logic [1:0] page_state_r[PAGES];
  logic [PAGE_W:0] allocated_r;
  logic [PAGE_W:0] listed_pages;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int page = 0; page < PAGES; page++) begin
        page_state_r[page] <= PAGE_UNUSED;
      end
      allocated_r <= '0;
    end else begin
      if (i_free_valid) begin
        page_state_r[i_free_page] <= PAGE_FREED;
      end
      if (i_alloc_take) begin
        page_state_r[o_alloc_page] <= PAGE_ALLOCATED;
      end
      allocated_r <= allocated_r + (PAGE_W + 1)'(i_alloc_take) - (PAGE_W + 1)'(i_free_valid);
    end
  end

  always_comb begin
    listed_pages = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      listed_pages = listed_pages + (PAGE_W + 1)'(ALL_ROWS - fresh_r[bank]) +
                     (PAGE_W + 1)'(free_list_count[bank]);
    end
  end

  a_pages_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (free_pages_r + allocated_r == PAGE_COUNT) && (listed_pages == free_pages_r))
  else $error("pk_page_mem: pages not conserved");

  a_take_needs_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_take |-> o_alloc_valid)
  else $error("pk_page_mem: page taken with none offered");

  logic [BANKS-1:0] read_near_r;

  always_ff @(posedge i_clk) begin
    read_near_r <= read_near;
  end

  a_offer_away_from_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alloc_valid |-> !read_near_r[offer_bank_r])
  else $error("pk_page_mem: page offered in a bank the read port was using");

  a_offer_has_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc_valid |-> candidate[offer_bank_r])
  else $error("pk_page_mem: bank offered with no page left");

  a_offer_is_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alloc_valid |-> (page_state_r[o_alloc_page] != PAGE_ALLOCATED))
  else $error("pk_page_mem: page offered while allocated");

  a_free_not_twice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_free_valid |-> (page_state_r[i_free_page] != PAGE_FREED))
  else $error("pk_page_mem: page %0d freed twice", i_free_page);

  a_free_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_free_valid |-> (page_state_r[i_free_page] != PAGE_UNUSED))
  else $error("pk_page_mem: page %0d freed but never allocated", i_free_page);

  a_write_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_take |-> ((page_state_r[i_wr_page] == PAGE_ALLOCATED) ||
                 (i_alloc_take && (o_alloc_page == i_wr_page))))
  else $error("pk_page_mem: write to page %0d, which is not allocated", i_wr_page);

  a_read_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid |-> (page_state_r[i_rd_page] == PAGE_ALLOCATED))
  else $error("pk_page_mem: read of page %0d, which is not allocated", i_rd_page);

  a_read_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> ##RD_LATENCY o_rd_valid)
  else $error("pk_page_mem: read data late");

  a_drain_slot_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) land_r |-> skid_valid_r[land_slot_r])
  else $error("pk_page_mem: skid slot drained while empty");

  a_drain_bank_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) land_r |-> !bank_read[land_bank])
  else $error("pk_page_mem: skid drain meets a read of its bank");

  a_skid_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_to_skid |-> slot_free)
  else $error("pk_page_mem: skid overflow");

  // One access per bank and cycle
  logic [BANKS-1:0] bank_overbooked;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_overbooked[bank] = (int'(bank_read[bank]) +
                               int'(wr_direct && (int'(wr_key.bank) == bank)) +
                               int'(land_r && (int'(land_bank) == bank))) > 1;
    end
  end

  a_one_access_per_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_overbooked == '0)
  else $error("pk_page_mem: two accesses to one bank in a cycle");
`endif

endmodule
