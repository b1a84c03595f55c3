// =============================================================================
// pk_reo_align.sv : byte packer from slot runs to egress beats
// =============================================================================

module pk_reo_align
  import pk_pkg::*;
  import pk_reo_pkg::*;
(
  input  logic              i_clk,
  input  logic              i_rst_n,

  // Runs with their slot data. A run may be sent in a cycle with o_advance
  // high and is taken in the next.
  output logic              o_advance,
  input  logic              i_run_valid,
  input  run_t              i_run,
  input  logic [BEAT_W-1:0] i_run_data,

  output logic              o_beat_valid,
  input  logic              i_beat_ready,
  output egr_beat_t         o_beat,

  output logic              o_pkt_released
);

  // Rotation left by count bytes in three four-way stages and one two-way
  // stage. Each four-way stage is an AND-OR of one-hot selects.
  function automatic logic [BEAT_W-1:0] rotate_left(logic [BEAT_W-1:0] data,
                                                    logic [SLOT_OFFSET_W-1:0] count);
    logic [BEAT_W-1:0] stage;
    logic [BEAT_W-1:0] sum;
    logic [3:0]        pick;
    int unsigned       step;
    stage = data;
    for (int unsigned level = 0; level < 3; level++) begin
      step = 8 << (2 * level);
      pick = 4'b0001 << count[2*level+:2];
      sum  = {BEAT_W{pick[0]}} & stage;
      for (int unsigned way = 1; way < 4; way++) begin
        sum = sum | ({BEAT_W{pick[way]}} &
                     ((stage << (way * step)) | (stage >> (BEAT_W - way * step))));
      end
      stage = sum;
    end
    if (count[SLOT_OFFSET_W-1]) begin
      stage = (stage << (BEAT_W / 2)) | (stage >> (BEAT_W / 2));
    end
    return stage;
  endfunction

  // ---------------------------------------------------------------------------
  // Rotation and merge with the residue
  // ---------------------------------------------------------------------------

  // The stage never stalls. The parser sends a run only while the output
  // queue has room for every run on its way. A full beat leaves its overflow
  // at the bottom of the rotated data, which becomes the residue. A short
  // run only adds to the residue, and a cycle without a run keeps it.
  logic [BEAT_W-1:0]     rotated;
  logic [BEAT_BYTES-1:0] from_residue;
  logic [BEAT_BYTES-1:0] from_run;
  logic [BEAT_BYTES-1:0] load_residue;
  logic [BEAT_W-1:0]     residue_r;
  logic [BEAT_W-1:0]     residue_nxt;
  logic [BEAT_W-1:0]     out_data;
  logic                  push;
  egr_beat_t             beat;

  assign rotated = rotate_left(i_run_data, i_run.rotate);

  // Byte selects first, so that every data bit passes one AND-OR for the
  // beat and one for the residue, with the byte mask folded into the
  // selects
  always_comb begin
    for (int unsigned index = 0; index < BEAT_BYTES; index++) begin
      logic held;
      logic used;
      held                = HELD_W'(index) < i_run.held;
      used                = BEAT_CNT_W'(index) < i_run.bytes;
      from_residue[index] = used && held;
      from_run[index]     = used && !held;
      load_residue[index] = i_run_valid && (i_run.wrap || !held);
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < BEAT_BYTES; index++) begin
      out_data[8*index+:8]    = ({8{from_residue[index]}} & residue_r[8*index+:8]) |
                                ({8{from_run[index]}} & rotated[8*index+:8]);
      residue_nxt[8*index+:8] = load_residue[index] ? rotated[8*index+:8] : residue_r[8*index+:8];
    end
  end

  always_ff @(posedge i_clk) begin
    residue_r <= residue_nxt;
  end

  assign push = i_run_valid && i_run.out;

  always_comb begin
    beat.data        = out_data;
    beat.bytes       = i_run.drop ? '0 : i_run.bytes;
    beat.sop         = i_run.sop && !i_run.drop;
    beat.eop         = i_run.eop;
    beat.drop        = i_run.drop;
    beat.ctx         = i_run.ctx;
    beat.egr_port    = i_run.egr_port;
    beat.tc          = i_run.ctx[TC_W-1:0];
    beat.src_sysport = i_run.src_sysport;
    beat.length      = i_run.length;
  end

  // ---------------------------------------------------------------------------
  // Output queue
  // ---------------------------------------------------------------------------

  // Beats wait in a RAM queue whose head register drives the port
  localparam int unsigned QUEUE   = 16;
  localparam int unsigned LEVEL_W = $clog2(QUEUE) + 1;

  logic [LEVEL_W-1:0] occupancy;
  logic [LEVEL_W-1:0] held_nxt;
  logic               pop;
  logic               advance_r;

  pk_reo_queue #(
    .WIDTH ($bits(egr_beat_t)),
    .DEPTH (QUEUE)
  ) u_queue (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_push  (push),
    .i_data  (beat),
    .o_valid (o_beat_valid),
    .i_pop   (i_beat_ready),
    .o_data  (o_beat),
    .o_count (occupancy)
  );

  assign pop = o_beat_valid && i_beat_ready;

  // Entries held next cycle. The run in the parser's register next cycle
  // and the one the parser may send then are not yet seen, so room is kept
  // for two.
  assign held_nxt = occupancy + LEVEL_W'(push) - LEVEL_W'(pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      advance_r <= 1'b0;
    end else begin
      advance_r <= (held_nxt + LEVEL_W'(2'd2) <= LEVEL_W'(QUEUE));
    end
  end

  assign o_advance      = advance_r;
  assign o_pkt_released = pop && o_beat.eop && !o_beat.drop;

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

  a_run_with_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_run_valid |-> $past(advance_r))
  else $error("pk_reo_align: run sent without room");

  a_run_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_run_valid && i_run.eop && !i_run.drop) |-> (i_run.bytes <= BEAT_CNT_W'(REO_SLOT_BYTES)))
  else $error("pk_reo_align: packet end past one beat");
`endif

endmodule
