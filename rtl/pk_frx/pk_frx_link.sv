// =============================================================================
// pk_frx_link.sv : one fabric link receiver, framing and credits
// =============================================================================

module pk_frx_link
  import pk_pkg::*;
#(
  parameter  int unsigned PHASES       = FRX_LANE_PHASES,
  localparam int unsigned PHASE_W      = $clog2(PHASES),
  localparam int unsigned LANE_W       = $clog2(CELL_MAX_WORDS),
  localparam int unsigned DATA_COUNT_W = $clog2(FRX_DATA_CELLS + 1),
  localparam int unsigned CTRL_COUNT_W = $clog2(FRX_CTRL_CELLS + 1)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Word interface from the PCS
  input logic              i_link_up,
  input logic [WORD_W-1:0] i_rx_data,
  input logic              i_rx_valid,

  // Lane class this link may write in the cycle
  input logic [PHASE_W-1:0] i_phase,

  // Word write into the staging, at the tail slot of this link
  output logic              o_restart,
  output logic              o_wr_valid,
  output logic              o_wr_ctrl,
  output logic [LANE_W-1:0] o_wr_lane,
  output logic              o_wr_first,
  output logic [WORD_W-1:0] o_wr_word,
  output logic              o_commit,

  // Cells of this link read out of the staging
  input logic i_data_pop,
  input logic i_ctrl_pop,

  // Reachability bitmap of the fabric element as word 1 passes, and the
  // check of its cell
  output logic                   o_reach_load,
  output logic [MAX_DEVICES-1:0] o_reach,
  output logic                   o_reach_valid,

  output link_credit_t o_credit,

  output logic o_cell_received,
  output logic o_crc_error,
  output logic o_malformed,
  output logic o_lost_cell
);

  localparam int unsigned           WORD_IDX_W = $clog2(CELL_MAX_WORDS);
  localparam int unsigned           LOST_W     = LINK_CNT_W + 2;
  localparam int unsigned           DELAY      = PHASES;
  localparam int unsigned           DELAY_W    = $clog2(DELAY + 1);
  localparam logic [31:0]           CRC_INIT   = 32'hFFFF_FFFF;
  localparam logic [4:0]            FULL_BYTES = 5'(WORD_BYTES);
  localparam logic [4:0]            LAST_BYTES = 5'(WORD_BYTES - CRC_BYTES);
  localparam logic [LINK_CNT_W-1:0] GAP_LIMIT  = LINK_CNT_W'(1 << (LINK_CNT_W - 1));
  localparam logic [WORD_IDX_W-1:0] REACH_WORD = WORD_IDX_W'(1);

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------

  logic              up_r;
  logic              was_up_r;
  logic              word_valid_r;
  logic [WORD_W-1:0] word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_r         <= 1'b0;
      was_up_r     <= 1'b0;
      word_valid_r <= 1'b0;
    end else begin
      up_r         <= i_link_up;
      was_up_r     <= up_r;
      word_valid_r <= i_rx_valid && i_link_up;
    end
  end

  always_ff @(posedge i_clk) begin
    word_r <= i_rx_data;
  end

  assign o_restart = up_r && !was_up_r;

  // ---------------------------------------------------------------------------
  // Frame start
  // ---------------------------------------------------------------------------

  logic [7:0] start_type;
  logic [7:0] start_words;
  logic       words_ok;
  logic       start_ok;
  logic       start_link;

  assign start_type = word_r[7:0];
  assign start_words = word_r[15:8];
  assign words_ok = start_words >= 8'(CELL_MIN_WORDS) && start_words <= 8'(CELL_MAX_WORDS);
  assign start_link = start_type == CELL_LINK && start_words == 8'd1;
  assign start_ok    = start_link
                    || (start_type == CELL_DATA && words_ok)
                    || (start_type == CELL_CTRL && start_words == 8'(CTRL_CELL_WORDS))
                    || (start_type == CELL_REACH && start_words == 8'(CELL_MIN_WORDS));

  // ---------------------------------------------------------------------------
  // Frame body and CRC
  // ---------------------------------------------------------------------------

  logic                  in_frame_r;
  logic [           7:0] type_r;
  logic [WORD_IDX_W-1:0] word_idx_r;
  logic [WORD_IDX_W-1:0] last_idx_r;
  logic [          31:0] crc_r;
  logic                  staged_r;
  logic                  resync_r;

  logic                  start;
  logic                  body;
  logic                  last;
  logic [          31:0] crc;
  logic                  bad_start;
  logic                  start_data;
  logic                  start_ctrl;
  logic                  data_full;
  logic                  ctrl_full;
  logic                  start_staged;

  assign start        = word_valid_r && !in_frame_r && start_ok;
  assign body         = word_valid_r && in_frame_r;
  assign bad_start    = word_valid_r && !in_frame_r && !start_ok;
  assign last         = start ? start_link : word_idx_r == last_idx_r;
  assign start_data   = start && start_type == CELL_DATA;
  assign start_ctrl   = start && start_type == CELL_CTRL;

  // A cell that finds its staging full breaks the credit rule and is not staged
  assign start_staged = (start_data && !data_full) || (start_ctrl && !ctrl_full);

  pk_crc32_step u_crc (
    .i_crc  (start ? CRC_INIT : crc_r),
    .i_data (word_r),
    .i_bytes(last ? LAST_BYTES : FULL_BYTES),
    .o_crc  (crc)
  );

  // Check stage, one cycle after the last word
  logic               check_r;
  logic        [ 7:0] check_type_r;
  logic        [31:0] check_crc_r;
  logic        [31:0] check_expect_r;
  logic               check_staged_r;
  // verilator lint_off UNUSEDSIGNAL
  // Only the count bytes of a frame are read, and synthesis drops the rest
  link_frame_t        check_frame_r;
  // verilator lint_on UNUSEDSIGNAL
  logic               good;
  logic               good_data;
  logic               good_ctrl;
  logic               frame_in;

  assign good      = check_r && ~check_crc_r == check_expect_r;
  assign good_data = good && check_staged_r && check_type_r == CELL_DATA;
  assign good_ctrl = good && check_staged_r && check_type_r == CELL_CTRL;
  assign frame_in  = good && check_type_r == CELL_LINK;

  // After a word that is no frame start, every following word is tried as a
  // start, and the malformed count moves once for the whole run
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !up_r) begin
      in_frame_r <= 1'b0;
      resync_r   <= 1'b0;
      check_r    <= 1'b0;
    end else begin
      check_r <= last && (start || body);
      if (start) begin
        in_frame_r <= !start_link;
        resync_r   <= 1'b0;
      end else if (body && last) begin
        in_frame_r <= 1'b0;
      end else if (bad_start) begin
        resync_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      type_r     <= start_type;
      word_idx_r <= WORD_IDX_W'(1);
      last_idx_r <= WORD_IDX_W'(start_words - 8'd1);
      staged_r   <= start_staged;
    end else if (body) begin
      word_idx_r <= word_idx_r + 1'b1;
    end
    if (start || body) begin
      crc_r <= crc;
    end
    if (last && (start || body)) begin
      check_type_r   <= start ? start_type : type_r;
      check_crc_r    <= crc;
      check_expect_r <= word_r[WORD_W-1-:32];
      check_staged_r <= body && staged_r;
      check_frame_r  <= word_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot allocation
  // ---------------------------------------------------------------------------

  // A slot is held from the check of its cell until the cell is read out.
  // The check of the cell ahead can fall in the cycle of the next start.
  logic [DATA_COUNT_W-1:0] data_used_r;
  logic [CTRL_COUNT_W-1:0] ctrl_used_r;

  assign data_full = data_used_r + DATA_COUNT_W'(good_data) >= DATA_COUNT_W'(FRX_DATA_CELLS);
  assign ctrl_full = ctrl_used_r + CTRL_COUNT_W'(good_ctrl) >= CTRL_COUNT_W'(FRX_CTRL_CELLS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !up_r) begin
      data_used_r <= '0;
      ctrl_used_r <= '0;
    end else begin
      data_used_r <= data_used_r + DATA_COUNT_W'(good_data) - DATA_COUNT_W'(i_data_pop && !o_restart);
      ctrl_used_r <= ctrl_used_r + CTRL_COUNT_W'(good_ctrl) - CTRL_COUNT_W'(i_ctrl_pop && !o_restart);
    end
  end

  // ---------------------------------------------------------------------------
  // Lane alignment delay line
  // ---------------------------------------------------------------------------

  // Word k of a cell goes to lane base + k of the staging, and this link may
  // write only lanes of class i_phase in a cycle. Each word is given its write
  // cycle on arrival. It follows the word ahead when that one still waits, and
  // otherwise leaves next cycle if it starts a cell, where it picks the base,
  // or at the next cycle of its lane class. No word waits more than DELAY
  // cycles, so the line shifts every cycle and needs no enables.
  typedef struct packed {
    logic               valid;
    logic               ctrl;
    logic               first;
    logic               last;
    logic [DELAY_W-1:0] delay;
  } line_tag_t;

  logic      [    DELAY:1][WORD_W-1:0] line_r;
  line_tag_t [    DELAY:1]             tag_r;
  logic      [DELAY_W-1:0]             ahead_r;
  logic      [DELAY_W-1:0]             delay;
  logic      [PHASE_W-1:0]             class_wait;
  logic                                line_push;
  logic      [    DELAY:1]             leave;
  logic                                out_ctrl;
  logic                                out_first;
  logic                                out_last;
  logic      [ WORD_W-1:0]             out_word;
  logic                                out_valid;
  logic      [ LANE_W-1:0]             base_r;
  logic      [ LANE_W-1:0]             next_idx_r;
  logic      [ LANE_W-1:0]             next_lane;
  logic                                good_held_r;
  logic                                cell_good;

  assign line_push  = (start && start_staged) || (body && staged_r);
  assign next_lane  = base_r + next_idx_r;
  assign class_wait = next_lane[PHASE_W-1:0] - i_phase;

  // ahead_r counts the cycles until the last word given a write cycle leaves,
  // one while it leaves in this cycle and zero once it has left
  always_comb begin
    if (ahead_r != '0) begin
      delay = ahead_r;
    end else if (start) begin
      delay = DELAY_W'(1);
    end else if (class_wait == '0) begin
      delay = DELAY_W'(DELAY);
    end else begin
      delay = DELAY_W'(class_wait);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !up_r) begin
      ahead_r <= '0;
      tag_r   <= '0;
    end else begin
      if (line_push) begin
        ahead_r <= delay;
      end else if (ahead_r != '0) begin
        ahead_r <= ahead_r - 1'b1;
      end
      tag_r[1] <= '{
        valid: line_push,
        ctrl: start ? start_ctrl : type_r == CELL_CTRL,
        first: start,
        last: last,
        delay: delay
      };
      for (int unsigned i = 2; i <= DELAY; i++) begin
        tag_r[i] <= tag_r[i-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    line_r[1] <= word_r;
    for (int unsigned i = 2; i <= DELAY; i++) begin
      line_r[i] <= line_r[i-1];
    end
  end

  // Write cycles are distinct, so at most one word leaves
  always_comb begin
    out_ctrl  = 1'b0;
    out_first = 1'b0;
    out_last  = 1'b0;
    out_word  = '0;
    for (int unsigned i = 1; i <= DELAY; i++) begin
      leave[i] = tag_r[i].valid && tag_r[i].delay == DELAY_W'(i);
      if (leave[i]) begin
        out_ctrl  = tag_r[i].ctrl;
        out_first = tag_r[i].first;
        out_last  = tag_r[i].last;
      end
      out_word |= line_r[i] & {WORD_W{leave[i]}};
    end
  end

  assign out_valid = leave != '0;

  always_ff @(posedge i_clk) begin
    if (out_valid) begin
      base_r     <= out_first ? LANE_W'(i_phase) : base_r;
      next_idx_r <= out_first ? LANE_W'(1) : next_idx_r + 1'b1;
    end
  end

  // The check of a staged cell falls in the first cycle its last word can
  // leave the buffer, and the next staged cell ends only after that word has
  // left, so one held verdict serves.
  always_ff @(posedge i_clk) begin
    if (check_r && check_staged_r) begin
      good_held_r <= good;
    end
  end

  assign cell_good  = (check_r && check_staged_r) ? good : good_held_r;

  assign o_wr_valid = out_valid;
  assign o_wr_ctrl  = out_ctrl;
  assign o_wr_lane  = out_first ? LANE_W'(i_phase) : next_lane;
  assign o_wr_first = out_first;
  assign o_wr_word  = out_word;
  assign o_commit   = out_valid && out_last && cell_good;

  // ---------------------------------------------------------------------------
  // Link credit counts
  // ---------------------------------------------------------------------------

  logic [LINK_CNT_W-1:0] data_received_r;
  logic [LINK_CNT_W-1:0] ctrl_received_r;
  logic [LINK_CNT_W-1:0] data_returned_r;
  logic [LINK_CNT_W-1:0] ctrl_returned_r;
  logic [LINK_CNT_W-1:0] peer_data_returned_r;
  logic [LINK_CNT_W-1:0] peer_ctrl_returned_r;
  logic [    LOST_W-1:0] lost_r;
  logic [LINK_CNT_W-1:0] data_gap;
  logic [LINK_CNT_W-1:0] ctrl_gap;
  logic [LINK_CNT_W-1:0] data_lost;
  logic [LINK_CNT_W-1:0] ctrl_lost;

  // A sent count ahead of the received count means cells were lost on the
  // wire. They are counted as received and freed at once.
  assign data_gap  = check_frame_r.data_sent - data_received_r;
  assign ctrl_gap  = check_frame_r.ctrl_sent - ctrl_received_r;
  assign data_lost = (frame_in && data_gap < GAP_LIMIT) ? data_gap : '0;
  assign ctrl_lost = (frame_in && ctrl_gap < GAP_LIMIT) ? ctrl_gap : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !up_r) begin
      data_received_r      <= '0;
      ctrl_received_r      <= '0;
      data_returned_r      <= '0;
      ctrl_returned_r      <= '0;
      peer_data_returned_r <= '0;
      peer_ctrl_returned_r <= '0;
      lost_r               <= '0;
    end else begin
      data_received_r <= data_received_r + LINK_CNT_W'(good_data) + data_lost;
      ctrl_received_r <= ctrl_received_r + LINK_CNT_W'(good_ctrl) + ctrl_lost;
      data_returned_r <= data_returned_r + LINK_CNT_W'(i_data_pop && !o_restart) + data_lost;
      ctrl_returned_r <= ctrl_returned_r + LINK_CNT_W'(i_ctrl_pop && !o_restart) + ctrl_lost;
      if (frame_in) begin
        peer_data_returned_r <= check_frame_r.data_returned;
        peer_ctrl_returned_r <= check_frame_r.ctrl_returned;
      end
      lost_r <= lost_r + LOST_W'(data_lost) + LOST_W'(ctrl_lost) - LOST_W'(lost_r != '0);
    end
  end

  assign o_credit.peer_data_returned = peer_data_returned_r;
  assign o_credit.peer_ctrl_returned = peer_ctrl_returned_r;
  assign o_credit.own_data_returned  = data_returned_r;
  assign o_credit.own_ctrl_returned  = ctrl_returned_r;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  logic received_r;
  logic crc_error_r;
  logic malformed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      received_r  <= 1'b0;
      crc_error_r <= 1'b0;
      malformed_r <= 1'b0;
    end else begin
      received_r  <= good_data || good_ctrl;
      crc_error_r <= check_r && !good;
      malformed_r <= (bad_start && !resync_r) || ((start_data || start_ctrl) && !start_staged);
    end
  end

  assign o_reach_load    = body && type_r == CELL_REACH && word_idx_r == REACH_WORD;
  assign o_reach         = word_r;
  assign o_reach_valid   = good && check_type_r == CELL_REACH;
  assign o_cell_received = received_r;
  assign o_crc_error     = crc_error_r;
  assign o_malformed     = malformed_r;
  assign o_lost_cell     = lost_r != '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_ctrl_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    body && type_r == CELL_CTRL |-> word_idx_r < WORD_IDX_W'(CTRL_CELL_WORDS))
  else $error("pk_frx_link: control cell longer than its format");

  a_data_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) data_used_r <= DATA_COUNT_W'(FRX_DATA_CELLS))
  else $error("pk_frx_link: data staging beyond its depth");

  a_ctrl_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctrl_used_r <= CTRL_COUNT_W'(FRX_CTRL_CELLS))
  else $error("pk_frx_link: control staging beyond its depth");

  a_one_leaves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !up_r) $onehot0(leave))
  else $error("pk_frx_link: two words given one write cycle");

  a_lane_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !up_r)
    out_valid && !out_first |-> next_lane[PHASE_W-1:0] == i_phase)
  else $error("pk_frx_link: word written outside its lane class");

  a_delay_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !up_r) line_push |-> delay != '0 && 32'(delay) <= DELAY)
  else $error("pk_frx_link: write cycle beyond the delay line");

  // One held verdict serves only while at most one last word waits
  logic [DELAY_W-1:0] lasts_waiting;

  always_comb begin
    lasts_waiting = '0;
    for (int unsigned i = 1; i <= DELAY; i++) begin
      lasts_waiting += DELAY_W'(tag_r[i].valid && tag_r[i].last && tag_r[i].delay >= DELAY_W'(i));
    end
  end

  a_one_last_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !up_r) lasts_waiting <= 1)
  else $error("pk_frx_link: two cells end in the delay line");

  a_lost_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lost_r < {2'b10, LINK_CNT_W'(0)})
  else $error("pk_frx_link: lost-cell backlog overflow");
`endif

endmodule
