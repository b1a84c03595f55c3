// =============================================================================
// pk_ftx_link.sv : one fabric link transmitter with link credits
// =============================================================================

module pk_ftx_link
  import pk_pkg::*;
(
  input logic             i_clk,
  input logic             i_rst_n,
  input logic [DEV_W-1:0] i_dev_id,
  input logic [     15:0] i_keepalive,
  input logic [      7:0] i_data_credits,
  input logic [      7:0] i_ctrl_credits,

  // Link status
  input  logic i_link_up,
  output logic o_active,

  // Data cells assigned to this link
  output logic  o_data_ok,
  input  logic  i_data_valid,
  input  cell_t i_data,

  // Control cells for this link
  input  logic                   i_ctrl_valid,
  output logic                   o_ctrl_ready,
  input  logic [CTRL_CELL_W-1:0] i_ctrl,

  // Side queue of this link, emptied while the link is down
  input  logic i_side_empty,
  output logic o_side_pop,

  // Link credit counts from pk_frx
  input link_credit_t i_credit,

  // Word interface toward the PCS
  output logic [WORD_W-1:0] o_tx_data,
  output logic              o_tx_valid,
  input  logic              i_tx_ready,

  output logic o_cell_sent,
  output logic o_discard
);

  localparam int unsigned TXQ_CELLS  = 2;
  localparam int unsigned CTQ_CELLS  = 2;
  localparam int unsigned WORD_IDX_W = $clog2(CELL_MAX_WORDS);
  localparam logic [31:0] CRC_INIT   = 32'hFFFF_FFFF;
  localparam logic [4:0]  FULL_BYTES = 5'(WORD_BYTES);
  localparam logic [4:0]  LAST_BYTES = 5'(WORD_BYTES - CRC_BYTES);

  // ---------------------------------------------------------------------------
  // Link state
  // ---------------------------------------------------------------------------

  logic                    flushing_r;
  logic                    tail_held_r;
  logic                    active;
  logic                    txq_valid;
  logic                    txq_ready;
  logic                    txq_pop;
  // verilator lint_off UNUSEDSIGNAL
  // The destination travels with the cell but the link does not need it
  cell_t                   txq_head;
  // verilator lint_on UNUSEDSIGNAL
  logic                    ctq_valid;
  logic                    ctq_pop;
  logic  [CTRL_CELL_W-1:0] ctq_head;

  // A link that drops stays out of service until its queues are empty
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flushing_r <= 1'b1;
    end else if (!i_link_up) begin
      flushing_r <= 1'b1;
    end else if (!tail_held_r && !txq_valid && !ctq_valid && i_side_empty) begin
      flushing_r <= 1'b0;
    end
  end

  assign active   = i_link_up && !flushing_r;
  assign o_active = active;

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------

  // verilator lint_off UNUSEDSIGNAL
  // Occupancy is not needed, the ready output bounds the queue
  logic [$clog2(TXQ_CELLS + 1)-1:0] txq_count;
  // verilator lint_on UNUSEDSIGNAL

  pk_fifo #(
    .WIDTH($bits(cell_t)),
    .DEPTH(TXQ_CELLS)
  ) u_txq (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_data_valid),
    .o_ready(txq_ready),
    .i_data (i_data),
    .o_valid(txq_valid),
    .i_ready(txq_pop),
    .o_data (txq_head),
    .o_count(txq_count)
  );

  // verilator lint_off UNUSEDSIGNAL
  // Occupancy is not needed, the ready output bounds the queue
  logic [$clog2(CTQ_CELLS + 1)-1:0] ctq_count;
  // verilator lint_on UNUSEDSIGNAL

  pk_fifo #(
    .WIDTH(CTRL_CELL_W),
    .DEPTH(CTQ_CELLS)
  ) u_ctq (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_ctrl_valid),
    .o_ready(o_ctrl_ready),
    .i_data (i_ctrl),
    .o_valid(ctq_valid),
    .i_ready(ctq_pop),
    .o_data (ctq_head),
    .o_count(ctq_count)
  );

  // ---------------------------------------------------------------------------
  // Credit and frame counters
  // ---------------------------------------------------------------------------

  logic [LINK_CNT_W-1:0] data_assigned_r;
  logic [LINK_CNT_W-1:0] data_sent_r;
  logic [LINK_CNT_W-1:0] ctrl_started_r;
  logic [LINK_CNT_W-1:0] ctrl_sent_r;
  logic [LINK_CNT_W-1:0] told_data_returned_r;
  logic [LINK_CNT_W-1:0] told_ctrl_returned_r;
  logic [LINK_CNT_W-1:0] told_data_sent_r;
  logic [LINK_CNT_W-1:0] told_ctrl_sent_r;
  logic [          15:0] keepalive_r;
  logic                  data_credit_r;
  logic [LINK_CNT_W-1:0] data_assigned_nxt;
  logic                  ctrl_credit;

  assign data_assigned_nxt = data_assigned_r + LINK_CNT_W'(i_data_valid);
  assign ctrl_credit       = (ctrl_started_r - i_credit.peer_ctrl_returned) < i_ctrl_credits;
  assign o_data_ok         = active && data_credit_r && txq_ready;

  // ---------------------------------------------------------------------------
  // Serializer
  // ---------------------------------------------------------------------------

  logic                         busy_r;
  logic                         is_ctrl_r;
  logic        [WORD_IDX_W-1:0] word_r;
  logic        [WORD_IDX_W-1:0] last_word_r;
  logic        [          31:0] crc_r;
  logic                         out_valid_r;
  logic        [    WORD_W-1:0] out_data_r;
  logic                         frame_last_r;

  logic                         load;
  logic                         ctrl_go;
  logic                         data_go;
  logic                         returned_changed;
  logic                         sent_changed;
  logic                         keepalive_due;
  logic                         send_frame;
  logic                         start_ctrl;
  logic                         start_data;
  link_frame_t                  frame;
  logic        [    WORD_W-1:0] data_word;
  logic        [    WORD_W-1:0] ctrl_word;
  logic        [    WORD_W-1:0] word;
  logic                         first;
  logic                         last;
  logic                         last_data;
  logic                         last_ctrl;
  logic        [          31:0] crc;

  assign load = active && (!out_valid_r || i_tx_ready);
  assign ctrl_go = ctq_valid && ctrl_credit;
  assign data_go = txq_valid;

  assign returned_changed = i_credit.own_data_returned != told_data_returned_r
                         || i_credit.own_ctrl_returned != told_ctrl_returned_r;
  assign sent_changed = data_sent_r != told_data_sent_r || ctrl_sent_r != told_ctrl_sent_r;
  assign keepalive_due = i_keepalive != '0 && keepalive_r >= i_keepalive;

  // A frame that returns credit goes ahead of cells, but never twice in a
  // row while a cell waits. One that only reports sent counts uses idle time.
  assign send_frame = !busy_r && (((returned_changed || keepalive_due) && !(frame_last_r && (ctrl_go || data_go)))
                                  || (sent_changed && !ctrl_go && !data_go));
  assign start_ctrl = !busy_r && !send_frame && ctrl_go;
  assign start_data = !busy_r && !send_frame && !ctrl_go && data_go;

  always_comb begin
    frame               = '0;
    frame.cell_type     = CELL_LINK;
    frame.words         = 8'd1;
    frame.src_dev       = i_dev_id;
    frame.data_returned = i_credit.own_data_returned;
    frame.data_sent     = data_sent_r;
    frame.ctrl_returned = i_credit.own_ctrl_returned;
    frame.ctrl_sent     = ctrl_sent_r;
  end

  // Word select of the head cells
  always_comb begin
    data_word = '0;
    ctrl_word = '0;
    for (int unsigned w = 0; w < CELL_MAX_WORDS; w++) begin
      if (word_r == WORD_IDX_W'(w)) begin
        data_word = txq_head.data[WORD_W*w+:WORD_W];
      end
    end
    for (int unsigned w = 0; w < CTRL_CELL_WORDS; w++) begin
      if (word_r == WORD_IDX_W'(w)) begin
        ctrl_word = ctq_head[WORD_W*w+:WORD_W];
      end
    end
  end

  always_comb begin
    if (busy_r) begin
      word  = is_ctrl_r ? ctrl_word : data_word;
      first = 1'b0;
      last  = word_r == last_word_r;
    end else if (send_frame) begin
      word  = frame;
      first = 1'b1;
      last  = 1'b1;
    end else begin
      word  = start_ctrl ? ctq_head[WORD_W-1:0] : txq_head.data[WORD_W-1:0];
      first = 1'b1;
      last  = 1'b0;
    end
  end

  pk_crc32_step u_crc (
    .i_crc  (first ? CRC_INIT : crc_r),
    .i_data (word),
    .i_bytes(last ? LAST_BYTES : FULL_BYTES),
    .o_crc  (crc)
  );

  assign last_data = load && busy_r && !is_ctrl_r && last;
  assign last_ctrl = load && busy_r && is_ctrl_r && last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !active) begin
      busy_r       <= 1'b0;
      is_ctrl_r    <= 1'b0;
      word_r       <= '0;
      last_word_r  <= '0;
      out_valid_r  <= 1'b0;
      frame_last_r <= 1'b0;
    end else if (load) begin
      out_valid_r <= busy_r || send_frame || start_ctrl || start_data;
      if (busy_r) begin
        word_r <= word_r + 1'b1;
        busy_r <= !last;
      end else if (start_ctrl || start_data) begin
        busy_r       <= 1'b1;
        is_ctrl_r    <= start_ctrl;
        word_r       <= WORD_IDX_W'(1);
        last_word_r  <= start_ctrl ? WORD_IDX_W'(CTRL_CELL_WORDS - 1) : WORD_IDX_W'(txq_head.words - 1'b1);
        frame_last_r <= 1'b0;
      end else if (send_frame) begin
        frame_last_r <= 1'b1;
      end
    end
  end

  // The last word of a cell waiting in the output register belongs to a
  // cell already popped, so a link drop counts it as discarded
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flushing_r) begin
      tail_held_r <= 1'b0;
    end else if (load) begin
      tail_held_r <= busy_r && last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      crc_r      <= crc;
      out_data_r <= last ? {~crc, word[WORD_W-CRC_BYTES*8-1:0]} : word;
    end
  end

  assign o_tx_valid = i_rst_n && out_valid_r && active;
  assign o_tx_data  = out_data_r;

  // Counters restart whenever the link is out of service
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !active) begin
      data_assigned_r      <= '0;
      data_sent_r          <= '0;
      ctrl_started_r       <= '0;
      ctrl_sent_r          <= '0;
      told_data_returned_r <= '0;
      told_ctrl_returned_r <= '0;
      told_data_sent_r     <= '0;
      told_ctrl_sent_r     <= '0;
      keepalive_r          <= '0;
      data_credit_r        <= 1'b0;
    end else begin
      data_assigned_r <= data_assigned_nxt;
      data_credit_r   <= (data_assigned_nxt - i_credit.peer_data_returned) < i_data_credits;
      if (last_data) begin
        data_sent_r <= data_sent_r + 1'b1;
      end
      if (load && start_ctrl) begin
        ctrl_started_r <= ctrl_started_r + 1'b1;
      end
      if (last_ctrl) begin
        ctrl_sent_r <= ctrl_sent_r + 1'b1;
      end
      if (load && send_frame) begin
        told_data_returned_r <= i_credit.own_data_returned;
        told_ctrl_returned_r <= i_credit.own_ctrl_returned;
        told_data_sent_r     <= data_sent_r;
        told_ctrl_sent_r     <= ctrl_sent_r;
        keepalive_r          <= '0;
      end else if (keepalive_r != '1) begin
        keepalive_r <= keepalive_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Queue pops and discards
  // ---------------------------------------------------------------------------

  assign txq_pop     = last_data || (flushing_r && !tail_held_r && txq_valid);
  assign ctq_pop     = last_ctrl || (flushing_r && !tail_held_r && !txq_valid && ctq_valid);
  assign o_side_pop  = flushing_r && !tail_held_r && !txq_valid && !ctq_valid && !i_side_empty;

  assign o_cell_sent = last_data || last_ctrl;
  assign o_discard   = flushing_r && (tail_held_r || txq_valid || ctq_valid || !i_side_empty);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_push_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_data_valid |-> o_data_ok)
  else $error("pk_ftx_link: data cell pushed without credit or room");

  a_tx_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_valid && !i_tx_ready && i_link_up |=> !i_link_up || (o_tx_valid && $stable(
    o_tx_data
  )))
  else $error("pk_ftx_link: word changed while the PCS held it");

  a_cell_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    txq_valid |-> txq_head.words >= CELL_WORDS_W'(CELL_MIN_WORDS))
  else $error("pk_ftx_link: data cell below the minimum length");

  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active |-> (data_assigned_r - i_credit.peer_data_returned) <= i_data_credits)
  else $error("pk_ftx_link: more data cells outstanding than credits");

  a_ctrl_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active |-> (ctrl_started_r - i_credit.peer_ctrl_returned) <= i_ctrl_credits)
  else $error("pk_ftx_link: more control cells outstanding than credits");
`endif

endmodule
