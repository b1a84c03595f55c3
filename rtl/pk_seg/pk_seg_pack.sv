// =============================================================================
// pk_seg_pack.sv : chunk placement into the open cell, cell output
// =============================================================================

module pk_seg_pack
  import pk_pkg::*;
#(
  localparam int unsigned CHUNK_W = 8 * (BEAT_BYTES + PKT_HDR_BYTES),
  localparam int unsigned FILL_W  = $clog2(CELL_MAX_PAYLOAD)
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_advance,

  // Next job from P1, taken when the pipeline advances
  input logic               i_job_valid,
  input logic               i_job_place,
  input logic [CHUNK_W-1:0] i_job_chunk,
  input logic [ FILL_W-1:0] i_job_shift,
  input logic [ FILL_W-1:0] i_job_fill,
  input logic               i_job_emit,
  input logic               i_job_emit_full,
  input logic               i_job_clear,
  input logic [ POOL_W-1:0] i_job_pool,
  input cell_hdr_t          i_job_hdr,

  // Cells to pk_ftx
  output logic              o_cell_valid,
  output cell_t             o_cell,
  output logic [POOL_W-1:0] o_cell_pool
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned CHUNK_BYTES = BEAT_BYTES + PKT_HDR_BYTES;
  localparam int unsigned FILL_LOW_W  = FILL_W / 2;
  localparam int unsigned PAYLOAD_W   = 8 * CELL_MAX_PAYLOAD;
  localparam int unsigned CELL_PAD_W  = CELL_W - WORD_W - PAYLOAD_W;

  // A chunk of at most CHUNK_BYTES that fills a cell leaves at most one
  // byte less than that for the next cell
  localparam int unsigned SPILL_BYTES = CHUNK_BYTES - 1;
  localparam int unsigned SPILL_W     = 8 * SPILL_BYTES;

  // Rotation by whole bytes modulo one cell payload. A chunk placed at the
  // fill lands in the open cell, and the part beyond the payload wraps to
  // the bottom, where the next cell starts.
  function automatic logic [PAYLOAD_W-1:0] rotate_payload(logic [PAYLOAD_W-1:0] value, logic [FILL_W-1:0] amount);
    logic [PAYLOAD_W-1:0] result;
    result = value;
    for (int unsigned k = 0; k < FILL_W; k++) begin
      if (amount[k]) begin
        result = (result << (8 * (1 << k))) | (result >> (8 * (CELL_MAX_PAYLOAD - (1 << k))));
      end
    end
    return result;
  endfunction

  // Bytes at and above the fill, decoded in two levels from the halves of
  // the fill. A compare per byte maps to one long shared chain otherwise.
  function automatic logic [CELL_MAX_PAYLOAD-1:0] keep_mask(logic [FILL_W-1:0] fill);
    logic [CELL_MAX_PAYLOAD-1:0] mask;
    logic [          FILL_W-1:0] at;
    for (int unsigned b = 0; b < CELL_MAX_PAYLOAD; b++) begin
      at      = FILL_W'(b);
      mask[b] = (at[FILL_W-1:FILL_LOW_W] > fill[FILL_W-1:FILL_LOW_W])
                || (at[FILL_W-1:FILL_LOW_W] == fill[FILL_W-1:FILL_LOW_W]
                    && at[FILL_LOW_W-1:0] >= fill[FILL_LOW_W-1:0]);
    end
    return mask;
  endfunction

  // ---------------------------------------------------------------------------
  // P2 job register
  // ---------------------------------------------------------------------------

  logic               job_valid_r;
  logic               job_place_r;
  logic [CHUNK_W-1:0] job_chunk_r;
  logic [ FILL_W-1:0] job_shift_r;
  logic [ FILL_W-1:0] job_fill_r;
  logic               job_emit_r;
  logic               job_emit_full_r;
  logic               job_clear_r;
  logic [ POOL_W-1:0] job_pool_r;
  cell_hdr_t          job_hdr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_valid_r <= 1'b0;
    end else if (i_advance) begin
      job_valid_r <= i_job_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      job_place_r     <= i_job_place;
      job_chunk_r     <= i_job_chunk;
      job_shift_r     <= i_job_shift;
      job_fill_r      <= i_job_fill;
      job_emit_r      <= i_job_emit;
      job_emit_full_r <= i_job_emit_full;
      job_clear_r     <= i_job_clear;
      job_pool_r      <= i_job_pool;
      job_hdr_r       <= i_job_hdr;
    end
  end

  // ---------------------------------------------------------------------------
  // Open cell
  // ---------------------------------------------------------------------------

  // cell_r is the output cell while o_cell_valid is high and the open cell
  // otherwise. What a full cell spilled waits in spill_r until the output
  // moves on, so the open cell needs no register of its own.
  logic                        place;
  logic                        emit;
  logic [CELL_MAX_PAYLOAD-1:0] keep_bytes;
  logic [       PAYLOAD_W-1:0] keep;
  logic [       PAYLOAD_W-1:0] rotated;
  logic [       PAYLOAD_W-1:0] open_cell;
  logic [       PAYLOAD_W-1:0] merged;
  logic [         SPILL_W-1:0] spill;
  logic                        from_cell;
  logic                        out_valid_r;
  logic                        open_empty_r;
  logic                        spill_valid_r;
  logic [       PAYLOAD_W-1:0] cell_r;
  logic [         SPILL_W-1:0] spill_r;
  cell_hdr_t                   hdr_r;
  logic [          POOL_W-1:0] pool_r;

  assign place      = job_valid_r && job_place_r;
  assign emit       = job_valid_r && job_emit_r;
  assign rotated    = rotate_payload(PAYLOAD_W'(job_chunk_r), job_shift_r);
  assign keep_bytes = place ? keep_mask(job_fill_r) : '0;

  always_comb begin
    for (int unsigned b = 0; b < CELL_MAX_PAYLOAD; b++) begin
      keep[8*b+:8] = {8{keep_bytes[b]}};
    end
  end

  assign from_cell = !out_valid_r && !open_empty_r;
  assign open_cell = ({PAYLOAD_W{from_cell}} & cell_r) | ({PAYLOAD_W{spill_valid_r}} & PAYLOAD_W'(spill_r));
  assign merged    = open_cell | (rotated & keep);
  assign spill     = rotated[SPILL_W-1:0] & ~keep[SPILL_W-1:0];

  // An emptied open cell, after reset or at a peer reset, is marked by a
  // flag instead of clearing cell_r, which keeps a clear term off every bit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r   <= 1'b0;
      open_empty_r  <= 1'b1;
      spill_valid_r <= 1'b0;
    end else if (i_advance) begin
      out_valid_r   <= emit;
      open_empty_r  <= job_valid_r && job_clear_r;
      spill_valid_r <= emit && job_emit_full_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      cell_r  <= merged;
      spill_r <= spill;
    end
    if (i_advance && emit) begin
      hdr_r  <= job_hdr_r;
      pool_r <= job_pool_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign o_cell_valid   = out_valid_r;
  assign o_cell.data    = {{CELL_PAD_W{1'b0}}, cell_r, hdr_r};
  assign o_cell.words   = CELL_WORDS_W'(hdr_r.words);
  assign o_cell.dst_dev = hdr_r.dst_dev;
  assign o_cell_pool    = pool_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [PAYLOAD_W-1:0] wrapped;

  assign wrapped = rotated & ~keep;

  a_no_wrap_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) place && !job_emit_full_r |-> wrapped == '0)
  else $error("pk_seg: chunk wrapped without filling its cell");

  a_spill_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) place |-> wrapped[PAYLOAD_W-1:SPILL_W] == '0)
  else $error("pk_seg: chunk wrapped beyond the spill register");

  a_emit_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_valid_r && job_emit_full_r |-> job_emit_r && job_place_r)
  else $error("pk_seg: full cell emitted without a chunk");

  a_fill_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    place |-> job_fill_r < FILL_W'(CELL_MAX_PAYLOAD) && job_shift_r < FILL_W'(CELL_MAX_PAYLOAD))
  else $error("pk_seg: placement beyond a cell payload");
`endif

endmodule
