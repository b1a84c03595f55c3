// =============================================================================
// tb_pk_page_mem.sv : self-checking testbench for the page memory
// =============================================================================

`timescale 1ns / 1ps

module tb_pk_page_mem #(
  parameter int PAGES = 256
);

  localparam int BEAT_W = 1024;
  localparam int BANKS = 4;
  localparam int PAGE_W = $clog2(PAGES);
  localparam int BANK_W = $clog2(BANKS);
  localparam int RD_LATENCY = 3;
  localparam int WORDS = BEAT_W / 32;
  localparam int MAX_PACKET_BEATS = 12;
  localparam int WATCHDOG_CYCLES = 2000;
  localparam int RANDOM_CYCLES = 12000;
  localparam int FOLLOW_CYCLES = 6000;
  localparam int RATE_CYCLES = 20000;

  // Share of cycles with a write accepted under a continuous read stream, in
  // permille. One write and one read per cycle is the specified rate, and the
  // allowance covers skid stalls.
  localparam int MIN_WRITE_RATE = 999;

  typedef logic [BEAT_W-1:0] beat_t;

  // One written beat, in the order the reader takes it
  typedef struct {
    int page;
    int beat;
    bit last;
  } entry_t;

  typedef struct {
    int    issued;
    int    page;
    int    beat;
    beat_t data;
  } expect_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic              clk;
  logic              rst_n;
  logic              alloc_valid;
  logic              alloc_valid_nxt;
  logic [PAGE_W-1:0] alloc_page;
  logic              alloc_take;
  logic              wr_valid;
  logic              wr_ready;
  logic              wr_ready_nxt;
  logic [PAGE_W-1:0] wr_page;
  logic              wr_beat;
  beat_t             wr_data;
  logic              rd_valid;
  logic [PAGE_W-1:0] rd_page;
  logic              rd_beat;
  logic              rd_next_bank_valid;
  logic [BANK_W-1:0] rd_next_bank;
  logic              rd_data_valid;
  beat_t             rd_data;
  logic              free_valid;
  logic [PAGE_W-1:0] free_page;
  logic [  PAGE_W:0] free_pages;

  pk_page_mem #(
    .PAGES (PAGES),
    .BEAT_W(BEAT_W),
    .BANKS (BANKS)
  ) u_dut (
    .i_clk               (clk),
    .i_rst_n             (rst_n),
    .o_alloc_valid       (alloc_valid),
    .o_alloc_valid_nxt   (alloc_valid_nxt),
    .o_alloc_page        (alloc_page),
    .i_alloc_take        (alloc_take),
    .i_wr_valid          (wr_valid),
    .o_wr_ready          (wr_ready),
    .o_wr_ready_nxt      (wr_ready_nxt),
    .i_wr_page           (wr_page),
    .i_wr_beat           (wr_beat),
    .i_wr_data           (wr_data),
    .i_rd_valid          (rd_valid),
    .i_rd_page           (rd_page),
    .i_rd_beat           (rd_beat),
    .i_rd_next_bank_valid(rd_next_bank_valid),
    .i_rd_next_bank      (rd_next_bank),
    .o_rd_valid          (rd_data_valid),
    .o_rd_data           (rd_data),
    .i_free_valid        (free_valid),
    .i_free_page         (free_page),
    .o_free_pages        (free_pages)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  beat_t   memory_model    [2*PAGES];
  bit      written         [2*PAGES];
  bit      allocated       [  PAGES];
  int      allocated_count;

  // Writer: a page taken ahead, and the packet in progress
  int      spare_pages     [$];
  int      write_page;
  int      write_total;
  int      write_done;
  entry_t  packet_beats    [$];

  // Beats ready for the reader, reads outstanding, and frees to issue
  entry_t  ready_beats     [$];
  expect_t expected        [$];
  int      free_queue      [$];
  int      free_due        [$];

  // Pages the reader may start in this cycle: the one it read in the last
  // cycle and the one it announced as next
  int      last_read_page;
  int      announced_page;

  int      cycle;
  int      progress_cycle;
  int      failures;
  string   first_failure;

  // Phase controls
  bit      follow_mode;
  bit      writes_stopped;
  bit      reads_blocked;
  int      write_gap_pct;
  int      read_gap_pct;

  // Measurement and coverage
  bit      measuring;
  int      measured_cycles;
  int      measured_writes;
  int      measured_reads;
  int      forwarded_reads;
  int      newest_forwards;
  int      same_cycle_reads;
  bit      inserted_last;
  int      inserted_slot_last;
  int      skid_writes;
  int      ready_low_cycles;

  // Offer check: the read and announced banks of the last cycle, and the
  // offer and write ready that the DUT gave for this cycle
  bit      last_known;
  bit      last_read_valid;
  int      last_read_bank;
  bit      last_next_valid;
  int      last_next_bank;
  bit      expected_alloc_valid;
  bit      expected_wr_ready;

  function automatic void fail(string reason);
    if (failures == 0) begin
      first_failure = reason;
    end
    failures++;
    $display("%0d: error: %s", cycle, reason);
  endfunction

  function automatic beat_t random_beat();
    beat_t value;
    for (int word = 0; word < WORDS; word++) begin
      value[32*word+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic int bank_of(int page);
    return page % BANKS;
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic void reset_model();
    for (int page = 0; page < PAGES; page++) begin
      allocated[page]   = 1'b0;
      written[2*page]   = 1'b0;
      written[2*page+1] = 1'b0;
    end
    allocated_count = 0;
    spare_pages.delete();
    write_page      = -1;
    write_total     = 0;
    write_done      = 0;
    packet_beats.delete();
    ready_beats.delete();
    expected.delete();
    free_queue.delete();
    free_due.delete();
    last_read_page = -1;
    announced_page = -1;
    last_known     = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle: output checks, then the inputs, then the model
  // ---------------------------------------------------------------------------

  task automatic begin_cycle();
    @(negedge clk);
    cycle++;

    // Read data at its fixed latency
    if (rd_data_valid) begin
      if (expected.size() == 0) begin
        fail("read data with no read outstanding");
      end else begin
        expect_t head;
        head = expected.pop_front();
        if (cycle - head.issued != RD_LATENCY) begin
          fail($sformatf("page %0d beat %0d returned after %0d cycles", head.page, head.beat,
                         cycle - head.issued));
        end
        if (rd_data !== head.data) begin
          fail($sformatf("page %0d beat %0d read back corrupted", head.page, head.beat));
        end
        progress_cycle = cycle;
      end
    end else if (expected.size() > 0 && cycle - expected[0].issued >= RD_LATENCY) begin
      fail($sformatf("page %0d beat %0d never returned", expected[0].page, expected[0].beat));
      void'(expected.pop_front());
    end

    if (int'(free_pages) != PAGES - allocated_count) begin
      fail($sformatf("free count %0d, model has %0d", free_pages, PAGES - allocated_count));
    end

    // The offer and the write ready are flops loaded with their next values
    if (last_known) begin
      if (alloc_valid != expected_alloc_valid) begin
        fail($sformatf("offer valid %0d, announced %0d", alloc_valid, expected_alloc_valid));
      end
      if (wr_ready != expected_wr_ready) begin
        fail($sformatf("write ready %0d, announced %0d", wr_ready, expected_wr_ready));
      end
    end
  endtask

  // Drives the chosen write, read and announcement with any due free, takes
  // the offered page when wanted, and updates the model
  task automatic finish_cycle(bit write_now, entry_t write_entry, bit read_now,
                              entry_t read_entry, int next_page, bit want_page);
    wr_valid = write_now;
    if (write_now) begin
      wr_page = PAGE_W'(write_entry.page);
      wr_beat = write_entry.beat[0];
      wr_data = random_beat();
    end
    rd_valid = read_now;
    if (read_now) begin
      rd_page = PAGE_W'(read_entry.page);
      rd_beat = read_entry.beat[0];
    end
    rd_next_bank_valid = (next_page >= 0);
    rd_next_bank       = BANK_W'(bank_of(next_page >= 0 ? next_page : 0));

    free_valid = 1'b0;
    if (free_queue.size() > 0 && free_due[0] <= cycle) begin
      free_valid = 1'b1;
      free_page  = PAGE_W'(free_queue[0]);
    end

    // The offered bank was chosen in the last cycle, away from the bank of
    // that cycle's read request and from the bank announced as next
    #1;
    if (last_known && alloc_valid && last_read_valid &&
        bank_of(int'(alloc_page)) == last_read_bank) begin
      fail($sformatf("bank %0d offered after a read request to it", last_read_bank));
    end
    if (last_known && alloc_valid && last_next_valid &&
        bank_of(int'(alloc_page)) == last_next_bank) begin
      fail($sformatf("bank %0d offered after it was announced as next", last_next_bank));
    end
    last_known      = 1'b1;
    last_read_valid = read_now;
    last_read_bank  = read_now ? bank_of(read_entry.page) : 0;
    last_next_valid = (next_page >= 0);
    last_next_bank  = bank_of(next_page >= 0 ? next_page : 0);
    alloc_take      = alloc_valid && want_page;

    // Coverage of the skid paths, taken from inside the DUT. A forward from
    // the slot filled in the cycle before reads the skid RAM right behind
    // its write.
    if (u_dut.forward_read) begin
      forwarded_reads++;
      if (inserted_last && int'(u_dut.forward_slot) == inserted_slot_last) begin
        newest_forwards++;
      end
    end
    inserted_last      = u_dut.wr_to_skid;
    inserted_slot_last = int'(u_dut.insert_slot);
    if (u_dut.wr_to_skid) begin
      skid_writes++;
    end
    if (!wr_ready) begin
      ready_low_cycles++;
    end

    if (alloc_take) begin
      int taken;
      taken = int'(alloc_page);
      if (allocated[taken]) begin
        fail($sformatf("page %0d offered while allocated", taken));
      end
      allocated[taken]   = 1'b1;
      written[2*taken]   = 1'b0;
      written[2*taken+1] = 1'b0;
      allocated_count++;
      spare_pages.push_back(taken);
    end

    if (write_now) begin
      if (!wr_ready) begin
        fail("testbench wrote while not ready");
      end
      memory_model[2*write_entry.page+write_entry.beat] = wr_data;
      written[2*write_entry.page+write_entry.beat]      = 1'b1;
      progress_cycle = cycle;
      if (measuring) begin
        measured_writes++;
      end
    end

    if (read_now) begin
      expect_t entry;
      int      index;
      index = 2 * read_entry.page + read_entry.beat;
      if (!written[index]) begin
        fail($sformatf("testbench read unwritten page %0d beat %0d", read_entry.page,
                       read_entry.beat));
      end
      if (read_entry.page != last_read_page && read_entry.page != announced_page) begin
        fail($sformatf("testbench read page %0d without announcing it", read_entry.page));
      end
      entry.issued = cycle;
      entry.page   = read_entry.page;
      entry.beat   = read_entry.beat;
      entry.data   = memory_model[index];
      expected.push_back(entry);
      if (read_entry.last) begin
        free_queue.push_back(read_entry.page);
        free_due.push_back(cycle + $urandom_range(3));
      end
      if (measuring) begin
        measured_reads++;
      end
    end
    last_read_page = read_now ? read_entry.page : -1;
    announced_page = next_page;

    if (free_valid) begin
      int freed;
      freed = free_queue.pop_front();
      void'(free_due.pop_front());
      allocated[freed] = 1'b0;
      allocated_count--;
    end

    if (measuring) begin
      measured_cycles++;
    end

    // Next values of the offer and the write ready, with every input applied
    #1;
    expected_alloc_valid = alloc_valid_nxt;
    expected_wr_ready    = wr_ready_nxt;

    if (cycle - progress_cycle > WATCHDOG_CYCLES) begin
      fail("no progress");
      finish_run();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------

  task automatic step();
    bit     write_now;
    bit     read_now;
    bit     read_from_write;
    entry_t write_entry;
    entry_t read_entry;
    int     next_page;
    int     current_page;
    int     written_after;

    begin_cycle();

    // Writer
    write_now = 1'b0;
    if (write_done == write_total && !writes_stopped && spare_pages.size() > 0 &&
        !chance(write_gap_pct)) begin
      write_total = follow_mode ? $urandom_range(2, 1) : $urandom_range(MAX_PACKET_BEATS, 1);
      write_done  = 0;
    end
    if (write_done < write_total && wr_ready && !chance(write_gap_pct)) begin
      if (write_done % 2 == 1) begin
        write_now = 1'b1;
      end else if (spare_pages.size() > 0) begin
        write_page = spare_pages.pop_front();
        write_now  = 1'b1;
      end
    end
    if (write_now) begin
      write_entry.page = write_page;
      write_entry.beat = write_done % 2;
      write_entry.last = (write_done % 2 == 1) || (write_done + 1 == write_total);
    end

    // Reader. In follow mode it takes a beat in the cycle its write is
    // taken whenever nothing older waits.
    read_now        = 1'b0;
    read_from_write = 1'b0;
    if (ready_beats.size() > 0) begin
      read_entry = ready_beats[0];
      read_now   = 1'b1;
    end else if (follow_mode && write_now) begin
      read_entry      = write_entry;
      read_now        = 1'b1;
      read_from_write = 1'b1;
    end
    if (read_now && (reads_blocked || chance(read_gap_pct) ||
                     (read_entry.page != last_read_page &&
                      read_entry.page != announced_page))) begin
      read_now        = 1'b0;
      read_from_write = 1'b0;
    end

    // Announce the page after the current one
    current_page = read_now ? read_entry.page : -1;
    next_page    = -1;
    for (int index = (read_now && !read_from_write) ? 1 : 0; index < ready_beats.size();
         index++) begin
      if (ready_beats[index].page != current_page) begin
        next_page = ready_beats[index].page;
        break;
      end
    end
    if (next_page < 0 && follow_mode) begin
      // The writer's next beat is either beat 1 of its page or a new page
      written_after = write_done + int'(write_now);
      if (written_after < write_total && written_after % 2 == 1) begin
        if (write_page != current_page) begin
          next_page = write_page;
        end
      end else if (spare_pages.size() > 0) begin
        next_page = spare_pages[0];
      end
    end

    finish_cycle(write_now, write_entry, read_now, read_entry, next_page,
                 spare_pages.size() == 0 && !writes_stopped);

    if (write_now) begin
      write_done++;
      if (follow_mode) begin
        if (!read_from_write) begin
          ready_beats.push_back(write_entry);
        end
      end else begin
        packet_beats.push_back(write_entry);
        if (write_done == write_total) begin
          while (packet_beats.size() > 0) begin
            ready_beats.push_back(packet_beats.pop_front());
          end
        end
      end
    end
    if (read_now && !read_from_write) begin
      void'(ready_beats.pop_front());
    end
    if (read_from_write) begin
      same_cycle_reads++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed skid fill
  // ---------------------------------------------------------------------------

  entry_t no_entry;

  function automatic entry_t make_entry(int page, int beat, bit last);
    entry_t entry;
    entry.page = page;
    entry.beat = beat;
    entry.last = last;
    return entry;
  endfunction

  // Three pages of one bank are taken while the reader is idle, and a beat of
  // the third is written. The reader then stays in that bank while the beats
  // of the other two are written, so every write waits in the skid until it
  // is full. The first beat is written twice, so that its older copy sits in
  // a lower slot than the younger one. Reads check the youngest copy from the
  // skid and, once it has drained, from the RAM.
  task automatic skid_fill();
    int     pages_of_bank[BANKS][$];
    int     first;
    int     second;
    int     third;
    int     bank;
    int     waited;
    bit     ready_now;
    entry_t beats        [4];
    int     order        [5];
    int     written_count;
    int     reads;
    bit     saw_full;

    // Take pages until two share a bank
    bank = -1;
    while (bank < 0) begin
      begin_cycle();
      finish_cycle(1'b0, no_entry, 1'b0, no_entry, -1, 1'b1);
      if (spare_pages.size() > 0) begin
        int page;
        page = spare_pages.pop_back();
        pages_of_bank[bank_of(page)].push_back(page);
        if (pages_of_bank[bank_of(page)].size() == 3) begin
          bank = bank_of(page);
        end
      end
    end
    first    = pages_of_bank[bank][0];
    second   = pages_of_bank[bank][1];
    third    = pages_of_bank[bank][2];
    beats[0] = make_entry(first, 0, 1'b0);
    beats[1] = make_entry(first, 1, 1'b0);
    beats[2] = make_entry(second, 0, 1'b0);
    beats[3] = make_entry(second, 1, 1'b0);
    order    = '{0, 1, 0, 2, 3};

    // Write a beat of the third page and read it, then write the first beat
    // while the bank serves that read, then keep reading while the next
    // writes go to the skid
    begin_cycle();
    finish_cycle(1'b1, make_entry(third, 0, 1'b1), 1'b0, no_entry, third, 1'b0);
    begin_cycle();
    finish_cycle(1'b0, no_entry, 1'b1, make_entry(third, 0, 1'b0), third, 1'b0);
    begin_cycle();
    finish_cycle(1'b1, beats[0], 1'b1, make_entry(third, 0, 1'b1), first, 1'b0);
    written_count = 1;
    reads         = 0;
    saw_full      = 1'b0;
    while (written_count < 4 || !saw_full) begin
      entry_t read_entry;
      begin_cycle();
      saw_full   = saw_full || !wr_ready;
      read_entry = beats[order[reads%written_count]];
      reads++;
      if (wr_ready && written_count < 4) begin
        finish_cycle(1'b1, beats[order[written_count]], 1'b1, read_entry,
                     (read_entry.page == first) ? second : first, 1'b0);
        written_count++;
      end else begin
        finish_cycle(1'b0, no_entry, 1'b1, read_entry,
                     (read_entry.page == first) ? second : first, 1'b0);
      end
      if (reads > 20) begin
        fail("skid never filled");
        break;
      end
    end

    // Leave the bank so that the oldest entry drains, then write the last
    // beat. A drain takes the skid RAM read and the bank write, so a slot is
    // free within four cycles.
    begin_cycle();
    if (wr_ready) begin
      fail("write ready while every slot is still taken");
    end
    finish_cycle(1'b0, no_entry, 1'b0, no_entry, -1, 1'b0);
    waited = 0;
    forever begin
      begin_cycle();
      ready_now = wr_ready;
      waited++;
      if (ready_now || waited > 4) begin
        break;
      end
      finish_cycle(1'b0, no_entry, 1'b0, no_entry, -1, 1'b0);
    end
    if (!ready_now) begin
      fail("skid did not drain with its bank idle");
      finish_cycle(1'b0, no_entry, 1'b0, no_entry, second, 1'b0);
    end else begin
      finish_cycle(1'b1, beats[order[4]], 1'b0, no_entry, second, 1'b0);
    end
    begin_cycle();
    finish_cycle(1'b0, no_entry, 1'b1, beats[2], -1, 1'b0);
    repeat (3) begin
      begin_cycle();
      finish_cycle(1'b0, no_entry, 1'b1, beats[3], first, 1'b0);
    end

    // Let the skid drain, then read everything back from the RAM
    repeat (6) begin
      begin_cycle();
      finish_cycle(1'b0, no_entry, 1'b0, no_entry, first, 1'b0);
    end
    if (u_dut.skid_valid_r != '0) begin
      fail("skid not empty with its bank idle");
    end
    beats[1].last = 1'b1;
    beats[3].last = 1'b1;
    foreach (beats[index]) begin
      begin_cycle();
      finish_cycle(1'b0, no_entry, 1'b1, beats[index], second, 1'b0);
    end

    // Return the other pages taken on the way
    for (int other = 0; other < BANKS; other++) begin
      foreach (pages_of_bank[other][index]) begin
        int page;
        page = pages_of_bank[other][index];
        if (page != first && page != second && page != third) begin
          free_queue.push_back(page);
          free_due.push_back(cycle);
        end
      end
    end
    while (free_queue.size() > 0 || expected.size() > 0) begin
      begin_cycle();
      finish_cycle(1'b0, no_entry, 1'b0, no_entry, -1, 1'b0);
    end
    if (!saw_full) begin
      fail("write ready never dropped with the skid full");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  task automatic finish_run();
    string name;
    name = $sformatf("pk_page_mem PAGES=%0d", PAGES);
    if (failures == 0) begin
      $display("PASS %s", name);
    end else begin
      $display("FAIL %s: %s", name, first_failure);
    end
    $finish;
  endtask

  task automatic run_cycles(int count);
    repeat (count) step();
  endtask

  task automatic apply_reset(int length);
    rst_n              = 1'b0;
    alloc_take         = 1'b0;
    wr_valid           = 1'b0;
    rd_valid           = 1'b0;
    rd_next_bank_valid = 1'b0;
    free_valid         = 1'b0;
    wr_page            = '0;
    wr_beat            = 1'b0;
    wr_data            = '0;
    rd_page            = '0;
    rd_beat            = 1'b0;
    rd_next_bank       = '0;
    free_page          = '0;

    // No read data leaves while the memory is in reset, from the first edge on
    for (int k = 0; k < length; k++) begin
      @(negedge clk);
      if (k > 0 && rd_data_valid) begin
        fail("read data valid during reset");
      end
    end
    reset_model();
    rst_n = 1'b1;
  endtask

  // Finish the packet in progress, read everything, free the spare page
  task automatic drain();
    writes_stopped = 1'b1;
    write_gap_pct  = 0;
    read_gap_pct   = 0;
    reads_blocked  = 1'b0;
    while (write_done < write_total || ready_beats.size() > 0 || expected.size() > 0 ||
           free_queue.size() > 0) begin
      if (write_done < write_total && write_done % 2 == 0 && spare_pages.size() == 0) begin
        writes_stopped = 1'b0;
      end else begin
        writes_stopped = 1'b1;
      end
      step();
    end
    writes_stopped = 1'b1;
    while (spare_pages.size() > 0) begin
      free_queue.push_back(spare_pages.pop_front());
      free_due.push_back(cycle);
    end
    while (free_queue.size() > 0) begin
      step();
    end
    run_cycles(RD_LATENCY + 2);
  endtask

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    cycle           = 0;
    progress_cycle  = 0;
    failures        = 0;
    follow_mode     = 1'b0;
    writes_stopped  = 1'b0;
    reads_blocked   = 1'b0;
    measuring       = 1'b0;
    write_gap_pct   = 0;
    read_gap_pct    = 0;
    measured_cycles = 0;
    measured_writes = 0;
    measured_reads  = 0;
    forwarded_reads = 0;
    newest_forwards = 0;
    same_cycle_reads = 0;
    inserted_last   = 1'b0;
    skid_writes     = 0;

    apply_reset(4);

    // Random mix with gaps on both sides
    write_gap_pct = 20;
    read_gap_pct  = 25;
    run_cycles(RANDOM_CYCLES);

    // Reset in mid-traffic, then a page taken in the first cycle after it
    apply_reset(3);
    write_gap_pct = 10;
    read_gap_pct  = 10;
    step();
    if (spare_pages.size() == 0) begin
      fail("no page taken in the first cycle after reset");
    end
    run_cycles(RANDOM_CYCLES);

    // Directed fill of the skid
    drain();
    skid_fill();

    // The reader follows the writer, reading a beat in the cycle of its write
    writes_stopped = 1'b0;
    follow_mode    = 1'b1;
    write_gap_pct  = 15;
    read_gap_pct   = 5;
    run_cycles(FOLLOW_CYCLES);
    drain();
    follow_mode    = 1'b0;
    writes_stopped = 1'b0;

    // Full rate: a backlog first, then a continuous read stream
    write_gap_pct = 0;
    read_gap_pct  = 0;
    reads_blocked = 1'b1;
    while (allocated_count < PAGES / 2) begin
      step();
    end
    reads_blocked = 1'b0;
    measuring     = 1'b1;
    run_cycles(RATE_CYCLES);
    measuring = 1'b0;
    $display("rate: %0d writes and %0d reads in %0d cycles", measured_writes, measured_reads,
             measured_cycles);
    $display("skid: %0d writes, %0d forwarded reads, %0d from the newest slot, %0d cycles full",
             skid_writes, forwarded_reads, newest_forwards, ready_low_cycles);
    $display("follow: %0d reads in the cycle of their write", same_cycle_reads);
    if (measured_reads * 100 < measured_cycles * 99) begin
      fail($sformatf("read stream not continuous: %0d reads in %0d cycles", measured_reads,
                     measured_cycles));
    end
    if (measured_writes * 1000 < measured_cycles * MIN_WRITE_RATE) begin
      fail($sformatf("write rate %0d in %0d cycles under a read stream", measured_writes,
                     measured_cycles));
    end

    drain();
    if (allocated_count != 0 || int'(free_pages) != PAGES) begin
      fail($sformatf("%0d pages free after the drain", free_pages));
    end
    if (forwarded_reads == 0 || newest_forwards == 0 || skid_writes == 0 ||
        same_cycle_reads == 0) begin
      fail("skid and forwarding paths not exercised");
    end
    finish_run();
  end

endmodule
