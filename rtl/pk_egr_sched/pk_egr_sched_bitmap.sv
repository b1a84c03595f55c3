// =============================================================================
// pk_egr_sched_bitmap.sv : active-source bitmaps per port and class
// =============================================================================

module pk_egr_sched_bitmap
  import pk_pkg::*;
#(
  parameter  build_t      BUILD   = BUILD_DEFAULT,
  localparam int unsigned DEVICES = BUILD.devices,
  localparam int unsigned SRC_W   = $clog2(DEVICES),
  localparam int unsigned QID_W   = PORT_W + TC_W,
  localparam int unsigned QUEUES  = EGR_PORTS * CLASSES,
  localparam int unsigned BITMAP_W  = 2 * DEVICES
) (
  input  logic               i_clk,
  input  logic               i_rst_n,
  input  logic               i_op_valid,
  input  logic [  QID_W-1:0] i_op_qid,
  input  logic [  SRC_W-1:0] i_op_src,
  input  logic               i_op_write,
  input  logic               i_op_on,
  input  logic               i_op_single,
  input  logic               i_op_walk,
  input  logic               i_op_clear,
  input  logic               i_reset_valid,
  input  logic [  SRC_W-1:0] i_reset_src,
  input  logic               i_rd_valid,
  input  logic [  QID_W-1:0] i_rd_qid,
  output logic [DEVICES-1:0] o_rd_word,
  output logic [DEVICES-1:0] o_rd_single,
  output logic [ QUEUES-1:0] o_active,
  output logic               o_evt_valid,
  output logic [  QID_W-1:0] o_evt_qid,
  output logic [  SRC_W-1:0] o_evt_src,
  output logic               o_evt_on
);

  // Two copies of the bitmaps take the same writes: one serves the
  // read-modify-write of flow-status updates, the other the scheduler's reads.
  // A word never written since reset reads as empty.
  //
  // A walk op clears its device's bit unless the device's current session
  // wrote it. Each device has a word of marks, one per port and class, set
  // by every status taken since the device's latest reset. A reset makes the
  // whole word stale at once, and the next status of the device writes it
  // anew.
  //
  // Each word holds the active bits in its low half and, in its high half,
  // the single bits of ON messages that said one credit covers the lack. A
  // clear op, queued by a credit to such a source, clears both bits only
  // while the single bit is still set.
  logic [ QUEUES-1:0] written_r;
  logic [ QUEUES-1:0] active_r;

  // ---------------------------------------------------------------------------
  // Update pipeline
  // ---------------------------------------------------------------------------

  logic               b1_valid_r;
  logic [  QID_W-1:0] b1_qid_r;
  logic [  SRC_W-1:0] b1_src_r;
  logic               b1_write_r;
  logic               b1_on_r;
  logic               b1_single_r;
  logic               b1_walk_r;
  logic               b1_clear_r;
  logic               b1_fresh_r;
  logic               b2_valid_r;
  logic [  QID_W-1:0] b2_qid_r;
  logic [  SRC_W-1:0] b2_src_r;
  logic               b2_write_r;
  logic               b2_on_r;
  logic               b2_single_r;
  logic               b2_walk_r;
  logic               b2_clear_r;
  logic               b2_fresh_r;
  logic [ QUEUES-1:0] b2_qid_sel_r;
  logic [DEVICES-1:0] b2_src_sel_r;
  logic               b2_written_r;
  logic               b2_hit1_r;
  logic               b2_hit2_r;
  logic               b1_hit1;
  logic [ BITMAP_W-1:0] rmw_rd_data;
  logic [ BITMAP_W-1:0] old_word;
  logic               old_bit;
  logic               old_single;
  logic               old_others;
  logic               new_bit;
  logic               new_single;
  logic [ BITMAP_W-1:0] new_word;
  logic               wr_en;
  logic               mark_kept;

  // Writes of the last two cycles, which a read issued two cycles ago missed
  logic               hist1_valid_r;
  logic [  QID_W-1:0] hist1_qid_r;
  logic [ BITMAP_W-1:0] hist1_word_r;
  logic               hist2_valid_r;
  logic [  QID_W-1:0] hist2_qid_r;
  logic [ BITMAP_W-1:0] hist2_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b1_valid_r <= 1'b0;
      b2_valid_r <= 1'b0;
    end else begin
      b1_valid_r <= i_op_valid;
      b2_valid_r <= b1_valid_r;
    end
  end

  // The B2 queue and source are also kept one-hot, and the forwarding choice
  // of B2 is made in B1 against the writes that B2 will see. The select of the
  // walker's bit and the OR of the word into the active flag then start from
  // flops.
  assign b1_hit1 = wr_en && (b2_qid_r == b1_qid_r);

  always_ff @(posedge i_clk) begin
    b1_qid_r     <= i_op_qid;
    b1_src_r     <= i_op_src;
    b1_write_r   <= i_op_write;
    b1_on_r      <= i_op_on;
    b1_single_r  <= i_op_single;
    b1_walk_r    <= i_op_walk;
    b1_clear_r   <= i_op_clear;
    b1_fresh_r   <= !(i_reset_valid && (i_reset_src == i_op_src));
    b2_qid_r     <= b1_qid_r;
    b2_src_r     <= b1_src_r;
    b2_write_r   <= b1_write_r;
    b2_on_r      <= b1_on_r;
    b2_single_r  <= b1_single_r;
    b2_walk_r    <= b1_walk_r;
    b2_clear_r   <= b1_clear_r;
    b2_fresh_r   <= b1_fresh_r && !(i_reset_valid && (i_reset_src == b1_src_r));
    b2_qid_sel_r <= QUEUES'(1'b1) << b1_qid_r;
    b2_src_sel_r <= DEVICES'(1'b1) << b1_src_r;
    b2_written_r <= written_r[b1_qid_r] || b1_hit1;
    b2_hit1_r    <= b1_hit1;
    b2_hit2_r    <= hist1_valid_r && (hist1_qid_r == b1_qid_r);
  end

  function automatic logic [BITMAP_W-1:0] forward(
      input logic [QID_W-1:0] qid, input logic [BITMAP_W-1:0] ram_word, input logic written,
      input logic h1_valid, input logic [QID_W-1:0] h1_qid, input logic [BITMAP_W-1:0] h1_word,
      input logic h2_valid, input logic [QID_W-1:0] h2_qid, input logic [BITMAP_W-1:0] h2_word);
    logic [BITMAP_W-1:0] word;
    word = written ? ram_word : '0;
    if (h2_valid && (h2_qid == qid)) begin
      word = h2_word;
    end
    if (h1_valid && (h1_qid == qid)) begin
      word = h1_word;
    end
    return word;
  endfunction

  always_comb begin
    old_word = b2_written_r ? rmw_rd_data : '0;
    if (b2_hit2_r) begin
      old_word = hist2_word_r;
    end
    if (b2_hit1_r) begin
      old_word = hist1_word_r;
    end
  end

  // Source bit and the OR of the other bits, taken from each word before the
  // forwarding choice
  always_comb begin
    old_bit    = b2_written_r && (|(rmw_rd_data[DEVICES-1:0] & b2_src_sel_r));
    old_single = b2_written_r && (|(rmw_rd_data[BITMAP_W-1:DEVICES] & b2_src_sel_r));
    old_others = b2_written_r && (|(rmw_rd_data[DEVICES-1:0] & ~b2_src_sel_r));
    if (b2_hit2_r) begin
      old_bit    = |(hist2_word_r[DEVICES-1:0] & b2_src_sel_r);
      old_single = |(hist2_word_r[BITMAP_W-1:DEVICES] & b2_src_sel_r);
      old_others = |(hist2_word_r[DEVICES-1:0] & ~b2_src_sel_r);
    end
    if (b2_hit1_r) begin
      old_bit    = |(hist1_word_r[DEVICES-1:0] & b2_src_sel_r);
      old_single = |(hist1_word_r[BITMAP_W-1:DEVICES] & b2_src_sel_r);
      old_others = |(hist1_word_r[DEVICES-1:0] & ~b2_src_sel_r);
    end
  end

  // Walker step, conditional clear, flow status
  always_comb begin
    if (b2_walk_r) begin
      new_bit    = old_bit && mark_kept;
      new_single = old_single && mark_kept;
    end else if (b2_clear_r) begin
      new_bit    = old_bit && !old_single;
      new_single = 1'b0;
    end else begin
      new_bit    = b2_on_r;
      new_single = b2_on_r && b2_single_r;
    end
  end

  always_comb begin
    new_word = old_word;
    if (b2_write_r) begin
      new_word[DEVICES-1:0] = (old_word[DEVICES-1:0] & ~b2_src_sel_r) | ({DEVICES{new_bit}} & b2_src_sel_r);
      new_word[BITMAP_W-1:DEVICES] = (old_word[BITMAP_W-1:DEVICES] & ~b2_src_sel_r)
                                 | ({DEVICES{new_single}} & b2_src_sel_r);
    end
  end

  assign wr_en = b2_valid_r && b2_write_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r     <= '0;
      active_r      <= '0;
      hist1_valid_r <= 1'b0;
      hist2_valid_r <= 1'b0;
    end else begin
      hist1_valid_r <= wr_en;
      hist2_valid_r <= hist1_valid_r;
      for (int unsigned q = 0; q < QUEUES; q++) begin
        if (wr_en && b2_qid_sel_r[q]) begin
          written_r[q] <= 1'b1;
          active_r[q]  <= old_others || new_bit;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    hist1_qid_r  <= b2_qid_r;
    hist1_word_r <= new_word;
    hist2_qid_r  <= hist1_qid_r;
    hist2_word_r <= hist1_word_r;
  end

  pk_ram_1r1w #(
    .WIDTH       (BITMAP_W),
    .DEPTH       (QUEUES),
    .FORCE_MACROS(1'b1)
  ) u_rmw_ram (
    .i_clk    (i_clk),
    .i_wr_en  (wr_en),
    .i_wr_addr(b2_qid_r),
    .i_wr_data(new_word),
    .i_rd_en  (i_op_valid),
    .i_rd_addr(i_op_qid),
    .o_rd_data(rmw_rd_data)
  );

  assign o_active    = active_r;
  assign o_evt_valid = b2_valid_r;
  assign o_evt_qid   = b2_qid_r;
  assign o_evt_src   = b2_src_r;
  assign o_evt_on    = b2_write_r ? new_bit : old_bit;

  // ---------------------------------------------------------------------------
  // Marks of the current session
  // ---------------------------------------------------------------------------

  // A status that was taken before a reset of its device, or that meets the
  // reset in the pipeline, belongs to the old session and sets no mark. The
  // walk of that reset clears its bit.
  logic [DEVICES-1:0] mark_stale_r;
  logic [ QUEUES-1:0] mark_rd_data;
  logic [ QUEUES-1:0] mark_old;
  logic [ QUEUES-1:0] mark_new;
  logic               mark_wr_en;
  logic               mark_hist1_valid_r;
  logic [  SRC_W-1:0] mark_hist1_src_r;
  logic [ QUEUES-1:0] mark_hist1_word_r;
  logic               mark_hist2_valid_r;
  logic [  SRC_W-1:0] mark_hist2_src_r;
  logic [ QUEUES-1:0] mark_hist2_word_r;
  logic               b1_mark_hit1;
  logic               b1_mark_stale;
  logic               b1_mark_new_bit;
  logic               b2_mark_stale_r;
  logic               b2_mark_hit1_r;
  logic               b2_mark_hit2_r;
  logic               b2_mark_fwd_bit_r;

  always_comb begin
    mark_old = mark_rd_data;
    if (b2_mark_hit2_r) begin
      mark_old = mark_hist2_word_r;
    end
    if (b2_mark_hit1_r) begin
      mark_old = mark_hist1_word_r;
    end
    if (b2_mark_stale_r) begin
      mark_old = '0;
    end
    mark_new           = mark_old;
    mark_new[b2_qid_r] = 1'b1;
  end

  assign mark_wr_en = b2_valid_r && b2_write_r && !b2_walk_r && !b2_clear_r && b2_fresh_r;

  // A reset in the cycle of a mark write wins
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_stale_r       <= '1;
      mark_hist1_valid_r <= 1'b0;
      mark_hist2_valid_r <= 1'b0;
    end else begin
      mark_hist1_valid_r <= mark_wr_en;
      mark_hist2_valid_r <= mark_hist1_valid_r;
      if (mark_wr_en) begin
        mark_stale_r[b2_src_r] <= 1'b0;
      end
      if (i_reset_valid) begin
        mark_stale_r[i_reset_src] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    mark_hist1_src_r  <= b2_src_r;
    mark_hist1_word_r <= mark_new;
    mark_hist2_src_r  <= mark_hist1_src_r;
    mark_hist2_word_r <= mark_hist1_word_r;
  end

  // The stale flag and the forwarding choice of B2 are made in B1, as for the
  // bitmap words. A mark forwarded from the two writes before is picked in B1
  // as well, the newer of them being bit B1 of the mark word that B2 writes
  // now. Only the bit of a mark read from the RAM is selected in B2.
  assign b1_mark_hit1 = mark_wr_en && (b2_src_r == b1_src_r);
  assign b1_mark_stale = (i_reset_valid && (i_reset_src == b1_src_r)) ||
      (mark_stale_r[b1_src_r] && !b1_mark_hit1);

  always_comb begin
    b1_mark_new_bit = mark_rd_data[b1_qid_r];
    if (b2_mark_hit2_r) begin
      b1_mark_new_bit = mark_hist2_word_r[b1_qid_r];
    end
    if (b2_mark_hit1_r) begin
      b1_mark_new_bit = mark_hist1_word_r[b1_qid_r];
    end
    if (b2_mark_stale_r) begin
      b1_mark_new_bit = 1'b0;
    end
    if (b2_qid_r == b1_qid_r) begin
      b1_mark_new_bit = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    b2_mark_stale_r   <= b1_mark_stale;
    b2_mark_hit1_r    <= b1_mark_hit1;
    b2_mark_hit2_r    <= mark_hist1_valid_r && (mark_hist1_src_r == b1_src_r);
    b2_mark_fwd_bit_r <= b1_mark_hit1 ? b1_mark_new_bit : mark_hist1_word_r[b1_qid_r];
  end

  always_comb begin
    mark_kept = |(mark_rd_data & b2_qid_sel_r);
    if (b2_mark_hit1_r || b2_mark_hit2_r) begin
      mark_kept = b2_mark_fwd_bit_r;
    end
    if (b2_mark_stale_r) begin
      mark_kept = 1'b0;
    end
  end

  pk_ram_1r1w #(
    .WIDTH       (QUEUES),
    .DEPTH       (DEVICES),
    .FORCE_MACROS(1'b1)
  ) u_mark_ram (
    .i_clk    (i_clk),
    .i_wr_en  (mark_wr_en),
    .i_wr_addr(b2_src_r),
    .i_wr_data(mark_new),
    .i_rd_en  (i_op_valid && i_op_write),
    .i_rd_addr(i_op_src),
    .o_rd_data(mark_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Scheduler reads
  // ---------------------------------------------------------------------------

  logic               r1_valid_r;
  logic [  QID_W-1:0] r1_qid_r;
  logic [  QID_W-1:0] r2_qid_r;
  logic [ BITMAP_W-1:0] sched_rd_data;
  logic [ BITMAP_W-1:0] sched_word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_valid_r <= 1'b0;
    end else begin
      r1_valid_r <= i_rd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    r1_qid_r <= i_rd_qid;
    r2_qid_r <= r1_qid_r;
  end

  pk_ram_1r1w #(
    .WIDTH       (BITMAP_W),
    .DEPTH       (QUEUES),
    .FORCE_MACROS(1'b1)
  ) u_sched_ram (
    .i_clk    (i_clk),
    .i_wr_en  (wr_en),
    .i_wr_addr(b2_qid_r),
    .i_wr_data(new_word),
    .i_rd_en  (i_rd_valid),
    .i_rd_addr(i_rd_qid),
    .o_rd_data(sched_rd_data)
  );

  // An update committing in the same cycle as the read data may be taken or
  // not; the order of the two is free.
  assign sched_word = forward(
      r2_qid_r,
      sched_rd_data,
      written_r[r2_qid_r],
      hist1_valid_r,
      hist1_qid_r,
      hist1_word_r,
      hist2_valid_r,
      hist2_qid_r,
      hist2_word_r
  );

  assign o_rd_word   = sched_word[DEVICES-1:0];
  assign o_rd_single = sched_word[BITMAP_W-1:DEVICES];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic r2_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r2_valid_r <= 1'b0;
    end else begin
      r2_valid_r <= r1_valid_r;
    end
  end

  a_active_matches_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (b2_valid_r && !b2_write_r) |-> (active_r[b2_qid_r] == (|old_word[DEVICES-1:0])))
  else $error("pk_egr_sched_bitmap: active flag differs from its bitmap");

  a_walk_keeps_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (b2_valid_r && b2_walk_r && mark_stale_r[b2_src_r]) |-> !new_word[(SRC_W+1)'(b2_src_r)])
  else $error("pk_egr_sched_bitmap: walk kept a bit of an old session");

  // Reference selects of B2 for the copies made in B1
  logic [ BITMAP_W-1:0] old_word_ref;
  logic               mark_kept_ref;

  assign old_word_ref = forward(
      b2_qid_r,
      rmw_rd_data,
      written_r[b2_qid_r],
      hist1_valid_r,
      hist1_qid_r,
      hist1_word_r,
      hist2_valid_r,
      hist2_qid_r,
      hist2_word_r
  );

  always_comb begin
    mark_kept_ref = mark_rd_data[b2_qid_r];
    if (mark_hist2_valid_r && (mark_hist2_src_r == b2_src_r)) begin
      mark_kept_ref = mark_hist2_word_r[b2_qid_r];
    end
    if (mark_hist1_valid_r && (mark_hist1_src_r == b2_src_r)) begin
      mark_kept_ref = mark_hist1_word_r[b2_qid_r];
    end
    if (mark_stale_r[b2_src_r]) begin
      mark_kept_ref = 1'b0;
    end
  end

  a_b2_copies_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b2_valid_r |-> ((b2_qid_sel_r == (QUEUES'(1'b1) << b2_qid_r)) &&
                    (b2_src_sel_r == (DEVICES'(1'b1) << b2_src_r)) &&
                    (old_word == old_word_ref) &&
                    (b2_mark_stale_r == mark_stale_r[b2_src_r]) &&
                    (b2_mark_hit1_r == (mark_hist1_valid_r && (mark_hist1_src_r == b2_src_r))) &&
                    (b2_mark_hit2_r == (mark_hist2_valid_r && (mark_hist2_src_r == b2_src_r)))))
  else $error("pk_egr_sched_bitmap: B2 copy differs from its register");

  a_mark_kept_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b2_valid_r |-> (mark_kept == mark_kept_ref))
  else $error("pk_egr_sched_bitmap: walker's mark bit differs from the mark word");

  a_word_split_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b2_valid_r |-> ((old_bit == old_word[(SRC_W+1)'(b2_src_r)]) &&
                    (old_single == old_word[(SRC_W+1)'(DEVICES) + (SRC_W+1)'(b2_src_r)]) &&
                    (old_others == (|(old_word[DEVICES-1:0] & ~b2_src_sel_r))) &&
                    (o_evt_on == new_word[(SRC_W+1)'(b2_src_r)])))
  else $error("pk_egr_sched_bitmap: split of the bitmap word differs from the word");

  // A single bit is set only beside its active bit
  a_single_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_en |-> ((new_word[BITMAP_W-1:DEVICES] & ~new_word[DEVICES-1:0]) == '0))
  else $error("pk_egr_sched_bitmap: single bit without its active bit");

  a_clear_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (b2_valid_r && b2_clear_r) |-> (b2_write_r && !b2_walk_r && !new_single && (new_bit == (old_bit && !old_single))))
  else $error("pk_egr_sched_bitmap: conditional clear wrote other bits");

  a_word_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r2_valid_r |-> !$isunknown(o_rd_word))
  else $error("pk_egr_sched_bitmap: scheduler read returned an unknown word");
`endif

endmodule
