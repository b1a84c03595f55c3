// =============================================================================
// pk_ftx_link.sv : one fabric link transmitter with link credits
// =============================================================================

module pk_ftx_link
  import pk_pkg::*;
(
  input logic             i_clk,
  input logic             i_rst_n,
  // Device id and keepalive interval as the configuration register will
  // hold them next cycle
  input logic [DEV_W-1:0] i_dev_id_nxt,
  input logic [     15:0] i_keepalive_nxt,
  input logic [      7:0] i_data_credits,
  input logic [      7:0] i_ctrl_credits,

  // Link status, and a link that has had no data credit for a while or long
  input  logic i_link_up,
  output logic o_active,
  output logic o_starved,
  output logic o_stalled,

  // Transfers from the cell store, one word per cycle
  output logic                    o_start_ok,
  input  logic                    i_start,
  input  logic [CELL_WORDS_W-1:0] i_start_words,
  input  logic                    i_word_valid,
  input  logic [      WORD_W-1:0] i_word,

  // Control cells for this link
  input  logic                   i_ctrl_valid,
  output logic                   o_ctrl_ready,
  // verilator lint_off UNUSEDSIGNAL
  // The CRC bytes are replaced, so they are not kept
  input  logic [CTRL_CELL_W-1:0] i_ctrl,
  // verilator lint_on UNUSEDSIGNAL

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

  // Two whole cells: one on the wire and the next one arriving behind it
  localparam int unsigned TX_WORDS   = 2 * CELL_MAX_WORDS;
  localparam int unsigned ROOM_LIMIT = TX_WORDS - CELL_MAX_WORDS;
  localparam int unsigned TX_CNT_W   = $clog2(TX_WORDS + 1);
  localparam int unsigned WORD_IDX_W = $clog2(CELL_MAX_WORDS);
  localparam logic [31:0] CRC_INIT   = 32'hFFFF_FFFF;
  localparam logic [4:0]  FULL_BYTES = 5'(WORD_BYTES);
  localparam logic [4:0]  LAST_BYTES = 5'(WORD_BYTES - CRC_BYTES);
  localparam int unsigned BODY_W     = WORD_W - 8 * CRC_BYTES;

  // Words field of a cell header word
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [CELL_WORDS_W-1:0] header_words(logic [WORD_W-1:0] header);
    return header[8+:CELL_WORDS_W];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Link state
  // ---------------------------------------------------------------------------

  logic                    flushing_r;
  logic                    tail_held_r;
  logic                    active;
  logic                    txq_valid;
  logic                    txq_pop;
  logic [      WORD_W-1:0] txq_head;
  logic [    TX_CNT_W-1:0] txq_count;
  logic [CELL_WORDS_W-1:0] head_left_r;
  logic [    TX_CNT_W-1:0] reserved_r;
  logic [CELL_WORDS_W-1:0] busy_r;
  logic [CELL_WORDS_W-1:0] busy_nxt;
  logic                    ctq_valid;
  logic                    ctq_pop;
  logic [ CTRL_CELL_W-1:0] ctq_head;

  // A link that drops stays out of service until every cell given to it has
  // arrived and been discarded
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flushing_r <= 1'b1;
    end else if (!i_link_up) begin
      flushing_r <= 1'b1;
    end else if (!tail_held_r && !txq_valid && head_left_r == '0 && reserved_r == '0 && busy_r == '0 && !ctq_valid
                 && i_side_empty) begin
      flushing_r <= 1'b0;
    end
  end

  assign active   = i_link_up && !flushing_r;
  assign o_active = active;

  // ---------------------------------------------------------------------------
  // Transmit FIFO
  // ---------------------------------------------------------------------------

  // Room is reserved at the transfer start, so the FIFO never refuses a
  // word. A word is written as it arrives and counts, in the FIFO and here,
  // from the next cycle.
  logic word_landed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_landed_r <= 1'b0;
    end else begin
      word_landed_r <= i_word_valid;
    end
  end

  pk_ftx_txq #(
    .WIDTH(WORD_W),
    .DEPTH(TX_WORDS)
  ) u_txq (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_write(i_word_valid),
    .i_data (i_word),
    .o_valid(txq_valid),
    .o_data (txq_head),
    .i_pop  (txq_pop),
    .o_count(txq_count)
  );

  // Words still to come, and the write port held by the transfer under way.
  // Both sums are formed before the start is known, as the start arrives
  // late from the round robin.
  logic [TX_CNT_W-1:0] reserved_kept;
  logic [TX_CNT_W-1:0] reserved_started;
  logic                busy_done;

  assign busy_nxt         = i_start ? i_start_words - 1'b1 : (busy_r != '0) ? busy_r - 1'b1 : '0;
  assign busy_done        = i_start ? i_start_words == CELL_WORDS_W'(1'b1) : busy_r <= CELL_WORDS_W'(1'b1);
  assign reserved_kept    = reserved_r - TX_CNT_W'(word_landed_r);
  assign reserved_started = reserved_kept + TX_CNT_W'(i_start_words);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r <= '0;
      busy_r     <= '0;
    end else begin
      reserved_r <= i_start ? reserved_started : reserved_kept;
      busy_r     <= busy_nxt;
    end
  end

  // Words left of the cell at the FIFO head, zero at a header word
  logic txq_cell_last;

  assign txq_cell_last = (head_left_r == '0) ? header_words(
    txq_head
  ) == CELL_WORDS_W'(1'b1) : head_left_r == CELL_WORDS_W'(1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_left_r <= '0;
    end else if (txq_pop) begin
      head_left_r <= (head_left_r == '0) ? header_words(txq_head) - 1'b1 : head_left_r - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Control buffer
  // ---------------------------------------------------------------------------

  // One control cell. The header word sits in flops, because a cell can
  // start in the cycle after its write. The later words wait in a RAM that
  // is read in every cycle, since the serializer reaches word 1 two cycles
  // after the write at the earliest. The CRC bytes are not kept, because the
  // serializer replaces them. The wrapper takes two words at least, and only
  // word 0 is used.
  localparam int unsigned CTRL_BODY_W = CTRL_CELL_W - WORD_W - 8 * CRC_BYTES;

  logic                   ctq_valid_r;
  logic                   ctq_push;
  logic [     WORD_W-1:0] ctq_header_r;
  logic [CTRL_BODY_W-1:0] ctq_body;

  assign o_ctrl_ready = !ctq_valid_r;
  assign ctq_push     = i_ctrl_valid && !ctq_valid_r;
  assign ctq_valid    = ctq_valid_r;
  assign ctq_head     = {(8 * CRC_BYTES)'(0), ctq_body, ctq_header_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctq_valid_r <= 1'b0;
    end else if (ctq_push) begin
      ctq_valid_r <= 1'b1;
    end else if (ctq_pop) begin
      ctq_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ctq_push) begin
      ctq_header_r <= i_ctrl[WORD_W-1:0];
    end
  end

  pk_ram_1r1w #(
    .WIDTH       (CTRL_BODY_W),
    .DEPTH       (2),
    .FORCE_MACROS(1'b1),
    .OUTPUT_REG  (1'b0)
  ) u_ctq_body (
    .i_clk    (i_clk),
    .i_wr_en  (ctq_push),
    .i_wr_addr(1'b0),
    .i_wr_data(i_ctrl[WORD_W+:CTRL_BODY_W]),
    .i_rd_en  (1'b1),
    .i_rd_addr(1'b0),
    .o_rd_data(ctq_body)
  );

  // ---------------------------------------------------------------------------
  // Credit and frame counters
  // ---------------------------------------------------------------------------

  link_credit_t                  credit_r;
  logic         [LINK_CNT_W-1:0] data_assigned_r;
  logic         [LINK_CNT_W-1:0] data_sent_r;
  logic         [LINK_CNT_W-1:0] ctrl_started_r;
  logic         [LINK_CNT_W-1:0] ctrl_sent_r;
  logic         [LINK_CNT_W-1:0] told_data_returned_r;
  logic         [LINK_CNT_W-1:0] told_ctrl_returned_r;
  logic         [LINK_CNT_W-1:0] told_data_sent_r;
  logic         [LINK_CNT_W-1:0] told_ctrl_sent_r;
  logic         [          15:0] keepalive_r;
  logic                          start_ok_r;
  logic                          keepalive_due_r;
  logic                          returned_changed_r;
  logic                          sent_changed_r;
  logic                          data_credit;
  logic                          tx_room;
  logic                          ctrl_credit_r;

  // The peer's counts are registered once, which delays each by a cycle
  always_ff @(posedge i_clk) begin
    credit_r <= i_credit;
  end

  assign data_credit = (data_assigned_r - credit_r.peer_data_returned) < i_data_credits;
  assign tx_room     = (txq_count + reserved_r) <= TX_CNT_W'(ROOM_LIMIT);

  // Credit and room are one cycle old here. A start holds the link for at
  // least CELL_MIN_WORDS - 1 cycles through busy_nxt, which covers that lag.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_ok_r <= 1'b0;
    end else begin
      start_ok_r <= active && busy_done && data_credit && tx_room;
    end
  end

  assign o_start_ok = start_ok_r;

  // A link that has returned no data credit for STALL_CYCLES is left out of
  // the placement of devices on links, so that their new cells go to a link
  // that moves, and one without credit for STARVE_CYCLES takes no device
  // that moves between links. It counts again from the first credit back.
  localparam int unsigned STARVE_CYCLES = 64;
  localparam int unsigned STALL_CYCLES  = 1024;
  localparam int unsigned STALL_W       = $clog2(STALL_CYCLES + 1);

  logic [STALL_W-1:0] stall_count_r;
  logic [STALL_W-1:0] stall_count_nxt;
  logic               stall_clear;
  logic               starved_r;
  logic               stalled_r;

  assign stall_clear = !i_rst_n || !active || data_credit;

  always_comb begin
    stall_count_nxt = stall_count_r;
    if (stall_clear) begin
      stall_count_nxt = '0;
    end else if (stall_count_r != STALL_W'(STALL_CYCLES)) begin
      stall_count_nxt = stall_count_r + 1'b1;
    end
  end

  // Both flags hold for the next count, so they are flops without lag. They
  // compare the present count, one below, so that the late credit term only
  // gates them.
  always_ff @(posedge i_clk) begin
    stall_count_r <= stall_count_nxt;
    starved_r     <= !stall_clear && stall_count_r >= STALL_W'(STARVE_CYCLES - 1);
    stalled_r     <= !stall_clear && stall_count_r >= STALL_W'(STALL_CYCLES - 1);
  end

  assign o_starved = starved_r;
  assign o_stalled = stalled_r;

  // The control credit is registered as well. A control cell keeps the
  // serializer busy for three more loads, which covers the lag.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !active) begin
      ctrl_credit_r <= 1'b0;
    end else begin
      ctrl_credit_r <= (ctrl_started_r - credit_r.peer_ctrl_returned) < i_ctrl_credits;
    end
  end

  // ---------------------------------------------------------------------------
  // Serializer
  // ---------------------------------------------------------------------------

  logic                         busy_word_r;
  logic                         is_ctrl_r;
  logic        [WORD_IDX_W-1:0] word_r;
  logic        [WORD_IDX_W-1:0] last_word_r;
  logic        [          31:0] crc_r;
  logic                         out_valid_r;
  logic        [    WORD_W-1:0] out_data_r;
  logic                         frame_last_r;

  logic                         slot;
  logic                         have_word;
  logic                         load;
  logic                         ctrl_go;
  logic                         data_go;
  logic                         returned_changed;
  logic                         sent_changed;
  logic                         keepalive_due;
  logic                         send_frame;
  logic                         start_ctrl;
  logic                         start_data;
  logic        [    BODY_W-1:0] frame_r;
  logic        [          31:0] frame_crc_r;
  logic        [    WORD_W-1:0] ctrl_word;
  logic        [    WORD_W-1:0] word;
  logic                         first;
  logic                         last;
  logic                         last_data;
  logic                         last_ctrl;
  logic                         data_pop;
  logic        [          31:0] crc;

  // A data word is taken from the FIFO as it is loaded. The transfer writes
  // one word per cycle behind the first, so the FIFO does not run dry within
  // a cell, and have_word only guards that rule.
  assign slot = active && (!out_valid_r || i_tx_ready);
  assign have_word = !(busy_word_r && !is_ctrl_r && !txq_valid);
  assign load = slot && have_word;
  assign ctrl_go = ctq_valid && ctrl_credit_r;
  assign data_go = txq_valid;

  assign returned_changed = returned_changed_r;
  assign sent_changed     = sent_changed_r;
  assign keepalive_due    = keepalive_due_r;

  // A frame that returns credit goes ahead of cells, but never twice in a
  // row while a cell waits. One that only reports sent counts uses idle time.
  assign send_frame = !busy_word_r && (((returned_changed || keepalive_due) && !(frame_last_r && (ctrl_go || data_go)))
                                       || (sent_changed && !ctrl_go && !data_go));
  assign start_ctrl = !busy_word_r && !send_frame && ctrl_go;
  assign start_data = !busy_word_r && !send_frame && !ctrl_go && data_go;


  // Word select of the control head. The word count is zero between cells,
  // so a starting control cell takes its header through the same select.
  always_comb begin
    ctrl_word = '0;
    for (int unsigned w = 0; w < CTRL_CELL_WORDS; w++) begin
      if (word_r == WORD_IDX_W'(w)) begin
        ctrl_word = ctq_head[WORD_W*w+:WORD_W];
      end
    end
  end

  // A credit frame is one word, built with its CRC a cycle ahead from the
  // next counter values, so that only cell words pass the CRC step here
  assign word  = (busy_word_r ? is_ctrl_r : start_ctrl) ? ctrl_word : txq_head;
  assign first = !busy_word_r;
  assign last  = busy_word_r && word_r == last_word_r;

  pk_crc32_step u_crc (
    .i_crc  (first ? CRC_INIT : crc_r),
    .i_data (word),
    .i_bytes(last ? LAST_BYTES : FULL_BYTES),
    .o_crc  (crc)
  );

  assign last_data = load && busy_word_r && !is_ctrl_r && last;
  assign last_ctrl = load && busy_word_r && is_ctrl_r && last;
  assign data_pop  = load && ((busy_word_r && !is_ctrl_r) || start_data);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !active) begin
      busy_word_r  <= 1'b0;
      is_ctrl_r    <= 1'b0;
      word_r       <= '0;
      last_word_r  <= '0;
      out_valid_r  <= 1'b0;
      frame_last_r <= 1'b0;
    end else begin
      if (slot) begin
        out_valid_r <= have_word && (busy_word_r || send_frame || start_ctrl || start_data);
      end
      if (load) begin
        if (busy_word_r) begin
          word_r      <= last ? '0 : word_r + 1'b1;
          busy_word_r <= !last;
        end else if (start_ctrl || start_data) begin
          busy_word_r  <= 1'b1;
          is_ctrl_r    <= start_ctrl;
          word_r       <= WORD_IDX_W'(1);
          last_word_r  <= start_ctrl ? WORD_IDX_W'(CTRL_CELL_WORDS - 1) : WORD_IDX_W'(header_words(txq_head) - 1'b1);
          frame_last_r <= 1'b0;
        end else if (send_frame) begin
          frame_last_r <= 1'b1;
        end
      end
    end
  end

  // The last word of a cell waiting in the output register belongs to a
  // cell already popped, so a link drop counts it as discarded
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flushing_r) begin
      tail_held_r <= 1'b0;
    end else if (slot) begin
      tail_held_r <= load && busy_word_r && last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      crc_r <= crc;
      if (send_frame) begin
        out_data_r <= {~frame_crc_r, frame_r};
      end else begin
        out_data_r <= last ? {~crc, word[BODY_W-1:0]} : word;
      end
    end
  end

  assign o_tx_valid = out_valid_r;
  assign o_tx_data  = out_data_r;

  // Counters restart whenever the link is out of service. The frame triggers
  // are flops set from the next counter values, which keeps the compares
  // off the path into the word select and the CRC.
  logic                  counters_clear;
  logic                  frame_load;
  logic [LINK_CNT_W-1:0] data_sent_nxt;
  logic [LINK_CNT_W-1:0] ctrl_sent_nxt;
  logic [LINK_CNT_W-1:0] told_data_returned_nxt;
  logic [LINK_CNT_W-1:0] told_ctrl_returned_nxt;
  logic [LINK_CNT_W-1:0] told_data_sent_nxt;
  logic [LINK_CNT_W-1:0] told_ctrl_sent_nxt;
  logic [          15:0] keepalive_nxt;

  assign counters_clear = !i_rst_n || !active;
  assign frame_load     = load && send_frame;

  always_comb begin
    data_sent_nxt          = last_data ? data_sent_r + 1'b1 : data_sent_r;
    ctrl_sent_nxt          = last_ctrl ? ctrl_sent_r + 1'b1 : ctrl_sent_r;
    told_data_returned_nxt = frame_load ? credit_r.own_data_returned : told_data_returned_r;
    told_ctrl_returned_nxt = frame_load ? credit_r.own_ctrl_returned : told_ctrl_returned_r;
    told_data_sent_nxt     = frame_load ? data_sent_r : told_data_sent_r;
    told_ctrl_sent_nxt     = frame_load ? ctrl_sent_r : told_ctrl_sent_r;
    keepalive_nxt          = frame_load ? '0 : (keepalive_r != '1) ? keepalive_r + 1'b1 : keepalive_r;
    if (counters_clear) begin
      data_sent_nxt          = '0;
      ctrl_sent_nxt          = '0;
      told_data_returned_nxt = '0;
      told_ctrl_returned_nxt = '0;
      told_data_sent_nxt     = '0;
      told_ctrl_sent_nxt     = '0;
      keepalive_nxt          = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    returned_changed_r <= i_credit.own_data_returned != told_data_returned_nxt
                          || i_credit.own_ctrl_returned != told_ctrl_returned_nxt;
    sent_changed_r     <= data_sent_nxt != told_data_sent_nxt || ctrl_sent_nxt != told_ctrl_sent_nxt;
    keepalive_due_r    <= i_keepalive_nxt != '0 && keepalive_nxt >= i_keepalive_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (counters_clear) begin
      data_assigned_r <= '0;
      ctrl_started_r  <= '0;
    end else begin
      if (i_start) begin
        data_assigned_r <= data_assigned_r + 1'b1;
      end
      if (load && start_ctrl) begin
        ctrl_started_r <= ctrl_started_r + 1'b1;
      end
    end
  end

  // Credit frame of the next cycle
  link_frame_t frame_nxt;
  logic [31:0] frame_crc_nxt;

  always_comb begin
    frame_nxt               = '0;
    frame_nxt.cell_type     = CELL_LINK;
    frame_nxt.words         = 8'd1;
    frame_nxt.src_dev       = i_dev_id_nxt;
    frame_nxt.data_returned = i_credit.own_data_returned;
    frame_nxt.data_sent     = data_sent_nxt;
    frame_nxt.ctrl_returned = i_credit.own_ctrl_returned;
    frame_nxt.ctrl_sent     = ctrl_sent_nxt;
  end

  pk_crc32_step u_frame_crc (
    .i_crc  (CRC_INIT),
    .i_data (frame_nxt),
    .i_bytes(LAST_BYTES),
    .o_crc  (frame_crc_nxt)
  );

  always_ff @(posedge i_clk) begin
    frame_r     <= frame_nxt[BODY_W-1:0];
    frame_crc_r <= frame_crc_nxt;
  end

  always_ff @(posedge i_clk) begin
    data_sent_r          <= data_sent_nxt;
    ctrl_sent_r          <= ctrl_sent_nxt;
    told_data_returned_r <= told_data_returned_nxt;
    told_ctrl_returned_r <= told_ctrl_returned_nxt;
    told_data_sent_r     <= told_data_sent_nxt;
    told_ctrl_sent_r     <= told_ctrl_sent_nxt;
    keepalive_r          <= keepalive_nxt;
  end

  // ---------------------------------------------------------------------------
  // Queue pops and discards
  // ---------------------------------------------------------------------------

  // A link that went down empties its queues one entry per cycle: a held
  // tail first, then the transmit FIFO word by word, then control cells,
  // then the side queue. Each cell counts once, at its last word.
  logic drain_word;
  logic drain_ctrl;

  assign drain_word  = flushing_r && !tail_held_r && txq_valid;
  assign drain_ctrl  = flushing_r && !tail_held_r && !txq_valid && ctq_valid;

  assign txq_pop     = data_pop || drain_word;
  assign ctq_pop     = last_ctrl || drain_ctrl;
  assign o_side_pop  = flushing_r && !tail_held_r && !txq_valid && !ctq_valid && !i_side_empty;

  assign o_cell_sent = last_data || last_ctrl;
  assign o_discard   = flushing_r && (tail_held_r || (drain_word && txq_cell_last) || drain_ctrl || o_side_pop);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_start_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> start_ok_r)
  else $error("pk_ftx_link: transfer started without credit, room or write port");

  a_word_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word_landed_r |-> reserved_r != '0)
  else $error("pk_ftx_link: word without reserved room");

  a_word_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !busy_word_r |-> word_r == '0)
  else $error("pk_ftx_link: word count left over between cells");

  a_word_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot && busy_word_r && !is_ctrl_r |-> txq_valid)
  else $error("pk_ftx_link: transmit FIFO ran dry within a cell");

  a_tx_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_valid && !i_tx_ready && i_link_up |=> !i_link_up || (o_tx_valid && $stable(
    o_tx_data
  )))
  else $error("pk_ftx_link: word changed while the PCS held it");

  a_cell_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_data && load |-> header_words(
    txq_head
  ) >= CELL_WORDS_W'(CELL_MIN_WORDS))
  else $error("pk_ftx_link: data cell below the minimum length");

  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active |-> (data_assigned_r - credit_r.peer_data_returned) <= i_data_credits)
  else $error("pk_ftx_link: more data cells outstanding than credits");

  a_ctrl_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active |-> (ctrl_started_r - credit_r.peer_ctrl_returned) <= i_ctrl_credits)
  else $error("pk_ftx_link: more control cells outstanding than credits");
`endif

endmodule
