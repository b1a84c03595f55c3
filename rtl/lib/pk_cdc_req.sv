// =============================================================================
// pk_cdc_req.sv : toggle handshake for one word between clocks
// =============================================================================

// A word is held in the source register while its request toggle crosses, is
// taken at the destination, and the acknowledge toggle crosses back.
//
// Each side also publishes whether it is up. The source sends its up flag, and
// the destination echoes it back once it has seen it and its own synchronizers
// have settled. The destination takes words only while it sees the source up,
// and the source takes words only while the echo is high. Reset behaviour:
//
//   Source reset. The request toggle returns to zero, which would look like a
//   new word. The up flag crosses one synchronizer stage ahead of the request,
//   so the destination drops to its discard state no later than it sees the
//   toggle move. In the discard state it copies the toggle without delivering.
//   A word taken before the reset is therefore delivered at most once, no later
//   than STAGES + 1 destination cycles after the reset is asserted, and never
//   after. The source rises again only after the echo shows that the
//   destination saw it down.
//
//   Two close source resets. A source reset must not start while the source
//   is up and still waits for the echo, unless the destination is in reset.
//   The source keeps nothing across its reset, so the echo of the up flag it
//   raised before such a reset can reach it after the next reset, while the
//   destination has not yet seen it go down again. The source then takes a
//   word that the destination discards. The window closes about two round
//   trips after the source reset ends, and a user that spaces resets of one
//   domain by 16 cycles of the slower clock stays out of it.
//
//   Destination reset. The destination discards until its synchronizers hold
//   live values, copying the request toggle into its acknowledge, so a word in
//   flight is discarded and acknowledged and the source never hangs. The echo
//   falls, so the source stops taking words until the destination is back. A
//   word taken in the few cycles before the echo falls can be discarded.
//
// o_dst_valid can fall without i_dst_ready only when the source is reset.

module pk_cdc_req #(
  parameter int WIDTH  = 32,
  parameter int STAGES = 2
) (
  input  logic             i_src_clk,
  input  logic             i_src_rst_n,
  input  logic             i_src_valid,
  output logic             o_src_ready,
  input  logic [WIDTH-1:0] i_src_data,
  input  logic             i_dst_clk,
  input  logic             i_dst_rst_n,
  output logic             o_dst_valid,
  input  logic             i_dst_ready,
  output logic [WIDTH-1:0] o_dst_data
);

  // Destination cycles after its reset until every synchronizer holds live data
  localparam int SETTLE   = STAGES + 2;
  localparam int SETTLE_W = $clog2(SETTLE + 1);

  localparam logic [SETTLE_W-1:0] SETTLED = SETTLE_W'(SETTLE);

  // ---------------------------------------------------------------------------
  // Source side
  // ---------------------------------------------------------------------------

  logic             src_up_r;
  logic             src_up_nxt;
  logic             req_r;
  logic             req_nxt;
  logic [WIDTH-1:0] data_r;
  logic             ack_sync;
  logic             echo_sync;
  logic             src_take;

  assign o_src_ready = src_up_r && echo_sync && (ack_sync == req_r);
  assign src_take    = i_src_valid && o_src_ready;

  always_comb begin
    src_up_nxt = src_up_r || !echo_sync;
    req_nxt    = req_r ^ src_take;
  end

  always_ff @(posedge i_src_clk) begin
    if (!i_src_rst_n) begin
      src_up_r <= 1'b0;
      req_r    <= 1'b0;
    end else begin
      src_up_r <= src_up_nxt;
      req_r    <= req_nxt;
    end
  end

  // Not reset, so a word already presented stays intact while a source reset
  // reaches the destination
  always_ff @(posedge i_src_clk) begin
    if (src_take) begin
      data_r <= i_src_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Destination side
  // ---------------------------------------------------------------------------

  logic                seen_r;
  logic                seen_nxt;
  logic                echo_r;
  logic [SETTLE_W-1:0] settle_r;
  logic [SETTLE_W-1:0] settle_nxt;
  logic                req_sync;
  logic                up_sync;
  logic                live;
  logic                pending;

  assign live        = up_sync && (settle_r == SETTLED);
  assign pending     = live && (req_sync != seen_r);
  assign o_dst_valid = pending;
  assign o_dst_data  = data_r;

  always_comb begin
    settle_nxt = settle_r;
    if (settle_r != SETTLED) begin
      settle_nxt = settle_r + 1'b1;
    end

    seen_nxt = seen_r;
    if (!live) begin
      seen_nxt = req_sync;
    end else if (pending && i_dst_ready) begin
      seen_nxt = !seen_r;
    end
  end

  always_ff @(posedge i_dst_clk) begin
    if (!i_dst_rst_n) begin
      settle_r <= '0;
      seen_r   <= 1'b0;
      echo_r   <= 1'b0;
    end else begin
      settle_r <= settle_nxt;
      seen_r   <= seen_nxt;
      echo_r   <= live;
    end
  end

  // ---------------------------------------------------------------------------
  // Synchronizers
  // ---------------------------------------------------------------------------

  // One stage more on the request than on the up flag
  pk_sync #(
    .WIDTH (1),
    .STAGES(STAGES + 1)
  ) u_req_sync (
    .i_clk  (i_dst_clk),
    .i_rst_n(i_dst_rst_n),
    .i_d    (req_r),
    .o_q    (req_sync)
  );

  pk_sync #(
    .WIDTH (1),
    .STAGES(STAGES)
  ) u_up_sync (
    .i_clk  (i_dst_clk),
    .i_rst_n(i_dst_rst_n),
    .i_d    (src_up_r),
    .o_q    (up_sync)
  );

  pk_sync #(
    .WIDTH (1),
    .STAGES(STAGES)
  ) u_ack_sync (
    .i_clk  (i_src_clk),
    .i_rst_n(i_src_rst_n),
    .i_d    (seen_r),
    .o_q    (ack_sync)
  );

  // Resets to one, so that only a low echo really sent by the destination
  // lets the source come up
  pk_sync #(
    .WIDTH      (1),
    .STAGES     (STAGES),
    .RESET_VALUE(1'b1)
  ) u_echo_sync (
    .i_clk  (i_src_clk),
    .i_rst_n(i_src_rst_n),
    .i_d    (echo_r),
    .o_q    (echo_sync)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_src_busy_not_ready :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n)
    (ack_sync != req_r) |-> !o_src_ready)
  else $error("pk_cdc_req: source ready with a word outstanding");

  // The destination reset is sampled on the source clock here, which is
  // close enough for a check
  a_src_reset_spacing :
  assert property (@(posedge i_src_clk)
    (i_src_rst_n && i_dst_rst_n && src_up_r && !echo_sync) |=> i_src_rst_n)
  else $error("pk_cdc_req: source reset while the crossing comes up");

  a_dst_valid_held :
  assert property (@(posedge i_dst_clk) disable iff (!i_dst_rst_n)
    (o_dst_valid && !i_dst_ready) |=> (o_dst_valid || !up_sync))
  else $error("pk_cdc_req: destination valid withdrawn with the source up");

  // verilog_format: off
  a_dst_data_stable :
  assert property (@(posedge i_dst_clk) disable iff (!i_dst_rst_n)
    (o_dst_valid && !i_dst_ready) |=> (!o_dst_valid || $stable(o_dst_data)))
  else $error("pk_cdc_req: destination data changed while presented");
  // verilog_format: on
`endif

endmodule
