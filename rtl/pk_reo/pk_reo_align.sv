// =============================================================================
// pk_reo_align.sv : byte packer from slot runs to egress beats
// =============================================================================

module pk_reo_align
  import pk_pkg::*;
  import pk_reo_pkg::*;
(
  input  logic              i_clk,
  input  logic              i_rst_n,

  // Runs after the low rotation, taken on every cycle with o_advance
  output logic              o_advance,
  input  logic              i_run_valid,
  input  run_t              i_run,
  input  logic [BEAT_W-1:0] i_run_data,

  output logic              o_beat_valid,
  input  logic              i_beat_ready,
  output egr_beat_t         o_beat,

  output logic              o_pkt_released
);

  // Rotation left by 16 bytes per count step, one stage per count bit
  function automatic logic [BEAT_W-1:0] rotate_high(logic [BEAT_W-1:0] data,
                                                    logic [ROTATE_HIGH_W-1:0] count);
    logic [BEAT_W-1:0] stage;
    stage = data;
    for (int unsigned bit_index = 0; bit_index < ROTATE_HIGH_W; bit_index++) begin
      if (count[bit_index]) begin
        stage = (stage << (128 << bit_index)) | (stage >> (BEAT_W - (128 << bit_index)));
      end
    end
    return stage;
  endfunction

  // Every stage moves while the output skid has its spare entry free
  logic advance;
  logic spare_valid_r;

  assign advance   = !spare_valid_r;
  assign o_advance = advance;

  // ---------------------------------------------------------------------------
  // Stage B: high rotation and masks
  // ---------------------------------------------------------------------------

  logic                  b_valid_r;
  logic [BEAT_W-1:0]     b_data_r;
  logic [BEAT_BYTES-1:0] b_keep_r;
  logic [BEAT_BYTES-1:0] b_used_r;
  // verilator lint_off UNUSEDSIGNAL
  // Rotation and held count are spent in this stage
  run_t                  b_run_r;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else if (advance) begin
      b_valid_r <= i_run_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance && i_run_valid) begin
      b_data_r <= rotate_high(i_run_data, i_run.rotate);
      for (int unsigned index = 0; index < BEAT_BYTES; index++) begin
        b_keep_r[index] <= (HELD_W'(index) < i_run.held) && (index < REO_SLOT_BYTES);
        b_used_r[index] <= (BEAT_CNT_W'(index) < i_run.bytes);
      end
      b_run_r <= i_run;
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
  logic              push;
  egr_beat_t         beat;

  always_comb begin
    for (int unsigned index = 0; index < BEAT_BYTES; index++) begin
      merged[8*index+:8] = b_keep_r[index] ? residue_r[8*index+:8] : b_data_r[8*index+:8];
      masked[8*index+:8] = b_used_r[index] ? merged[8*index+:8] : 8'h00;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance && b_valid_r) begin
      residue_r <= b_run_r.wrap ? b_data_r : merged;
    end
  end

  assign push = advance && b_valid_r && b_run_r.out;

  always_comb begin
    beat.data        = masked;
    beat.bytes       = b_run_r.drop ? '0 : b_run_r.bytes;
    beat.sop         = b_run_r.sop && !b_run_r.drop;
    beat.eop         = b_run_r.eop;
    beat.drop        = b_run_r.drop;
    beat.ctx         = b_run_r.ctx;
    beat.egr_port    = b_run_r.egr_port;
    beat.tc          = b_run_r.ctx[TC_W-1:0];
    beat.src_sysport = b_run_r.src_sysport;
    beat.length      = b_run_r.length;
  end

  // ---------------------------------------------------------------------------
  // Output skid
  // ---------------------------------------------------------------------------

  // The head entry drives the port, the spare catches the beat that arrives
  // while the head is stalled.
  logic      head_valid_r;
  egr_beat_t head_r;
  egr_beat_t spare_r;
  logic      pop;

  assign pop = head_valid_r && i_beat_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r  <= 1'b0;
      spare_valid_r <= 1'b0;
    end else begin
      if (!head_valid_r || pop) begin
        head_valid_r  <= spare_valid_r || push;
        spare_valid_r <= spare_valid_r && push;
      end else if (push) begin
        spare_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!head_valid_r || pop) begin
      if (spare_valid_r) begin
        head_r <= spare_r;
      end else if (push) begin
        head_r <= beat;
      end
    end
    if (push && (spare_valid_r || (head_valid_r && !pop))) begin
      spare_r <= beat;
    end
  end

  assign o_beat_valid   = head_valid_r;
  assign o_beat         = head_r;
  assign o_pkt_released = pop && head_r.eop && !head_r.drop;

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

  a_skid_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push |-> !(spare_valid_r && head_valid_r && !pop))
  else $error("pk_reo_align: output skid overflow");

  a_run_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_run_valid && i_run.eop && !i_run.drop) |-> (i_run.bytes <= BEAT_CNT_W'(REO_SLOT_BYTES)))
  else $error("pk_reo_align: packet end past one beat");
`endif

endmodule
