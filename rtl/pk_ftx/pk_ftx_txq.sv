// =============================================================================
// pk_ftx_txq.sv : link transmit word FIFO with two head registers
// =============================================================================

module pk_ftx_txq #(
  parameter  int unsigned WIDTH   = 128,
  parameter  int unsigned DEPTH   = 32,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Push, always with room because the caller reserves it
  input logic             i_valid,
  input logic [WIDTH-1:0] i_data,

  // Head
  output logic               o_valid,
  output logic [  WIDTH-1:0] o_data,
  input  logic               i_pop,
  output logic [COUNT_W-1:0] o_count
);

  localparam int unsigned SLOTS  = 2;
  localparam int unsigned USED_W = $clog2(SLOTS + 1);
  localparam int unsigned ADDR_W = $clog2(DEPTH);

  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);
  localparam logic [USED_W-1:0] ALL_SLOTS = USED_W'(SLOTS);

  // ---------------------------------------------------------------------------
  // Head slots
  // ---------------------------------------------------------------------------

  // The RAM has no output register, so its word is valid in the cycle after
  // the read and goes straight into a head slot. A read takes its slot when
  // it is issued, and a slot that is popped in this cycle already counts as
  // free, so two slots give one word per cycle.
  logic [ ADDR_W-1:0] wr_ptr_r;
  logic [ ADDR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] ram_count_r;
  logic [COUNT_W-1:0] count_r;
  logic [  WIDTH-1:0] slot_data_r [SLOTS];
  logic [  SLOTS-1:0] slot_full_r;
  logic [  SLOTS-1:0] slot_full_nxt;
  logic               head_r;
  logic               tail_r;
  logic [ USED_W-1:0] used_r;
  logic               landing_r;
  logic               landing_slot_r;
  logic               slot_free;
  logic               bypass;
  logic               take;
  logic               ram_write;
  logic               ram_read;
  logic [  WIDTH-1:0] ram_rd_data;

  assign o_valid   = slot_full_r[head_r];
  assign o_data    = slot_data_r[head_r];
  assign o_count   = count_r;

  // A word bypasses the RAM only while no older word waits there
  assign slot_free = used_r != ALL_SLOTS || i_pop;
  assign bypass    = i_valid && ram_count_r == '0 && slot_free;
  assign ram_write = i_valid && !bypass;
  assign ram_read  = ram_count_r != '0 && slot_free;
  assign take      = bypass || ram_read;

  always_comb begin
    slot_full_nxt = slot_full_r;
    if (i_pop) begin
      slot_full_nxt[head_r] = 1'b0;
    end
    if (bypass) begin
      slot_full_nxt[tail_r] = 1'b1;
    end
    if (landing_r) begin
      slot_full_nxt[landing_slot_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r    <= '0;
      rd_ptr_r    <= '0;
      ram_count_r <= '0;
      count_r     <= '0;
      slot_full_r <= '0;
      head_r      <= 1'b0;
      tail_r      <= 1'b0;
      used_r      <= '0;
      landing_r   <= 1'b0;
    end else begin
      if (ram_write) begin
        wr_ptr_r <= (wr_ptr_r == LAST_ADDR) ? '0 : wr_ptr_r + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_r <= (rd_ptr_r == LAST_ADDR) ? '0 : rd_ptr_r + 1'b1;
      end
      ram_count_r <= ram_count_r + COUNT_W'(ram_write) - COUNT_W'(ram_read);
      count_r     <= count_r + COUNT_W'(i_valid) - COUNT_W'(i_pop);
      slot_full_r <= slot_full_nxt;
      head_r      <= head_r ^ i_pop;
      tail_r      <= tail_r ^ take;
      used_r      <= used_r + USED_W'(take) - USED_W'(i_pop);
      landing_r   <= ram_read;
    end
  end

  always_ff @(posedge i_clk) begin
    landing_slot_r <= tail_r;
    if (bypass) begin
      slot_data_r[tail_r] <= i_data;
    end
    if (landing_r) begin
      slot_data_r[landing_slot_r] <= ram_rd_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  pk_ram_1r1w #(
    .WIDTH       (WIDTH),
    .DEPTH       (DEPTH),
    .FORCE_MACROS(1'b1),
    .OUTPUT_REG  (1'b0)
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
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> count_r < COUNT_W'(DEPTH) || i_pop)
  else $error("pk_ftx_txq: push into a full FIFO");

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid)
  else $error("pk_ftx_txq: pop of an empty head");

  a_landing_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) landing_r |-> !slot_full_r[landing_slot_r])
  else $error("pk_ftx_txq: RAM word lands on a full slot");

  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r == ram_count_r + COUNT_W'(used_r))
  else $error("pk_ftx_txq: count does not match RAM and head slots");

  // The RAM holds words only while both slots are taken, and each pop
  // refills its slot two cycles ahead of its next turn, so the head is never
  // empty while a word is stored
  a_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (count_r != '0))
  else $error("pk_ftx_txq: stored word not shown");
`endif

endmodule
