// =============================================================================
// pk_reo_align.sv : byte packer from slot runs to egress beats
// =============================================================================

module pk_reo_align
  import pk_pkg::*;
  import pk_reo_pkg::*;
(
  input  logic      i_clk,
  input  logic      i_rst_n,

  input  logic      i_chunk_valid,
  output logic      o_chunk_ready,
  input  chunk_t    i_chunk,

  output logic      o_beat_valid,
  input  logic      i_beat_ready,
  output egr_beat_t o_beat,

  output logic      o_pkt_released
);

  localparam int unsigned LOW_W   = 4;
  localparam int unsigned HIGH_W  = SLOT_OFFSET_W - LOW_W;
  localparam int unsigned OUT_DEPTH = 2;

  // Beat fields that travel beside the data
  typedef struct packed {
    logic [BEAT_CNT_W-1:0] bytes;
    logic                  out;
    logic                  wrap;
    logic                  sop;
    logic                  eop;
    logic                  drop;
    logic [CTX_W-1:0]      ctx;
    logic [PORT_W-1:0]     egr_port;
    logic [SYSPORT_W-1:0]  src_sysport;
    logic [LEN_W-1:0]      length;
  } side_t;

  function automatic logic [BEAT_W-1:0] rotate_left(logic [BEAT_W-1:0] data,
                                                    logic [SLOT_OFFSET_W-1:0] count);
    logic [SLOT_OFFSET_W+2:0] shift;
    shift = {count, 3'b000};
    return (data << shift) | (data >> (BEAT_W - 32'(shift)));
  endfunction

  logic advance;
  logic out_valid_r;
  logic out_room;

  assign advance       = !out_valid_r || out_room;
  assign o_chunk_ready = advance;

  // ---------------------------------------------------------------------------
  // Stage A: accounting and low rotation
  // ---------------------------------------------------------------------------

  logic [SLOT_OFFSET_W-1:0] rotate;
  logic [8:0]               fill;
  side_t                    side;

  assign rotate = i_chunk.held - i_chunk.offset;
  assign fill   = 9'(i_chunk.held) + 9'(i_chunk.bytes);

  always_comb begin
    side             = '0;
    side.out         = i_chunk.drop || i_chunk.eop || (fill >= 9'(REO_SLOT_BYTES));
    side.wrap        = !i_chunk.eop && (fill >= 9'(REO_SLOT_BYTES));
    side.bytes       = i_chunk.drop ? '0 : (i_chunk.eop ? BEAT_CNT_W'(fill) : BEAT_CNT_W'(REO_SLOT_BYTES));
    side.sop         = i_chunk.sop && !i_chunk.drop;
    side.eop         = i_chunk.eop;
    side.drop        = i_chunk.drop;
    side.ctx         = i_chunk.ctx;
    side.egr_port    = i_chunk.egr_port;
    side.src_sysport = i_chunk.src_sysport;
    side.length      = i_chunk.length;
  end

  logic                  a_valid_r;
  logic [BEAT_W-1:0]     a_data_r;
  logic [HIGH_W-1:0]     a_rotate_r;
  logic [HELD_W-1:0]     a_held_r;
  side_t                 a_side_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
    end else if (advance) begin
      a_valid_r <= i_chunk_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance && i_chunk_valid) begin
      a_data_r   <= rotate_left(i_chunk.data, SLOT_OFFSET_W'(rotate[LOW_W-1:0]));
      a_rotate_r <= rotate[SLOT_OFFSET_W-1:LOW_W];
      a_held_r   <= i_chunk.held;
      a_side_r   <= side;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage B: high rotation and masks
  // ---------------------------------------------------------------------------

  logic                  b_valid_r;
  logic [BEAT_W-1:0]     b_data_r;
  logic [BEAT_BYTES-1:0] b_keep_r;
  logic [BEAT_BYTES-1:0] b_used_r;
  side_t                 b_side_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else if (advance) begin
      b_valid_r <= a_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance && a_valid_r) begin
      b_data_r <= rotate_left(a_data_r, {a_rotate_r, {LOW_W{1'b0}}});
      for (int unsigned index = 0; index < BEAT_BYTES; index++) begin
        b_keep_r[index] <= (HELD_W'(index) < a_held_r) && (index < REO_SLOT_BYTES);
        b_used_r[index] <= (BEAT_CNT_W'(index) < a_side_r.bytes);
      end
      b_side_r <= a_side_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage C: merge with the residue
  // ---------------------------------------------------------------------------

  // A full beat leaves its overflow at the bottom of the rotated data, which
  // becomes the residue. A short run only adds to the residue.
  logic [BEAT_W-1:0] residue_r;
  logic [BEAT_W-1:0] merged;
  logic [BEAT_W-1:0] masked;
  egr_beat_t         out_beat_r;

  always_comb begin
    for (int unsigned index = 0; index < BEAT_BYTES; index++) begin
      merged[8*index+:8] = b_keep_r[index] ? residue_r[8*index+:8] : b_data_r[8*index+:8];
      masked[8*index+:8] = b_used_r[index] ? merged[8*index+:8] : 8'h00;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (advance) begin
      out_valid_r <= b_valid_r && b_side_r.out;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance && b_valid_r) begin
      residue_r <= b_side_r.wrap ? b_data_r : merged;
      if (b_side_r.out) begin
        out_beat_r.data        <= masked;
        out_beat_r.bytes       <= b_side_r.bytes;
        out_beat_r.sop         <= b_side_r.sop;
        out_beat_r.eop         <= b_side_r.eop;
        out_beat_r.drop        <= b_side_r.drop;
        out_beat_r.ctx         <= b_side_r.ctx;
        out_beat_r.egr_port    <= b_side_r.egr_port;
        out_beat_r.tc          <= b_side_r.ctx[TC_W-1:0];
        out_beat_r.src_sysport <= b_side_r.src_sysport;
        out_beat_r.length      <= b_side_r.length;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output queue
  // ---------------------------------------------------------------------------

  logic out_take;

  // verilator lint_off UNUSEDSIGNAL
  // Room is taken from o_ready
  logic [1:0] out_count;
  // verilator lint_on UNUSEDSIGNAL

  assign out_take = out_valid_r && out_room;

  pk_fifo #(
    .WIDTH ($bits(egr_beat_t)),
    .DEPTH (OUT_DEPTH)
  ) u_out (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (out_take),
    .o_ready (out_room),
    .i_data  (out_beat_r),
    .o_valid (o_beat_valid),
    .i_ready (i_beat_ready),
    .o_data  (o_beat),
    .o_count (out_count)
  );

  assign o_pkt_released = o_beat_valid && i_beat_ready && o_beat.eop && !o_beat.drop;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_full_unless_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_beat_valid && !o_beat.eop) |-> (o_beat.bytes == BEAT_CNT_W'(BEAT_BYTES)))
  else $error("pk_reo_align: short beat before the end of a packet");

  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_beat_valid && !i_beat_ready) |=> (o_beat_valid && $stable(o_beat)))
  else $error("pk_reo_align: output changed while stalled");

  a_chunk_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_chunk_valid && i_chunk.eop) |-> (fill <= 9'(REO_SLOT_BYTES)))
  else $error("pk_reo_align: packet end past one beat");
`endif

endmodule
