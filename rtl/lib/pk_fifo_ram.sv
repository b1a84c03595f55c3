// =============================================================================
// pk_fifo_ram.sv : RAM-based show-ahead FIFO with output prefetch
// =============================================================================

module pk_fifo_ram #(
  parameter  int WIDTH        = 32,
  parameter  int DEPTH        = 64,
  parameter  int PREFETCH     = 4,
  parameter  bit FORCE_MACROS = 1'b0,
  parameter  bit HOLD_OUTPUT  = 1'b1,
  parameter  bit OUTPUT_FLOPS = 1'b0,
  localparam int COUNT_W      = $clog2(DEPTH + 1)
) (
  input  logic               i_clk,
  input  logic               i_rst_n,
  input  logic               i_valid,
  output logic               o_ready,
  input  logic [  WIDTH-1:0] i_data,
  output logic               o_valid,
  input  logic               i_ready,
  output logic [  WIDTH-1:0] o_data,
  output logic [COUNT_W-1:0] o_count
);

  // Four prefetch slots cover the two-cycle RAM read plus one word, so a pop
  // every cycle finds a word ready. With two, a FIFO that has spilled into
  // the RAM gives two words in three cycles until the RAM is empty again.
  localparam int SLOT_W   = $clog2(PREFETCH);
  localparam int USED_W   = $clog2(PREFETCH + 1);
  localparam int ADDR_W   = $clog2(DEPTH);

  localparam logic [ADDR_W-1:0]  LAST_ADDR = ADDR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL      = COUNT_W'(DEPTH);
  localparam logic [USED_W-1:0]  ALL_SLOTS = USED_W'(PREFETCH);

  logic [  ADDR_W-1:0] wr_ptr_r;
  logic [  ADDR_W-1:0] wr_ptr_nxt;
  logic [  ADDR_W-1:0] rd_ptr_r;
  logic [  ADDR_W-1:0] rd_ptr_nxt;
  logic [ COUNT_W-1:0] ram_count_r;
  logic [ COUNT_W-1:0] ram_count_nxt;
  logic [ COUNT_W-1:0] count_r;
  logic [ COUNT_W-1:0] count_nxt;
  logic                push;
  logic                pop;
  logic                bypass;
  logic                ram_write;
  logic                ram_read;
  logic [   WIDTH-1:0] ram_rd_data;

  // Prefetch ring. A RAM read takes its slot when it is issued, so a word
  // pushed later can bypass the RAM and still land behind it.
  logic [   WIDTH-1:0] slot_data_r    [PREFETCH];
  logic [PREFETCH-1:0] slot_full_r;
  logic [PREFETCH-1:0] slot_full_nxt;
  logic [  SLOT_W-1:0] head_r;
  logic [  SLOT_W-1:0] head_nxt;
  logic [  SLOT_W-1:0] tail_r;
  logic [  SLOT_W-1:0] tail_nxt;
  logic [  USED_W-1:0] used_r;
  logic [  USED_W-1:0] used_nxt;
  logic                read_d1_r;
  logic                read_d2_r;
  logic [  SLOT_W-1:0] read_slot_d1_r;
  logic [  SLOT_W-1:0] read_slot_d2_r;
  logic                slot_free;

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------

  logic                ready;
  logic                head_valid;
  logic [   WIDTH-1:0] head_data;

  assign ready      = (count_r != FULL);
  assign push       = i_valid && ready;
  assign o_count    = count_r;

  assign head_valid = slot_full_r[head_r];
  assign head_data  = slot_data_r[head_r];
  assign pop        = head_valid && i_ready;

  // A word goes to the RAM only while older words wait there or every slot
  // is taken
  assign slot_free = (used_r != ALL_SLOTS);
  assign bypass    = (ram_count_r == '0) && slot_free;
  assign ram_write = push && !bypass;
  assign ram_read  = (ram_count_r != '0) && slot_free;

  // ---------------------------------------------------------------------------
  // Pointers and counts
  // ---------------------------------------------------------------------------

  always_comb begin
    wr_ptr_nxt    = wr_ptr_r;
    rd_ptr_nxt    = rd_ptr_r;
    ram_count_nxt = ram_count_r;
    count_nxt     = count_r;
    head_nxt      = head_r;
    tail_nxt      = tail_r;
    used_nxt      = used_r;
    slot_full_nxt = slot_full_r;

    if (ram_write) begin
      wr_ptr_nxt = (wr_ptr_r == LAST_ADDR) ? '0 : wr_ptr_r + 1'b1;
    end
    if (ram_read) begin
      rd_ptr_nxt = (rd_ptr_r == LAST_ADDR) ? '0 : rd_ptr_r + 1'b1;
    end
    if (ram_write && !ram_read) begin
      ram_count_nxt = ram_count_r + 1'b1;
    end else if (ram_read && !ram_write) begin
      ram_count_nxt = ram_count_r - 1'b1;
    end
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end

    // Slots: taken at the tail by a read or a bypass, filled, freed at the head
    if (ram_read || (push && bypass)) begin
      tail_nxt = tail_r + 1'b1;
    end
    if ((ram_read || (push && bypass)) && !pop) begin
      used_nxt = used_r + 1'b1;
    end else if (pop && !(ram_read || (push && bypass))) begin
      used_nxt = used_r - 1'b1;
    end
    if (pop) begin
      head_nxt              = head_r + 1'b1;
      slot_full_nxt[head_r] = 1'b0;
    end
    if (push && bypass) begin
      slot_full_nxt[tail_r] = 1'b1;
    end
    if (read_d2_r) begin
      slot_full_nxt[read_slot_d2_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r    <= '0;
      rd_ptr_r    <= '0;
      ram_count_r <= '0;
      count_r     <= '0;
      head_r      <= '0;
      tail_r      <= '0;
      used_r      <= '0;
      slot_full_r <= '0;
      read_d1_r   <= 1'b0;
      read_d2_r   <= 1'b0;
    end else begin
      wr_ptr_r    <= wr_ptr_nxt;
      rd_ptr_r    <= rd_ptr_nxt;
      ram_count_r <= ram_count_nxt;
      count_r     <= count_nxt;
      head_r      <= head_nxt;
      tail_r      <= tail_nxt;
      used_r      <= used_nxt;
      slot_full_r <= slot_full_nxt;
      read_d1_r   <= ram_read;
      read_d2_r   <= read_d1_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  // The prefetch takes each word exactly two cycles after its read, so a
  // user may drop the hold enable of the RAM output register
  pk_ram_1r1w #(
    .WIDTH       (WIDTH),
    .DEPTH       (DEPTH),
    .FORCE_MACROS(FORCE_MACROS),
    .HOLD_OUTPUT (HOLD_OUTPUT)
  ) u_ram (
    .i_clk    (i_clk),
    .i_wr_en  (ram_write),
    .i_wr_addr(wr_ptr_r),
    .i_wr_data(i_data),
    .i_rd_en  (ram_read),
    .i_rd_addr(rd_ptr_r),
    .o_rd_data(ram_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  // OUTPUT_FLOPS keeps a copy of the head slot and of the ready in flops,
  // loaded from the next state, for a FIFO that drives a unit output
  if (OUTPUT_FLOPS) begin : g_output_flops
    logic             ready_r;
    logic             out_valid_r;
    logic [WIDTH-1:0] out_data_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ready_r     <= 1'b1;
        out_valid_r <= 1'b0;
      end else begin
        ready_r     <= (count_nxt != FULL);
        out_valid_r <= slot_full_nxt[head_nxt];
      end
    end

    always_ff @(posedge i_clk) begin
      if (push && bypass && (tail_r == head_nxt)) begin
        out_data_r <= i_data;
      end else if (read_d2_r && (read_slot_d2_r == head_nxt)) begin
        out_data_r <= ram_rd_data;
      end else begin
        out_data_r <= slot_data_r[head_nxt];
      end
    end

    assign o_ready = ready_r;
    assign o_valid = out_valid_r;
    assign o_data  = out_data_r;
  end else begin : g_output_slots
    assign o_ready = ready;
    assign o_valid = head_valid;
    assign o_data  = head_data;
  end

  always_ff @(posedge i_clk) begin
    read_slot_d1_r <= tail_r;
    read_slot_d2_r <= read_slot_d1_r;
    if (push && bypass) begin
      slot_data_r[tail_r] <= i_data;
    end
    if (read_d2_r) begin
      slot_data_r[read_slot_d2_r] <= ram_rd_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> (count_r < FULL))
  else $error("pk_fifo_ram: push when full");

  a_no_pop_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> (count_r != '0))
  else $error("pk_fifo_ram: pop when empty");

  // With four slots the prefetch never runs dry while words are stored, so
  // the FIFO shows a word whenever it holds one
  if (PREFETCH >= 4) begin : g_valid_check
    a_valid_when_stored :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (count_r != '0))
    else $error("pk_fifo_ram: stored word not shown");
  end

  a_landing_slot_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_d2_r |-> !slot_full_r[read_slot_d2_r])
  else $error("pk_fifo_ram: RAM data lands on a full slot");

  if (OUTPUT_FLOPS) begin : g_output_check
    a_output_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ready == ready) && (o_valid == head_valid) && (!o_valid || (o_data == head_data)))
    else $error("pk_fifo_ram: output flops differ from the head slot");
  end

  a_count_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r == ram_count_r + COUNT_W'(used_r))
  else $error("pk_fifo_ram: count does not match RAM and prefetch contents");
`endif

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------

  if ((PREFETCH < 2) || ((PREFETCH & (PREFETCH - 1)) != 0)) begin : g_prefetch_check
    $error("pk_fifo_ram needs a prefetch of a power of two, at least two");
  end

endmodule
