// =============================================================================
// pk_reo_queue.sv : RAM queue with a registered head entry
// =============================================================================

module pk_reo_queue #(
  parameter  int unsigned WIDTH   = 64,
  parameter  int unsigned DEPTH   = 16,
  localparam int unsigned INDEX_W = $clog2(DEPTH),
  localparam int unsigned LEVEL_W = INDEX_W + 1
) (
  input  logic               i_clk,
  input  logic               i_rst_n,

  input  logic               i_push,
  input  logic [WIDTH-1:0]   i_data,

  output logic               o_valid,
  input  logic               i_pop,
  output logic [WIDTH-1:0]   o_data,

  // Entries held, the head register included
  output logic [LEVEL_W-1:0] o_count
);

  // ---------------------------------------------------------------------------
  // Pointers
  // ---------------------------------------------------------------------------

  // Every cycle reads the entry that the head register takes next, assuming
  // a pop, so the pop only picks between two addresses. An entry is read
  // from the cycle after its write on, because the RAM returns old data on
  // a read of the word it writes.
  logic [LEVEL_W-1:0] tail_r;
  logic [LEVEL_W-1:0] head_r;
  logic               head_valid_r;
  logic               read_ok_r;
  logic               pop;
  logic               arrive;
  logic               head_valid_nxt;
  logic [LEVEL_W-1:0] head_nxt;
  logic [LEVEL_W-1:0] written;
  logic [INDEX_W-1:0] read_index;
  logic               read_ok;

  assign pop            = head_valid_r && i_pop;
  assign arrive         = read_ok_r && (!head_valid_r || pop);
  assign head_valid_nxt = (head_valid_r && !pop) || arrive;
  assign head_nxt       = head_r + LEVEL_W'(pop);
  assign read_index     = head_nxt[INDEX_W-1:0] + INDEX_W'(head_valid_nxt);
  assign written        = tail_r - head_nxt;
  assign read_ok        = head_valid_nxt ? (written >= LEVEL_W'(2'd2)) : (written != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r       <= '0;
      head_r       <= '0;
      head_valid_r <= 1'b0;
      read_ok_r    <= 1'b0;
    end else begin
      if (i_push) begin
        tail_r <= tail_r + 1'b1;
      end
      head_r       <= head_nxt;
      head_valid_r <= head_valid_nxt;
      read_ok_r    <= read_ok;
    end
  end

  assign o_count = tail_r - head_r;

  // ---------------------------------------------------------------------------
  // Storage and head register
  // ---------------------------------------------------------------------------

  logic [WIDTH-1:0] rd_data;
  logic [WIDTH-1:0] head_data_r;

  pk_ram_1r1w #(
    .WIDTH        (WIDTH),
    .DEPTH        (DEPTH),
    .FORCE_MACROS (1'b1),
    .OUTPUT_REG   (1'b0)
  ) u_ram (
    .i_clk     (i_clk),
    .i_wr_en   (i_push),
    .i_wr_addr (tail_r[INDEX_W-1:0]),
    .i_wr_data (i_data),
    .i_rd_en   (read_ok),
    .i_rd_addr (read_index),
    .o_rd_data (rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (arrive) begin
      head_data_r <= rd_data;
    end
  end

  assign o_valid = head_valid_r;
  assign o_data  = head_data_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> ((tail_r - head_r) < LEVEL_W'(DEPTH)))
  else $error("pk_reo_queue: push when full");

  a_head_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid_r |-> (tail_r != head_r))
  else $error("pk_reo_queue: head register holds an entry not written");
`endif

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------

  if ((DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
    $error("pk_reo_queue needs a power-of-two depth");
  end

endmodule
