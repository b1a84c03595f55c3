// =============================================================================
// pk_ing_rx_beats.sv : beat store between lookup and buffer write
// =============================================================================

module pk_ing_rx_beats
  import pk_pkg::*;
#(
  parameter int unsigned DEPTH = 8
) (
  input logic i_clk,
  input logic i_rst_n,

  // Accepted beats
  input  logic              i_beat_valid,
  output logic              o_room_nxt,
  input  logic [BEAT_W-1:0] i_beat_data,

  // Decisions, one per accepted beat and in the same order
  input logic i_dec_valid,
  input logic i_dec_send,
  input logic i_dec_sop,
  input logic i_dec_eop,
  input logic i_dec_abort,
  input logic i_dec_page,

  // Beats to pk_buf
  output logic    o_wr_valid,
  input  logic    i_wr_ready,
  output buf_wr_t o_wr,
  output logic    o_page_taken
);

  localparam int unsigned ADDR_W  = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  // Beats between a RAM read and pk_buf: the RAM output register, the output
  // register and one spare. Three cover the read latency with the credit
  // returned in the cycle of the pop.
  localparam int unsigned SLOTS    = 3;
  localparam int unsigned CREDIT_W = $clog2(SLOTS + 1);

  typedef struct packed {
    logic sop;
    logic eop;
    logic abort_pkt;
    logic page;
  } flags_t;

  typedef struct packed {
    logic   send;
    flags_t flags;
  } dec_t;

  // ---------------------------------------------------------------------------
  // Beat RAM and decisions
  // ---------------------------------------------------------------------------

  logic [  ADDR_W-1:0] wr_addr_r;
  logic [  ADDR_W-1:0] rd_addr_r;
  logic [ COUNT_W-1:0] stored_r;
  logic [CREDIT_W-1:0] credit_r;
  logic                issue;
  logic [  BEAT_W-1:0] ram_data;

  logic                dec_ready;
  logic                dec_valid;
  dec_t                dec_in;
  dec_t                dec_head;
  // verilator lint_off UNUSEDSIGNAL
  // The decision count never passes the stored beats
  logic [ COUNT_W-1:0] dec_count;
  // verilator lint_on UNUSEDSIGNAL

  logic [ COUNT_W-1:0] stored_nxt;

  // Room in the next cycle, so that the input can register its ready
  assign stored_nxt = stored_r + COUNT_W'(i_beat_valid) - COUNT_W'(issue);
  assign o_room_nxt = (stored_nxt != COUNT_W'(DEPTH));

  assign dec_in = '{
          send: i_dec_send,
          flags: '{sop: i_dec_sop, eop: i_dec_eop, abort_pkt: i_dec_abort, page: i_dec_page}
      };

  pk_fifo #(
    .WIDTH($bits(dec_t)),
    .DEPTH(DEPTH)
  ) u_dec (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_dec_valid),
    .o_ready(dec_ready),
    .i_data (dec_in),
    .o_valid(dec_valid),
    .i_ready(issue),
    .o_data (dec_head),
    .o_count(dec_count)
  );

  pk_ram_1r1w #(
    .WIDTH(BEAT_W),
    .DEPTH(DEPTH)
  ) u_ram (
    .i_clk    (i_clk),
    .i_wr_en  (i_beat_valid),
    .i_wr_addr(wr_addr_r),
    .i_wr_data(i_beat_data),
    .i_rd_en  (issue),
    .i_rd_addr(rd_addr_r),
    .o_rd_data(ram_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_addr_r <= '0;
      rd_addr_r <= '0;
      stored_r  <= '0;
    end else begin
      if (i_beat_valid) begin
        wr_addr_r <= (wr_addr_r == ADDR_W'(DEPTH - 1)) ? '0 : wr_addr_r + 1'b1;
      end
      if (issue) begin
        rd_addr_r <= (rd_addr_r == ADDR_W'(DEPTH - 1)) ? '0 : rd_addr_r + 1'b1;
      end
      stored_r <= stored_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Read issue and landing
  // ---------------------------------------------------------------------------

  // A beat is read once its decision is known. A refused beat gives its
  // credit back when it lands, a sent one when pk_buf takes it.
  logic read_d1_r;
  logic read_d2_r;
  dec_t dec_d1_r;
  dec_t dec_d2_r;
  logic land_drop;
  logic out_pop;
  logic credit_back;

  assign land_drop   = read_d2_r && !dec_d2_r.send;
  assign credit_back = out_pop || land_drop;
  assign issue       = dec_valid && ((credit_r != '0) || credit_back);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_d1_r <= 1'b0;
      read_d2_r <= 1'b0;
      credit_r  <= CREDIT_W'(SLOTS);
    end else begin
      read_d1_r <= issue;
      read_d2_r <= read_d1_r;
      credit_r  <= credit_r - CREDIT_W'(issue) + CREDIT_W'(out_pop) + CREDIT_W'(land_drop);
    end
  end

  always_ff @(posedge i_clk) begin
    dec_d1_r <= dec_head;
    dec_d2_r <= dec_d1_r;
  end

  // ---------------------------------------------------------------------------
  // Output register and spare
  // ---------------------------------------------------------------------------

  // The RAM output register holds a sent beat until the spare or the output
  // register takes it. It keeps its word while no read lands.
  logic              held_r;
  flags_t            held_flags_r;
  logic              ram_valid;
  flags_t            ram_flags;
  logic              ram_taken;

  logic              out_valid_r;
  flags_t            out_flags_r;
  logic [BEAT_W-1:0] out_data_r;
  logic              spare_valid_r;
  flags_t            spare_flags_r;
  logic [BEAT_W-1:0] spare_data_r;
  logic              out_room;

  assign ram_valid = (read_d2_r && dec_d2_r.send) || held_r;
  assign ram_flags = read_d2_r ? dec_d2_r.flags : held_flags_r;
  assign out_pop   = out_valid_r && i_wr_ready;
  assign out_room  = !out_valid_r || i_wr_ready;
  assign ram_taken = ram_valid && (out_room || !spare_valid_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r        <= 1'b0;
      out_valid_r   <= 1'b0;
      spare_valid_r <= 1'b0;
    end else begin
      held_r <= ram_valid && !ram_taken;
      if (out_room) begin
        out_valid_r   <= spare_valid_r || ram_valid;
        spare_valid_r <= spare_valid_r && ram_valid;
      end else if (!spare_valid_r) begin
        spare_valid_r <= ram_valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    held_flags_r <= ram_flags;
    if (out_room) begin
      out_flags_r <= spare_valid_r ? spare_flags_r : ram_flags;
      out_data_r  <= spare_valid_r ? spare_data_r : ram_data;
    end
    if (out_room ? spare_valid_r : !spare_valid_r) begin
      spare_flags_r <= ram_flags;
      spare_data_r  <= ram_data;
    end
  end

  assign o_wr_valid   = out_valid_r;
  assign o_wr.data    = out_data_r;
  assign o_wr.sop     = out_flags_r.sop;
  assign o_wr.eop     = out_flags_r.eop;
  assign o_wr.discard = out_flags_r.abort_pkt;
  assign o_page_taken = out_pop && out_flags_r.page;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_dec_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dec_valid |-> dec_ready)
  else $error("pk_ing_rx_beats: decision FIFO overflows");

  a_store_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_valid |-> (stored_r != COUNT_W'(DEPTH)))
  else $error("pk_ing_rx_beats: beat RAM overflows");

  a_decision_after_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> (stored_r != '0))
  else $error("pk_ing_rx_beats: decision without a stored beat");

  // A landing read overwrites the RAM output register, which must be free
  a_landing_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_d1_r |-> !(ram_valid && !ram_taken))
  else $error("pk_ing_rx_beats: read lands on a held beat");

  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(credit_r) + int'(out_valid_r) + int'(spare_valid_r) + int'(held_r) +
    int'(read_d1_r) + int'(read_d2_r) == int'(SLOTS))
  else $error("pk_ing_rx_beats: credit does not match the beats in flight");

  a_wr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_wr_valid && !i_wr_ready) |=> (!i_rst_n || (o_wr_valid && $stable(o_wr))))
  else $error("pk_ing_rx_beats: beat changed while waiting");
`endif

endmodule
