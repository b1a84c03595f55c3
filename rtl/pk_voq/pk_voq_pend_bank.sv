// =============================================================================
// pk_voq_pend_bank.sv : owed-message bitmap of one side in a RAM
// =============================================================================

module pk_voq_pend_bank #(
  parameter  int unsigned VOQS    = 1024,
  parameter  int unsigned INIT_AW = 14,
  localparam int unsigned VOQ_AW  = $clog2(VOQS)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Table clear after reset
  input logic               i_init_valid,
  input logic [INIT_AW-1:0] i_init_addr,

  // One set per cycle at most
  input logic              i_set_valid,
  input logic [VOQ_AW-1:0] i_set_voq,

  // Candidate, already cleared in the bitmap
  output logic              o_valid,
  output logic [VOQ_AW-1:0] o_voq,
  input  logic              i_take
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned WORD_W  = 64;
  localparam int unsigned WORDS   = VOQS / WORD_W;
  localparam int unsigned BIT_AW  = $clog2(WORD_W);
  localparam int unsigned WORD_AW = (WORDS > 1) ? $clog2(WORDS) : 1;

  // ---------------------------------------------------------------------------
  // Issue: a set, else a scan step
  // ---------------------------------------------------------------------------

  // Every operation is a read-modify-write of one word: a set ORs its bit in,
  // a scan takes the lowest set bit out into the candidate. A set never
  // waits. A scan starts only when none is in flight and the candidate is
  // free, so a word is never scanned twice before its write. The take comes
  // from a register of the merge stage, so it may start a scan at once.
  logic [  WORDS-1:0] any_r;
  logic               scan_want;
  logic               scan_busy_r;
  logic               word_valid;
  logic               word_found;
  logic [WORD_AW-1:0] word_index;
  logic [WORD_AW-1:0] start_r;
  logic               cand_valid_r;
  logic               take;
  logic               s0_valid;
  logic               s0_scan;
  logic [WORD_AW-1:0] s0_word;
  logic [ BIT_AW-1:0] s0_bit;

  assign take      = cand_valid_r && i_take;
  assign scan_want = !i_init_valid && !scan_busy_r && (!cand_valid_r || take) && !i_set_valid;

  pk_find_next #(
    .N       (WORDS),
    .PIPELINE(0)
  ) u_word (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(scan_want),
    .i_vec  (any_r),
    .i_start(start_r),
    .o_valid(word_valid),
    .o_found(word_found),
    .o_index(word_index)
  );

  assign s0_scan  = word_valid && word_found;
  assign s0_valid = i_set_valid || s0_scan;
  assign s0_word  = i_set_valid ? i_set_voq[VOQ_AW-1:BIT_AW] : word_index;
  assign s0_bit   = i_set_voq[BIT_AW-1:0];

  // ---------------------------------------------------------------------------
  // Bitmap RAM
  // ---------------------------------------------------------------------------

  logic               wr_en;
  logic [WORD_AW-1:0] wr_word;
  logic [ WORD_W-1:0] wr_bits;
  logic [ WORD_W-1:0] rd_bits;
  logic               s3_valid_r;
  logic [WORD_AW-1:0] s3_word_r;
  logic [ WORD_W-1:0] s3_new_r;

  always_comb begin
    wr_en   = s3_valid_r;
    wr_word = s3_word_r;
    wr_bits = s3_new_r;
    if (i_init_valid) begin
      wr_en   = ({1'b0, i_init_addr} < (INIT_AW + 1)'(WORDS));
      wr_word = i_init_addr[WORD_AW-1:0];
      wr_bits = '0;
    end
  end

  // One or two words at most, so the macro replaces flops at every size
  pk_ram_1r1w #(
    .WIDTH       (WORD_W),
    .DEPTH       (WORDS),
    .FORCE_MACROS(1'b1)
  ) u_bits (
    .i_clk    (i_clk),
    .i_wr_en  (wr_en),
    .i_wr_addr(wr_word),
    .i_wr_data(wr_bits),
    .i_rd_en  (s0_valid),
    .i_rd_addr(s0_word),
    .o_rd_data(rd_bits)
  );

  // ---------------------------------------------------------------------------
  // S1 to S3: wait for the read, modify, write
  // ---------------------------------------------------------------------------

  // S2 takes the writes its read missed: those of the three operations
  // ahead, the nearest still in S3
  logic               s1_valid_r;
  logic               s1_scan_r;
  logic [WORD_AW-1:0] s1_word_r;
  logic [ BIT_AW-1:0] s1_bit_r;
  logic               s2_valid_r;
  logic               s2_scan_r;
  logic [WORD_AW-1:0] s2_word_r;
  logic [ BIT_AW-1:0] s2_bit_r;
  logic               s3_scan_r;
  logic               s3_found_r;
  logic [ BIT_AW-1:0] s3_low_r;
  logic               w1_valid_r;
  logic [WORD_AW-1:0] w1_word_r;
  logic [ WORD_W-1:0] w1_bits_r;
  logic               w2_valid_r;
  logic [WORD_AW-1:0] w2_word_r;
  logic [ WORD_W-1:0] w2_bits_r;
  logic [ WORD_W-1:0] s2_old;
  logic [ WORD_W-1:0] s2_new;
  logic               low_found;
  logic [ BIT_AW-1:0] low_index;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      w1_valid_r <= 1'b0;
      w2_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= s0_valid;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      w1_valid_r <= s3_valid_r;
      w2_valid_r <= w1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_scan_r  <= !i_set_valid;
    s1_word_r  <= s0_word;
    s1_bit_r   <= s0_bit;
    s2_scan_r  <= s1_scan_r;
    s2_word_r  <= s1_word_r;
    s2_bit_r   <= s1_bit_r;
    s3_scan_r  <= s2_scan_r;
    s3_word_r  <= s2_word_r;
    s3_new_r   <= s2_new;
    s3_found_r <= low_found;
    s3_low_r   <= low_index;
    w1_word_r  <= s3_word_r;
    w1_bits_r  <= s3_new_r;
    w2_word_r  <= w1_word_r;
    w2_bits_r  <= w1_bits_r;
  end

  always_comb begin
    s2_old = rd_bits;
    if (w2_valid_r && (w2_word_r == s2_word_r)) begin
      s2_old = w2_bits_r;
    end
    if (w1_valid_r && (w1_word_r == s2_word_r)) begin
      s2_old = w1_bits_r;
    end
    if (s3_valid_r && (s3_word_r == s2_word_r)) begin
      s2_old = s3_new_r;
    end

    low_found = 1'b0;
    low_index = '0;
    for (int b = WORD_W - 1; b >= 0; b--) begin
      if (s2_old[b]) begin
        low_found = 1'b1;
        low_index = BIT_AW'(unsigned'(b));
      end
    end

    if (s2_scan_r) begin
      s2_new = s2_old & ~(WORD_W'(1'b1) << low_index);
    end else begin
      s2_new = s2_old | (WORD_W'(1'b1) << s2_bit_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Word summary, scan state and candidate
  // ---------------------------------------------------------------------------

  // A summary bit follows every write of its word, so it is exact once the
  // operations in flight have written. A scan ends at its write, so the next
  // one sees the summary it left.
  logic [ WORDS-1:0] any_nxt;
  logic [VOQ_AW-1:0] cand_voq_r;
  logic              scan_done;

  assign scan_done = s3_valid_r && s3_scan_r;

  always_comb begin
    any_nxt = any_r;
    if (s3_valid_r) begin
      any_nxt[s3_word_r] = (s3_new_r != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      any_r        <= '0;
      scan_busy_r  <= 1'b0;
      start_r      <= '0;
      cand_valid_r <= 1'b0;
    end else begin
      any_r <= any_nxt;
      if (s0_scan) begin
        scan_busy_r <= 1'b1;
        start_r     <= word_index + 1'b1;
      end else if (scan_done) begin
        scan_busy_r <= 1'b0;
      end
      if (take) begin
        cand_valid_r <= 1'b0;
      end
      if (scan_done && s3_found_r) begin
        cand_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (scan_done && s3_found_r) begin
      cand_voq_r <= VOQ_AW'({s3_word_r, s3_low_r});
    end
  end

  assign o_valid = cand_valid_r;
  assign o_voq   = cand_voq_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_no_set_while_clearing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_init_valid |-> !i_set_valid)
  else $error("pk_voq_pend_bank: set during the table clear");

  a_one_scan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s0_scan |-> !scan_busy_r)
  else $error("pk_voq_pend_bank: second scan in flight");

  a_candidate_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (scan_done && s3_found_r) |-> (!cand_valid_r || take))
  else $error("pk_voq_pend_bank: candidate overwritten");
`endif

endmodule
