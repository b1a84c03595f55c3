// =============================================================================
// pk_realign.sv : pipelined byte packer for wide beats
// =============================================================================

module pk_realign #(
  parameter  int BYTES    = 128,
  localparam int OFFSET_W = $clog2(BYTES),
  localparam int COUNT_W  = $clog2(BYTES) + 1,
  localparam int DATA_W   = 8 * BYTES
) (
  input  logic                i_clk,
  input  logic                i_rst_n,
  input  logic                i_valid,
  output logic                o_ready,
  input  logic [  DATA_W-1:0] i_data,
  input  logic [OFFSET_W-1:0] i_offset,
  input  logic [ COUNT_W-1:0] i_bytes,
  input  logic                i_eop,
  output logic                o_valid,
  input  logic                i_ready,
  output logic [  DATA_W-1:0] o_data,
  output logic [ COUNT_W-1:0] o_bytes,
  output logic                o_sop,
  output logic                o_eop
);

  // The byte rotation is split between the first two stages
  localparam int LOW_W  = (OFFSET_W + 1) / 2;
  localparam int HIGH_W = OFFSET_W - LOW_W;

  localparam logic [COUNT_W-1:0] FULL_BEAT = COUNT_W'(BYTES);

  // The whole pipeline moves together when the output register is free
  logic advance;

  assign advance = !o_valid || i_ready;

  // ---------------------------------------------------------------------------
  // Stage A: byte accounting and low rotation
  // ---------------------------------------------------------------------------

  // hold_r is the number of packed bytes waiting in the residue when the
  // beat now at the input reaches the merge stage
  logic [OFFSET_W-1:0] hold_r;
  logic [OFFSET_W-1:0] hold_nxt;
  logic                sop_r;
  logic                sop_nxt;
  logic                flush_r;
  logic                flush_nxt;
  logic [OFFSET_W-1:0] flush_bytes_r;
  logic [OFFSET_W-1:0] flush_bytes_nxt;

  logic                take;
  logic [ COUNT_W-1:0] total;
  logic [OFFSET_W-1:0] rotate;
  logic [  DATA_W-1:0] rotated_low;

  logic                op_valid;
  logic [ COUNT_W-1:0] op_keep;
  logic [ COUNT_W-1:0] op_bytes;
  logic                op_out;
  logic                op_sop;
  logic                op_eop;
  logic                op_wrap;

  assign o_ready = advance && !flush_r;
  assign take    = i_valid && o_ready;
  assign total   = COUNT_W'(hold_r) + i_bytes;
  assign rotate  = hold_r - i_offset;

  always_comb begin
    hold_nxt        = hold_r;
    sop_nxt         = sop_r;
    flush_nxt       = flush_r;
    flush_bytes_nxt = flush_bytes_r;

    op_valid        = 1'b0;
    op_keep         = COUNT_W'(hold_r);
    op_bytes        = total;
    op_out          = 1'b0;
    op_sop          = sop_r;
    op_eop          = 1'b0;
    op_wrap         = 1'b0;

    if (advance && flush_r) begin
      // Leftover bytes of a packet whose last beat also filled a beat
      op_valid  = 1'b1;
      op_keep   = FULL_BEAT;
      op_bytes  = COUNT_W'(flush_bytes_r);
      op_out    = 1'b1;
      op_sop    = 1'b0;
      op_eop    = 1'b1;
      flush_nxt = 1'b0;
      hold_nxt  = '0;
      sop_nxt   = 1'b1;
    end else if (take) begin
      op_valid = 1'b1;
      if (total >= FULL_BEAT) begin
        op_out   = 1'b1;
        op_bytes = FULL_BEAT;
        op_wrap  = 1'b1;
        hold_nxt = OFFSET_W'(total - FULL_BEAT);
        sop_nxt  = 1'b0;
      end else begin
        hold_nxt = OFFSET_W'(total);
      end

      if (i_eop) begin
        op_out = 1'b1;
        if (total > FULL_BEAT) begin
          flush_nxt       = 1'b1;
          flush_bytes_nxt = OFFSET_W'(total - FULL_BEAT);
        end else begin
          op_eop   = 1'b1;
          op_bytes = total;
          hold_nxt = '0;
          sop_nxt  = 1'b1;
        end
      end
    end
  end

  assign rotated_low = rotate_left(i_data, OFFSET_W'(rotate[LOW_W-1:0]));

  function automatic logic [DATA_W-1:0] rotate_left(logic [DATA_W-1:0] rotate_value,
                                                    logic [OFFSET_W-1:0] rotate_bytes);
    logic [OFFSET_W+2:0] rotate_bits;
    rotate_bits = {rotate_bytes, 3'b000};
    return (rotate_value << rotate_bits) | (rotate_value >> (DATA_W - int'(rotate_bits)));
  endfunction

  logic               a_valid_r;
  logic [ DATA_W-1:0] a_data_r;
  logic [ HIGH_W-1:0] a_rotate_r;
  logic [COUNT_W-1:0] a_keep_r;
  logic [COUNT_W-1:0] a_bytes_r;
  logic               a_out_r;
  logic               a_sop_r;
  logic               a_eop_r;
  logic               a_wrap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r        <= '0;
      sop_r         <= 1'b1;
      flush_r       <= 1'b0;
      flush_bytes_r <= '0;
      a_valid_r     <= 1'b0;
    end else begin
      hold_r        <= hold_nxt;
      sop_r         <= sop_nxt;
      flush_r       <= flush_nxt;
      flush_bytes_r <= flush_bytes_nxt;
      if (advance) begin
        a_valid_r <= op_valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance && op_valid) begin
      a_data_r   <= rotated_low;
      a_rotate_r <= rotate[OFFSET_W-1:LOW_W];
      a_keep_r   <= op_keep;
      a_bytes_r  <= op_bytes;
      a_out_r    <= op_out;
      a_sop_r    <= op_sop;
      a_eop_r    <= op_eop;
      a_wrap_r   <= op_wrap;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage B: high rotation and byte masks
  // ---------------------------------------------------------------------------

  logic [DATA_W-1:0] rotated;
  logic [ BYTES-1:0] keep_mask;
  logic [ BYTES-1:0] byte_mask;

  assign rotated = rotate_left(a_data_r, {a_rotate_r, {LOW_W{1'b0}}});

  always_comb begin
    for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
      keep_mask[byte_index] = (byte_index < int'(a_keep_r));
      byte_mask[byte_index] = (byte_index < int'(a_bytes_r));
    end
  end

  logic               b_valid_r;
  logic [ DATA_W-1:0] b_data_r;
  logic [  BYTES-1:0] b_keep_mask_r;
  logic [  BYTES-1:0] b_byte_mask_r;
  logic [COUNT_W-1:0] b_bytes_r;
  logic               b_out_r;
  logic               b_sop_r;
  logic               b_eop_r;
  logic               b_wrap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else if (advance) begin
      b_valid_r <= a_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance && a_valid_r) begin
      b_data_r      <= rotated;
      b_keep_mask_r <= keep_mask;
      b_byte_mask_r <= byte_mask;
      b_bytes_r     <= a_bytes_r;
      b_out_r       <= a_out_r;
      b_sop_r       <= a_sop_r;
      b_eop_r       <= a_eop_r;
      b_wrap_r      <= a_wrap_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage C: merge with the residue
  // ---------------------------------------------------------------------------

  logic [ DATA_W-1:0] residue_r;
  logic [ DATA_W-1:0] merged;
  logic [ DATA_W-1:0] merged_masked;
  logic               out_valid_r;
  logic [ DATA_W-1:0] out_data_r;
  logic [COUNT_W-1:0] out_bytes_r;
  logic               out_sop_r;
  logic               out_eop_r;

  always_comb begin
    for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
      merged[8*byte_index+:8] = b_keep_mask_r[byte_index] ? residue_r[8*byte_index+:8] :
                                                            b_data_r[8*byte_index+:8];
      merged_masked[8*byte_index+:8] = merged[8*byte_index+:8] & {8{b_byte_mask_r[byte_index]}};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (advance) begin
      out_valid_r <= b_valid_r && b_out_r;
    end
  end

  // A full beat leaves its overflow bytes at the bottom of the rotated data,
  // so those become the residue. Otherwise the residue keeps growing.
  always_ff @(posedge i_clk) begin
    if (advance && b_valid_r) begin
      residue_r <= b_wrap_r ? b_data_r : merged;
      if (b_out_r) begin
        out_data_r  <= merged_masked;
        out_bytes_r <= b_bytes_r;
        out_sop_r   <= b_sop_r;
        out_eop_r   <= b_eop_r;
      end
    end
  end

  assign o_valid = out_valid_r;
  assign o_data  = out_data_r;
  assign o_bytes = out_bytes_r;
  assign o_sop   = out_sop_r;
  assign o_eop   = out_eop_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_input_bytes_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> ((i_bytes != '0) && (COUNT_W'(i_offset) + i_bytes <= FULL_BEAT)))
  else $error("pk_realign: input byte run outside the beat");

  a_full_unless_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && !o_eop) |-> (o_bytes == FULL_BEAT))
  else $error("pk_realign: short beat before the end of a packet");

  // verilog_format: off
  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && !i_ready) |=> (o_valid && $stable(o_data) && $stable(o_bytes)))
  else $error("pk_realign: output changed while stalled");
  // verilog_format: on
`endif

endmodule
