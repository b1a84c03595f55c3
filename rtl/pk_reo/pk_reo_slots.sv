// =============================================================================
// pk_reo_slots.sv : reorder buffer slot banks and free lists
// =============================================================================

module pk_reo_slots
  import pk_pkg::*;
  import pk_reo_pkg::*;
#(
  parameter build_t BUILD = BUILD_DEFAULT
) (
  input  logic              i_clk,
  input  logic              i_rst_n,

  // Allocation and cell write
  output logic              o_alloc_room,
  input  logic              i_alloc_two,
  output logic              o_alloc_ok,
  input  logic              i_alloc_take,
  output cell_ref_t         o_alloc_cell,
  input  logic [BEAT_W-1:0] i_wr_first,
  input  logic [BEAT_W-1:0] i_wr_second,

  // Slot read. The data is valid exactly two cycles after the request, for
  // that cycle only.
  input  logic              i_rd_valid,
  input  logic [SLOT_W-1:0] i_rd_slot,
  output logic [BEAT_W-1:0] o_rd_data,

  // Free of a whole cell
  input  logic              i_free_valid,
  input  cell_ref_t         i_free_cell,

  output logic [SLOT_W:0]   o_free_slots
);

  localparam int unsigned SLOTS   = BUILD.reo_slots;
  localparam int unsigned ROWS    = SLOTS / REO_BANKS;
  localparam int unsigned ROW_W   = $clog2(ROWS);
  localparam int unsigned COUNT_W = ROW_W + 1;

  // verilator lint_off UNUSEDSIGNAL
  // Slot fields are full width and each helper reads only its own bits
  function automatic logic [REO_BANK_W-1:0] bank_of(logic [SLOT_W-1:0] slot);
    return slot[REO_BANK_W-1:0];
  endfunction

  function automatic logic [ROW_W-1:0] row_of(logic [SLOT_W-1:0] slot);
    return slot[REO_BANK_W+:ROW_W];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [SLOT_W-1:0] slot_of(logic [REO_BANK_W-1:0] bank, logic [ROW_W-1:0] row);
    logic [SLOT_W-1:0] slot;
    slot                     = '0;
    slot[REO_BANK_W-1:0]     = bank;
    slot[REO_BANK_W+:ROW_W]  = row;
    return slot;
  endfunction

  // ---------------------------------------------------------------------------
  // Read request register
  // ---------------------------------------------------------------------------

  // The read is registered before it reaches the banks, so the allocator
  // knows the bank that the read port holds in the cycle of the write.
  logic                  rd_valid_r;
  logic [SLOT_W-1:0]     rd_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= i_rd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_slot_r <= i_rd_slot;
  end

  // ---------------------------------------------------------------------------
  // Free lists
  // ---------------------------------------------------------------------------

  // Rows never used yet are handed out by a counter, so no list fill is
  // needed after reset. Freed rows return through a FIFO per bank.
  logic [REO_BANKS-1:0][COUNT_W-1:0] fresh_r;
  logic [REO_BANKS-1:0][COUNT_W-1:0] free_count_r;
  logic [REO_BANKS-1:0]              fifo_valid;
  logic [REO_BANKS-1:0][ROW_W-1:0]   fifo_row;
  logic [REO_BANKS-1:0]              fifo_pop;
  logic [REO_BANKS-1:0]              fifo_push;
  logic [REO_BANKS-1:0][ROW_W-1:0]   push_row;
  logic [REO_BANKS-1:0]              bank_avail;
  logic [REO_BANKS-1:0][ROW_W-1:0]   bank_row;

  for (genvar bank = 0; bank < REO_BANKS; bank++) begin : g_free
    logic                fifo_ready;
    logic [COUNT_W-1:0]  fifo_count;

    // On macros even where the list is under the flop limit, because in
    // flops its read mux costs more than the macro
    pk_fifo_ram #(
      .WIDTH       (ROW_W),
      .DEPTH       (ROWS),
      .FORCE_MACROS(1'b1)
    ) u_free (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (fifo_push[bank]),
      .o_ready (fifo_ready),
      .i_data  (push_row[bank]),
      .o_valid (fifo_valid[bank]),
      .i_ready (fifo_pop[bank]),
      .o_data  (fifo_row[bank]),
      .o_count (fifo_count)
    );

    assign bank_avail[bank] = (fresh_r[bank] != COUNT_W'(ROWS)) || fifo_valid[bank];
    assign bank_row[bank]   = (fresh_r[bank] != COUNT_W'(ROWS)) ?
                              fresh_r[bank][ROW_W-1:0] : fifo_row[bank];

`ifndef SYNTHESIS
    a_free_fifo_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_push[bank] |-> fifo_ready)
    else $error("pk_reo_slots: free list overflow");

    a_free_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_count_r[bank] == COUNT_W'(ROWS) - fresh_r[bank] + fifo_count)
    else $error("pk_reo_slots: free count does not match the lists");
`endif
  end

  // ---------------------------------------------------------------------------
  // Bank choice
  // ---------------------------------------------------------------------------

  // Candidates are the banks with a free row that the read does not hold.
  // The payload's first half always goes to an even bank and its second half
  // to an odd bank, so only the odd banks choose their write data. A
  // one-slot cell may take any bank. Within that, the bank with the most
  // free rows is taken, which keeps the banks balanced.
  logic [REO_BANKS-1:0]  candidate;
  logic                  have_even;
  logic                  have_odd;
  logic [REO_BANK_W-1:0] even_bank;
  logic [REO_BANK_W-1:0] odd_bank;
  logic [REO_BANK_W-1:0] any_bank;
  logic [REO_BANK_W-1:0] first_bank;
  logic [REO_BANK_W-1:0] second_bank;

  always_comb begin
    for (int unsigned bank = 0; bank < REO_BANKS; bank++) begin
      candidate[bank] = bank_avail[bank] &&
                        !(rd_valid_r && (bank_of(rd_slot_r) == REO_BANK_W'(bank)));
    end

    have_even = candidate[0] || candidate[2];
    have_odd  = candidate[1] || candidate[3];
    even_bank = (!candidate[0] || (candidate[2] && (free_count_r[2] > free_count_r[0]))) ?
                2'd2 : 2'd0;
    odd_bank  = (!candidate[1] || (candidate[3] && (free_count_r[3] > free_count_r[1]))) ?
                2'd3 : 2'd1;
    any_bank  = (!have_even || (have_odd && (free_count_r[odd_bank] > free_count_r[even_bank]))) ?
                odd_bank : even_bank;

    first_bank  = i_alloc_two ? even_bank : any_bank;
    second_bank = odd_bank;
  end

  // Room for a cell in the next cycle: every bank keeps a free row after
  // this cycle's take, so a bank of each parity is left whichever bank the
  // read holds. A freed row reaches the head of its list within a cycle
  // once two are counted.
  logic [REO_BANKS-1:0] roomy;

  always_comb begin
    for (int unsigned bank = 0; bank < REO_BANKS; bank++) begin
      roomy[bank] = (free_count_r[bank] >= COUNT_W'(2'd3));
    end
  end

  assign o_alloc_room             = (roomy == '1);
  assign o_alloc_ok               = i_alloc_two ? (have_even && have_odd) : (have_even || have_odd);
  assign o_alloc_cell.slot        = slot_of(first_bank, bank_row[first_bank]);
  assign o_alloc_cell.second      = i_alloc_two ? slot_of(second_bank, bank_row[second_bank]) : '0;
  assign o_alloc_cell.two         = i_alloc_two;

  // ---------------------------------------------------------------------------
  // Free list updates
  // ---------------------------------------------------------------------------

  logic [REO_BANKS-1:0] take_bank;

  always_comb begin
    take_bank = '0;
    if (i_alloc_take) begin
      take_bank[first_bank] = 1'b1;
      if (i_alloc_two) begin
        take_bank[second_bank] = 1'b1;
      end
    end

    fifo_push = '0;
    push_row  = '0;
    if (i_free_valid) begin
      fifo_push[bank_of(i_free_cell.slot)] = 1'b1;
      push_row[bank_of(i_free_cell.slot)]  = row_of(i_free_cell.slot);
      if (i_free_cell.two) begin
        fifo_push[bank_of(i_free_cell.second)] = 1'b1;
        push_row[bank_of(i_free_cell.second)]  = row_of(i_free_cell.second);
      end
    end

    for (int unsigned bank = 0; bank < REO_BANKS; bank++) begin
      fifo_pop[bank] = take_bank[bank] && (fresh_r[bank] == COUNT_W'(ROWS));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r      <= '0;
      for (int unsigned bank = 0; bank < REO_BANKS; bank++) begin
        free_count_r[bank] <= COUNT_W'(ROWS);
      end
    end else begin
      for (int unsigned bank = 0; bank < REO_BANKS; bank++) begin
        if (take_bank[bank] && (fresh_r[bank] != COUNT_W'(ROWS))) begin
          fresh_r[bank] <= fresh_r[bank] + 1'b1;
        end
        if (take_bank[bank] && !fifo_push[bank]) begin
          free_count_r[bank] <= free_count_r[bank] - 1'b1;
        end else if (fifo_push[bank] && !take_bank[bank]) begin
          free_count_r[bank] <= free_count_r[bank] + 1'b1;
        end
      end
    end
  end

  logic [SLOT_W:0] free_total_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_total_r <= (SLOT_W + 1)'(SLOTS);
    end else begin
      free_total_r <= (SLOT_W + 1)'(free_count_r[0]) + (SLOT_W + 1)'(free_count_r[1]) +
                      (SLOT_W + 1)'(free_count_r[2]) + (SLOT_W + 1)'(free_count_r[3]);
    end
  end

  assign o_free_slots = free_total_r;

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------

  // One read per cycle reaches the banks. The selected bank word goes
  // straight into the item queue RAM of the read side, which registers it.
  // The bank is kept one-hot, so the select is one AND-OR per bit.
  logic [REO_BANKS-1:0][BEAT_W-1:0] bank_word;
  logic [REO_BANKS-1:0]             read_bank_r;
  logic [BEAT_W-1:0]                read_word;

  always_ff @(posedge i_clk) begin
    for (int unsigned bank = 0; bank < REO_BANKS; bank++) begin
      read_bank_r[bank] <= (bank_of(rd_slot_r) == REO_BANK_W'(bank));
    end
  end

  always_comb begin
    read_word = '0;
    for (int unsigned bank = 0; bank < REO_BANKS; bank++) begin
      read_word = read_word | ({BEAT_W{read_bank_r[bank]}} & bank_word[bank]);
    end
  end

  assign o_rd_data = read_word;

  for (genvar bank = 0; bank < REO_BANKS; bank++) begin : g_bank
    localparam logic [REO_BANK_W-1:0] ID = REO_BANK_W'($unsigned(bank));

    logic              write;
    logic              read;
    logic [ROW_W-1:0]  addr;
    logic [BEAT_W-1:0] wdata;

    assign write = take_bank[bank];
    assign read  = rd_valid_r && (bank_of(rd_slot_r) == ID);
    assign addr  = write ? bank_row[bank] : row_of(rd_slot_r);
    if (bank % 2 == 0) begin : g_even
      assign wdata = i_wr_first;
    end else begin : g_odd
      assign wdata = i_alloc_two ? i_wr_second : i_wr_first;
    end

    pk_ram_sp #(
      .WIDTH      (BEAT_W),
      .DEPTH      (ROWS),
      .OUTPUT_REG (1'b0)
    ) u_bank (
      .i_clk   (i_clk),
      .i_en    (write || read),
      .i_we    (write),
      .i_addr  (addr),
      .i_wdata (wdata),
      .o_rdata (bank_word[bank])
    );

`ifndef SYNTHESIS
    a_no_bank_conflict :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write && read))
    else $error("pk_reo_slots: write met the read in one bank");
`endif
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_take_needs_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_take |-> o_alloc_ok)
  else $error("pk_reo_slots: allocation without free slots");

  a_free_two_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_free_valid && i_free_cell.two) |->
    (bank_of(i_free_cell.slot) != bank_of(i_free_cell.second)))
  else $error("pk_reo_slots: freed cell has both slots in one bank");

  a_free_total_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_total_r <= (SLOT_W + 1)'(SLOTS))
  else $error("pk_reo_slots: more free slots than slots");
`endif

endmodule
