// =============================================================================
// pk_frx_link.sv : one fabric link receiver with staging
// =============================================================================

module pk_frx_link
  import pk_pkg::*;
#(
  localparam int unsigned DATA_COUNT_W = $clog2(FRX_DATA_CELLS + 1),
  localparam int unsigned CTRL_COUNT_W = $clog2(FRX_CTRL_CELLS + 1)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Word interface from the PCS
  input logic              i_link_up,
  input logic [WORD_W-1:0] i_rx_data,
  input logic              i_rx_valid,

  // Staged data cells
  output logic [DATA_COUNT_W-1:0] o_data_count,
  input  logic                    i_data_pop,
  output logic [      CELL_W-1:0] o_data_rd,

  // Staged control cells
  output logic [CTRL_COUNT_W-1:0] o_ctrl_count,
  input  logic                    i_ctrl_pop,
  output logic [ CTRL_CELL_W-1:0] o_ctrl_rd,

  // Reachability announcement of the fabric element
  output logic                   o_reach_valid,
  output logic [MAX_DEVICES-1:0] o_reach,

  output link_credit_t o_credit,

  output logic o_cell_received,
  output logic o_crc_error,
  output logic o_malformed,
  output logic o_lost_cell
);

  localparam int unsigned           DATA_SLOT_W = $clog2(FRX_DATA_CELLS);
  localparam int unsigned           CTRL_SLOT_W = $clog2(FRX_CTRL_CELLS);
  localparam int unsigned           WORD_IDX_W  = $clog2(CELL_MAX_WORDS);
  localparam int unsigned           CTRL_LANE_W = $clog2(CTRL_CELL_WORDS);
  localparam int unsigned           LOST_W      = LINK_CNT_W + 2;
  localparam logic [31:0]           CRC_INIT    = 32'hFFFF_FFFF;
  localparam logic [4:0]            FULL_BYTES  = 5'(WORD_BYTES);
  localparam logic [4:0]            LAST_BYTES  = 5'(WORD_BYTES - CRC_BYTES);
  localparam logic [LINK_CNT_W-1:0] GAP_LIMIT   = LINK_CNT_W'(1 << (LINK_CNT_W - 1));
  localparam logic [WORD_IDX_W-1:0] REACH_WORD  = WORD_IDX_W'(1);

  // ---------------------------------------------------------------------------
  // Link status
  // ---------------------------------------------------------------------------

  logic up_r;
  logic restart;
  logic word_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_r <= 1'b0;
    end else begin
      up_r <= i_link_up;
    end
  end

  assign restart    = i_link_up && !up_r;
  assign word_valid = i_rx_valid && i_link_up;

  // ---------------------------------------------------------------------------
  // Frame start
  // ---------------------------------------------------------------------------

  logic [7:0] start_type;
  logic [7:0] start_words;
  logic       words_ok;
  logic       start_ok;
  logic       start_link;

  assign start_type = i_rx_data[7:0];
  assign start_words = i_rx_data[15:8];
  assign words_ok = start_words >= 8'(CELL_MIN_WORDS) && start_words <= 8'(CELL_MAX_WORDS);
  assign start_link = start_type == CELL_LINK && start_words == 8'd1;
  assign start_ok    = start_link
                    || (start_type == CELL_DATA && words_ok)
                    || (start_type == CELL_CTRL && start_words == 8'(CTRL_CELL_WORDS))
                    || (start_type == CELL_REACH && start_words == 8'(CELL_MIN_WORDS));

  // ---------------------------------------------------------------------------
  // Frame body and CRC
  // ---------------------------------------------------------------------------

  logic                   in_frame_r;
  logic [            7:0] type_r;
  logic [ WORD_IDX_W-1:0] word_r;
  logic [ WORD_IDX_W-1:0] last_word_r;
  logic [           31:0] crc_r;
  logic                   overflow_r;
  logic [DATA_SLOT_W-1:0] data_slot_r;
  logic [CTRL_SLOT_W-1:0] ctrl_slot_r;
  logic                   resync_r;
  logic [MAX_DEVICES-1:0] reach_r;

  logic                   start;
  logic                   body;
  logic                   last;
  logic [           31:0] crc;
  logic                   bad_start;

  assign start     = word_valid && !in_frame_r && start_ok;
  assign body      = word_valid && in_frame_r;
  assign bad_start = word_valid && !in_frame_r && !start_ok;
  assign last      = start ? start_link : word_r == last_word_r;

  pk_crc32_step u_crc (
    .i_crc  (start ? CRC_INIT : crc_r),
    .i_data (i_rx_data),
    .i_bytes(last ? LAST_BYTES : FULL_BYTES),
    .o_crc  (crc)
  );

  // Check stage, one cycle after the last word
  logic               check_r;
  logic        [ 7:0] check_type_r;
  logic        [31:0] check_crc_r;
  logic        [31:0] check_expect_r;
  logic               check_overflow_r;
  // verilator lint_off UNUSEDSIGNAL
  // Only the count bytes of a frame are read, and synthesis drops the rest
  link_frame_t        check_frame_r;
  // verilator lint_on UNUSEDSIGNAL
  logic               good;
  logic               commit_data;
  logic               commit_ctrl;
  logic               frame_in;

  assign good        = check_r && ~check_crc_r == check_expect_r;
  assign commit_data = good && check_type_r == CELL_DATA && !check_overflow_r;
  assign commit_ctrl = good && check_type_r == CELL_CTRL && !check_overflow_r;
  assign frame_in    = good && check_type_r == CELL_LINK;

  // ---------------------------------------------------------------------------
  // Staging
  // ---------------------------------------------------------------------------

  logic [    DATA_SLOT_W-1:0] data_tail;
  logic [    CTRL_SLOT_W-1:0] ctrl_tail;
  logic [    DATA_SLOT_W-1:0] data_slot;
  logic [    CTRL_SLOT_W-1:0] ctrl_slot;
  logic                       data_full;
  logic                       ctrl_full;
  logic                       start_data;
  logic                       start_ctrl;
  logic [ CELL_MAX_WORDS-1:0] data_wr_en;
  logic [CTRL_CELL_WORDS-1:0] ctrl_wr_en;

  // The tail moves on when the cell ahead commits in this cycle
  assign data_slot  = data_tail + DATA_SLOT_W'(commit_data);
  assign ctrl_slot  = ctrl_tail + CTRL_SLOT_W'(commit_ctrl);
  assign data_full  = o_data_count + DATA_COUNT_W'(commit_data) >= DATA_COUNT_W'(FRX_DATA_CELLS);
  assign ctrl_full  = o_ctrl_count + CTRL_COUNT_W'(commit_ctrl) >= CTRL_COUNT_W'(FRX_CTRL_CELLS);
  assign start_data = start && start_type == CELL_DATA;
  assign start_ctrl = start && start_type == CELL_CTRL;

  always_comb begin
    data_wr_en = '0;
    ctrl_wr_en = '0;
    if (start_data && !data_full) begin
      data_wr_en[0] = 1'b1;
    end
    if (start_ctrl && !ctrl_full) begin
      ctrl_wr_en[0] = 1'b1;
    end
    if (body && !overflow_r && type_r == CELL_DATA) begin
      data_wr_en[word_r] = 1'b1;
    end
    if (body && !overflow_r && type_r == CELL_CTRL) begin
      ctrl_wr_en[word_r[CTRL_LANE_W-1:0]] = 1'b1;
    end
  end

  pk_frx_stage #(
    .LANES(CELL_MAX_WORDS),
    .DEPTH(FRX_DATA_CELLS)
  ) u_data_stage (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_clear  (restart),
    .i_wr_en  (data_wr_en),
    .i_wr_slot(start ? data_slot : data_slot_r),
    .i_wr_data({CELL_MAX_WORDS{i_rx_data}}),
    .i_commit (commit_data),
    .i_pop    (i_data_pop),
    .o_rd_data(o_data_rd),
    .o_tail   (data_tail),
    .o_count  (o_data_count)
  );

  pk_frx_stage #(
    .LANES(CTRL_CELL_WORDS),
    .DEPTH(FRX_CTRL_CELLS)
  ) u_ctrl_stage (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_clear  (restart),
    .i_wr_en  (ctrl_wr_en),
    .i_wr_slot(start ? ctrl_slot : ctrl_slot_r),
    .i_wr_data({CTRL_CELL_WORDS{i_rx_data}}),
    .i_commit (commit_ctrl),
    .i_pop    (i_ctrl_pop),
    .o_rd_data(o_ctrl_rd),
    .o_tail   (ctrl_tail),
    .o_count  (o_ctrl_count)
  );

  // ---------------------------------------------------------------------------
  // Parser state
  // ---------------------------------------------------------------------------

  // After a word that is no frame start, every following word is tried as a
  // start, and the malformed count moves once for the whole run
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_up) begin
      in_frame_r <= 1'b0;
      resync_r   <= 1'b0;
      check_r    <= 1'b0;
    end else begin
      check_r <= word_valid && last && (start || body);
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
      type_r      <= start_type;
      word_r      <= WORD_IDX_W'(1);
      last_word_r <= WORD_IDX_W'(start_words - 8'd1);
      overflow_r  <= (start_data && data_full) || (start_ctrl && ctrl_full);
      data_slot_r <= data_slot;
      ctrl_slot_r <= ctrl_slot;
    end else if (body) begin
      word_r <= word_r + 1'b1;
    end
    if (start || body) begin
      crc_r <= crc;
    end
    if (body && type_r == CELL_REACH && word_r == REACH_WORD) begin
      reach_r <= i_rx_data;
    end
    if (word_valid && last && (start || body)) begin
      check_type_r     <= start ? start_type : type_r;
      check_crc_r      <= crc;
      check_expect_r   <= i_rx_data[WORD_W-1-:32];
      check_overflow_r <= body && overflow_r;
      check_frame_r    <= i_rx_data;
    end
  end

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
    if (!i_rst_n || !i_link_up) begin
      data_received_r      <= '0;
      ctrl_received_r      <= '0;
      data_returned_r      <= '0;
      ctrl_returned_r      <= '0;
      peer_data_returned_r <= '0;
      peer_ctrl_returned_r <= '0;
      lost_r               <= '0;
    end else begin
      data_received_r <= data_received_r + LINK_CNT_W'(commit_data) + data_lost;
      ctrl_received_r <= ctrl_received_r + LINK_CNT_W'(commit_ctrl) + ctrl_lost;
      data_returned_r <= data_returned_r + LINK_CNT_W'(i_data_pop && !restart) + data_lost;
      ctrl_returned_r <= ctrl_returned_r + LINK_CNT_W'(i_ctrl_pop && !restart) + ctrl_lost;
      if (frame_in) begin
        peer_data_returned_r <= check_frame_r.data_returned;
        peer_ctrl_returned_r <= check_frame_r.ctrl_returned;
      end
      lost_r <= lost_r + LOST_W'(data_lost) + LOST_W'(ctrl_lost) - LOST_W'(lost_r != '0);
    end
  end

  assign o_credit.peer_data_returned = peer_data_returned_r;
  assign o_credit.peer_ctrl_returned = peer_ctrl_returned_r;
  assign o_credit.own_data_returned = data_returned_r;
  assign o_credit.own_ctrl_returned = ctrl_returned_r;

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign o_reach_valid = good && check_type_r == CELL_REACH;
  assign o_reach = reach_r;

  assign o_cell_received = commit_data || commit_ctrl;
  assign o_crc_error = check_r && !good;
  assign o_malformed = (bad_start && !resync_r) || (start && ((start_data && data_full) || (start_ctrl && ctrl_full)));
  assign o_lost_cell = lost_r != '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_ctrl_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    body && type_r == CELL_CTRL |-> word_r < WORD_IDX_W'(CTRL_CELL_WORDS))
  else $error("pk_frx_link: control cell longer than its format");

  a_data_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_data_count <= DATA_COUNT_W'(FRX_DATA_CELLS))
  else $error("pk_frx_link: data staging beyond its depth");

  a_lost_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lost_r < {2'b10, LINK_CNT_W'(0)})
  else $error("pk_frx_link: lost-cell backlog overflow");
`endif

endmodule
