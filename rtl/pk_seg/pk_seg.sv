// =============================================================================
// pk_seg.sv : packet to cell packing with context sequence numbers
// =============================================================================

module pk_seg
  import pk_pkg::*;
#(
  parameter  build_t      BUILD   = BUILD_DEFAULT,
  localparam int unsigned DEVICES = BUILD.devices
) (
  input logic      i_clk,
  input logic      i_rst_n,
  // verilator lint_off UNUSEDSIGNAL
  // Only the device id is read from the configuration
  input regs_cfg_t i_cfg,
  // verilator lint_on UNUSEDSIGNAL

  // Packet beats from pk_buf
  input  logic      i_beat_valid,
  output logic      o_beat_ready,
  input  seg_beat_t i_beat,

  // Cells to pk_ftx
  output logic              o_cell_valid,
  input  logic              i_cell_ready,
  output cell_t             o_cell,
  output logic [POOL_W-1:0] o_cell_pool,

  // Pool units that a packet's cells did not use, back to pk_buf
  output logic      o_pool_ret_valid,
  output pool_ret_t o_pool_ret,

  // Peer state from pk_ctl
  input logic [DEVICES-1:0][EPOCH_W-1:0] i_tx_epoch,
  input logic                            i_peer_reset_valid,
  // verilator lint_off UNUSEDSIGNAL
  // Device ids above the build's device count never occur
  input logic [  DEV_W-1:0]              i_peer_reset_dev,
  // verilator lint_on UNUSEDSIGNAL
  input logic                            i_peer_reset_restart,

  output seg_stats_t o_stats
);

  // ---------------------------------------------------------------------------
  // Sizes and local types
  // ---------------------------------------------------------------------------

  localparam int unsigned DEV_IDX_W   = $clog2(DEVICES);
  localparam int unsigned CONTEXTS    = DEVICES * CLASSES;
  localparam int unsigned CTX_IDX_W   = DEV_IDX_W + TC_W;
  localparam int unsigned CHUNK_BYTES = BEAT_BYTES + PKT_HDR_BYTES;
  localparam int unsigned CHUNK_W     = 8 * CHUNK_BYTES;
  localparam int unsigned CHUNK_CNT_W = $clog2(CHUNK_BYTES + 1);
  localparam int unsigned FILL_W      = $clog2(CELL_MAX_PAYLOAD);
  localparam int unsigned SUM_W       = FILL_W + 1;
  localparam int unsigned WORD_SHIFT  = $clog2(WORD_BYTES);

  typedef struct packed {
    logic [SEQ_W-1:0]       seq;
    logic [PKT_INDEX_W-1:0] index;
  } ctx_state_t;

  localparam int unsigned STATE_W = $bits(ctx_state_t);

  typedef struct packed {
    logic                 valid;
    logic [CTX_IDX_W-1:0] ctx;
    ctx_state_t           state;
  } ctx_write_t;

  // verilator lint_off UNUSEDSIGNAL
  // Device ids above the build's device count never occur
  function automatic logic [CTX_IDX_W-1:0] context_of(logic [DEV_W-1:0] dev, logic [TC_W-1:0] tc);
    return {dev[DEV_IDX_W-1:0], tc};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [7:0] cell_words(logic [FILL_W-1:0] payload);
    logic [SUM_W:0] bytes;
    logic [    7:0] words;
    bytes = (SUM_W + 1)'(payload) + (SUM_W + 1)'(CELL_HDR_BYTES + CRC_BYTES + WORD_BYTES - 1);
    words = 8'(bytes >> WORD_SHIFT);
    return (words < 8'(CELL_MIN_WORDS)) ? 8'(CELL_MIN_WORDS) : words;
  endfunction

  // ---------------------------------------------------------------------------
  // Pipeline control
  // ---------------------------------------------------------------------------

  logic       cell_valid;
  logic       advance;

  logic       s0_valid_r;
  seg_beat_t  s0_beat_r;
  ctx_state_t s0_state_r;
  logic       s0_state_ok_r;

  logic       p1_valid_r;
  seg_beat_t  p1_beat_r;
  ctx_state_t p1_state_r;
  logic       p1_state_ok_r;

  logic       close_pending_r;
  cell_hdr_t  close_hdr_r;
  logic       abandon_pending_r;

  logic       s0_stale_r;
  logic       p1_stale_r;

  logic       p1_take;
  logic       p1_commit;
  logic       p1_drop;
  logic       p1_free;
  logic       s0_to_p1;
  logic       s0_free;
  logic       beat_take;
  logic       s0_enter;
  seg_beat_t  s0_in;

  logic       in_ready_r;
  logic       skid_valid_r;
  logic       skid_valid_nxt;
  seg_beat_t  skid_beat_r;

  assign advance        = !cell_valid || i_cell_ready;
  assign p1_take        = advance && p1_valid_r && !close_pending_r && !abandon_pending_r;
  assign p1_commit      = p1_take && !p1_stale_r;
  assign p1_drop        = p1_take && p1_stale_r;
  assign p1_free        = !p1_valid_r || p1_take;
  assign s0_to_p1       = advance && s0_valid_r && p1_free;
  assign s0_free        = !s0_valid_r || s0_to_p1;

  // Input skid. The ready output is a flop, so a beat that arrives while
  // the pipeline holds waits in the skid register.
  assign beat_take      = i_beat_valid && in_ready_r;
  assign s0_enter       = s0_free && (skid_valid_r || beat_take);
  assign s0_in          = skid_valid_r ? skid_beat_r : i_beat;
  assign skid_valid_nxt = (skid_valid_r || beat_take) && !s0_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skid_valid_r <= 1'b0;
      in_ready_r   <= 1'b0;
    end else begin
      skid_valid_r <= skid_valid_nxt;
      in_ready_r   <= !skid_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_take && !s0_free) begin
      skid_beat_r <= i_beat;
    end
  end

  assign o_beat_ready = in_ready_r;

  // ---------------------------------------------------------------------------
  // Peer generations and epochs
  // ---------------------------------------------------------------------------

  // The generation of each device counts its resets as pk_voq and pk_buf
  // do, so a beat whose tag differs was dequeued before the last reset of
  // its device. The epochs are taken one cycle late, together with the
  // generations: a beat committed in the cycle of the reset still belongs
  // to the old session, and gets its old epoch and context numbers.
  logic                              peer_reset;
  logic [DEVICES-1:0][VOQ_GEN_W-1:0] gen_r;
  logic [DEVICES-1:0][  EPOCH_W-1:0] tx_epoch_r;

  assign peer_reset = i_peer_reset_valid && ({1'b0, i_peer_reset_dev} < (DEV_W + 1)'(DEVICES));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_r      <= '0;
      tx_epoch_r <= '0;
    end else begin
      tx_epoch_r <= i_tx_epoch;
      if (peer_reset) begin
        gen_r[i_peer_reset_dev[DEV_IDX_W-1:0]] <= gen_r[i_peer_reset_dev[DEV_IDX_W-1:0]] + 1'b1;
      end
    end
  end

  function automatic logic reset_hits(logic [DEV_IDX_W-1:0] dev);
    return peer_reset && (dev == i_peer_reset_dev[DEV_IDX_W-1:0]);
  endfunction

  // ---------------------------------------------------------------------------
  // Context state table
  // ---------------------------------------------------------------------------

  logic                       state_wr_en;
  logic       [CTX_IDX_W-1:0] state_wr_ctx;
  ctx_state_t                 state_wr_data;
  ctx_state_t                 state_rd_data;
  logic       [          1:0] rd_pending_r;
  logic                       s0_moved_r;
  logic                       rd_to_s0;
  logic                       rd_to_p1;

  pk_ram_1r1w #(
    .WIDTH       (STATE_W),
    .DEPTH       (CONTEXTS),
    .FORCE_MACROS(1'b1)
  ) u_state_ram (
    .i_clk    (i_clk),
    .i_wr_en  (state_wr_en),
    .i_wr_addr(state_wr_ctx),
    .i_wr_data(state_wr_data),
    .i_rd_en  (s0_enter),
    .i_rd_addr(context_of(s0_in.dst_dev, s0_in.tc)),
    .o_rd_data(state_rd_data)
  );

  // A read returns two cycles after the beat entered S0. By then the beat has
  // either stayed in S0 or moved on to P1, so the data lands where it is.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pending_r <= '0;
      s0_moved_r   <= 1'b0;
    end else begin
      rd_pending_r <= {rd_pending_r[0], s0_enter};
      s0_moved_r   <= s0_to_p1;
    end
  end

  assign rd_to_s0 = rd_pending_r[1] && !s0_moved_r;
  assign rd_to_p1 = rd_pending_r[1] && s0_moved_r;

  // ---------------------------------------------------------------------------
  // Input and lookahead registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r    <= 1'b0;
      s0_state_ok_r <= 1'b0;
      p1_valid_r    <= 1'b0;
      p1_state_ok_r <= 1'b0;
    end else begin
      if (s0_enter) begin
        s0_valid_r    <= 1'b1;
        s0_state_ok_r <= 1'b0;
      end else if (s0_to_p1) begin
        s0_valid_r <= 1'b0;
      end else if (rd_to_s0) begin
        s0_state_ok_r <= 1'b1;
      end

      if (s0_to_p1) begin
        p1_valid_r    <= 1'b1;
        p1_state_ok_r <= s0_state_ok_r || rd_to_s0;
      end else if (p1_take) begin
        p1_valid_r <= 1'b0;
      end else if (rd_to_p1) begin
        p1_state_ok_r <= 1'b1;
      end
    end
  end

  // Stale beats: the tag is compared as the beat enters S0, and a reset of
  // its device while it waits marks it. A stale beat is dropped from P1
  // without being packed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_stale_r <= 1'b0;
      p1_stale_r <= 1'b0;
    end else begin
      if (s0_enter) begin
        s0_stale_r <= (s0_in.gen != gen_r[s0_in.dst_dev[DEV_IDX_W-1:0]])
                      || reset_hits(s0_in.dst_dev[DEV_IDX_W-1:0]);
      end else if (reset_hits(s0_beat_r.dst_dev[DEV_IDX_W-1:0])) begin
        s0_stale_r <= 1'b1;
      end

      if (s0_to_p1) begin
        p1_stale_r <= s0_stale_r || reset_hits(s0_beat_r.dst_dev[DEV_IDX_W-1:0]);
      end else if (reset_hits(p1_beat_r.dst_dev[DEV_IDX_W-1:0])) begin
        p1_stale_r <= 1'b1;
      end
    end
  end

  // Bytes beyond the beat's count are cleared on the way to P1, so that the
  // chunk needs no mask after its rotation
  seg_beat_t s0_masked;

  always_comb begin
    s0_masked = s0_beat_r;
    for (int unsigned b = 0; b < BEAT_BYTES; b++) begin
      if (BEAT_CNT_W'(b) >= s0_beat_r.bytes) begin
        s0_masked.data[8*b+:8] = 8'h00;
      end
    end
  end

  // The chunk's byte count and the fill at which it completes the cell are
  // formed in S0, so that P1 compares registers instead of adding first
  logic [CHUNK_CNT_W-1:0] s0_chunk_bytes;
  logic [CHUNK_CNT_W-1:0] p1_chunk_bytes_r;
  logic [     FILL_W-1:0] p1_full_fill_r;

  assign s0_chunk_bytes = s0_beat_r.bytes + (s0_beat_r.sop ? CHUNK_CNT_W'(PKT_HDR_BYTES) : '0);

  always_ff @(posedge i_clk) begin
    if (s0_enter) begin
      s0_beat_r <= s0_in;
    end
    if (rd_to_s0) begin
      s0_state_r <= state_rd_data;
    end
    if (s0_to_p1) begin
      p1_beat_r        <= s0_masked;
      p1_chunk_bytes_r <= s0_chunk_bytes;
      p1_full_fill_r   <= FILL_W'(SUM_W'(CELL_MAX_PAYLOAD) - SUM_W'(s0_chunk_bytes));
      p1_state_r       <= rd_to_s0 ? state_rd_data : s0_state_r;
    end else if (rd_to_p1) begin
      p1_state_r <= state_rd_data;
    end
  end

  // ---------------------------------------------------------------------------
  // P1: context state with forwarding
  // ---------------------------------------------------------------------------

  logic       [ CONTEXTS-1:0] ctx_known_r;
  logic       [ CONTEXTS-1:0] ctx_index_known_r;
  logic                       p1_known_r;
  logic                       p1_index_known_r;
  ctx_write_t                 recent_r    [2];
  logic       [CTX_IDX_W-1:0] s0_ctx;
  logic       [CTX_IDX_W-1:0] p1_ctx;
  ctx_state_t                 p1_stored;
  ctx_state_t                 p1_state;

  assign s0_ctx    = context_of(s0_beat_r.dst_dev, s0_beat_r.tc);
  assign p1_ctx    = context_of(p1_beat_r.dst_dev, p1_beat_r.tc);
  assign p1_stored = rd_to_p1 ? state_rd_data : p1_state_r;

  function automatic logic clears_known(logic [DEV_IDX_W-1:0] dev);
    return i_peer_reset_valid && (dev == i_peer_reset_dev[DEV_IDX_W-1:0]);
  endfunction

  function automatic logic clears_index(logic [DEV_IDX_W-1:0] dev);
    return clears_known(dev) && i_peer_reset_restart;
  endfunction

  // The known flags of the beat's context are looked up as the beat leaves
  // S0 and then follow the flags, which keeps their wide select out of P1.
  // Every peer reset clears the sequence flag, and only a restart the index
  // flag, so the packet index runs on across a continued session.
  always_ff @(posedge i_clk) begin
    if (s0_to_p1) begin
      p1_known_r       <= (ctx_known_r[s0_ctx] || (p1_commit && p1_ctx == s0_ctx))
                          && !clears_known(s0_beat_r.dst_dev[DEV_IDX_W-1:0]);
      p1_index_known_r <= (ctx_index_known_r[s0_ctx] || (p1_commit && p1_ctx == s0_ctx))
                          && !clears_index(s0_beat_r.dst_dev[DEV_IDX_W-1:0]);
    end else begin
      if (clears_known(p1_beat_r.dst_dev[DEV_IDX_W-1:0])) begin
        p1_known_r <= 1'b0;
      end
      if (clears_index(p1_beat_r.dst_dev[DEV_IDX_W-1:0])) begin
        p1_index_known_r <= 1'b0;
      end
    end
  end

  // The two most recent writes are newer than any read still in flight
  always_comb begin
    p1_state.seq   = p1_known_r ? p1_stored.seq : '0;
    p1_state.index = p1_index_known_r ? p1_stored.index : '0;
    if (recent_r[1].valid && recent_r[1].ctx == p1_ctx) begin
      p1_state = recent_r[1].state;
    end
    if (recent_r[0].valid && recent_r[0].ctx == p1_ctx) begin
      p1_state = recent_r[0].state;
    end
  end

  // ---------------------------------------------------------------------------
  // P1: byte accounting and cell headers
  // ---------------------------------------------------------------------------

  logic      [     FILL_W-1:0] fill_r;
  logic                        open_has_first_r;
  logic      [     FILL_W-1:0] open_first_r;
  logic      [PKT_INDEX_W-1:0] open_first_index_r;
  logic      [  CTX_IDX_W-1:0] open_ctx_r;

  pkt_hdr_t                    pkt_hdr;
  logic                        full;
  logic                        exact;
  logic                        over;
  logic      [     FILL_W-1:0] remain;
  logic                        next_same;
  logic                        close;
  logic                        close_cell;
  logic                        has_first;
  logic      [     FILL_W-1:0] first;
  logic      [PKT_INDEX_W-1:0] first_index;
  logic      [PKT_INDEX_W-1:0] index_next;
  logic      [      SEQ_W-1:0] seq_one;
  logic      [      SEQ_W-1:0] seq_two;
  logic      [      SEQ_W-1:0] seq_next;
  logic      [    EPOCH_W-1:0] epoch;
  cell_hdr_t                   full_hdr;
  cell_hdr_t                   close_hdr;

  always_comb begin
    pkt_hdr             = '0;
    pkt_hdr.length      = p1_beat_r.length;
    pkt_hdr.egr_port    = p1_beat_r.dst_port;
    pkt_hdr.src_sysport = {i_cfg.dev_id, p1_beat_r.src_port};
    pkt_hdr.flags       = p1_beat_r.mc ? PKT_FLAG_MC : 8'h00;
  end

  // A chunk holds at least one byte, so nothing is left over exactly when
  // the chunk fills the cell to the last byte
  assign full        = fill_r >= p1_full_fill_r;
  assign exact       = fill_r == p1_full_fill_r;
  assign over        = fill_r > p1_full_fill_r;
  assign remain      = full ? fill_r - p1_full_fill_r : FILL_W'(SUM_W'(fill_r) + SUM_W'(p1_chunk_bytes_r));
  assign next_same   = s0_valid_r && s0_ctx == p1_ctx && s0_beat_r.pool == p1_beat_r.pool;
  assign close       = p1_beat_r.burst_end && !next_same;
  assign close_cell  = close && !exact;
  assign epoch       = tx_epoch_r[p1_beat_r.dst_dev[DEV_IDX_W-1:0]];

  // A header always starts in the open cell, because the fill is below a
  // full payload when a chunk is placed
  assign has_first   = open_has_first_r || p1_beat_r.sop;
  assign first       = open_has_first_r ? open_first_r : fill_r;
  assign first_index = open_has_first_r ? open_first_index_r : p1_state.index;
  assign index_next  = p1_state.index + PKT_INDEX_W'(p1_beat_r.sop);

  // Sequence after the cells of this beat, none, one or two
  assign seq_one     = p1_state.seq + SEQ_W'(1'b1);
  assign seq_two     = p1_state.seq + SEQ_W'(2'd2);
  assign seq_next    = (over && close) ? seq_two : (full || close_cell) ? seq_one : p1_state.seq;

  always_comb begin
    full_hdr                = '0;
    full_hdr.cell_type      = CELL_DATA;
    full_hdr.words          = 8'(CELL_MAX_WORDS);
    full_hdr.src_dev        = i_cfg.dev_id;
    full_hdr.dst_dev        = p1_beat_r.dst_dev;
    full_hdr.tc             = p1_beat_r.tc;
    full_hdr.seq            = p1_state.seq;
    full_hdr.epoch          = epoch;
    full_hdr.first_offset   = has_first ? first : NO_FIRST_HEADER;
    full_hdr.pkt_index      = has_first ? first_index : index_next;
    full_hdr.flags          = (close && !close_cell) ? CELL_FLAG_BURST_END : 8'h00;
    full_hdr.payload_bytes  = 8'(CELL_MAX_PAYLOAD);

    // The cell closed by a burst end holds the remainder
    close_hdr               = full_hdr;
    close_hdr.words         = cell_words(remain);
    close_hdr.seq           = full ? seq_one : p1_state.seq;
    close_hdr.flags         = CELL_FLAG_BURST_END;
    close_hdr.payload_bytes = remain;
    if (full) begin
      close_hdr.first_offset = NO_FIRST_HEADER;
      close_hdr.pkt_index    = index_next;
    end
  end

  // Recent writes of a reset device keep their index with the sequence
  // cleared, and a restart drops them
  ctx_write_t recent_nxt[2];

  always_comb begin
    recent_nxt = recent_r;
    if (p1_commit) begin
      recent_nxt[0] = '{valid: 1'b1, ctx: p1_ctx, state: '{seq: seq_next, index: index_next}};
      recent_nxt[1] = recent_r[0];
    end
    if (i_peer_reset_valid) begin
      for (int k = 0; k < 2; k++) begin
        if (recent_nxt[k].ctx[CTX_IDX_W-1:TC_W] == i_peer_reset_dev[DEV_IDX_W-1:0]) begin
          recent_nxt[k].state.seq = '0;
          if (i_peer_reset_restart) begin
            recent_nxt[k].valid = 1'b0;
          end
        end
      end
    end
  end

  // A reset of the device whose cell is open leaves old-session bytes in
  // it. The cell is emptied without being sent, because closing it now
  // would give it the new session's epoch and numbers.
  logic                    abandon;
  logic                    abandon_new;
  logic [  CTX_IDX_W-1:0]  open_ctx_nxt;
  logic [     FILL_W-1:0]  fill_nxt;

  assign abandon = advance && abandon_pending_r;

  always_comb begin
    open_ctx_nxt = open_ctx_r;
    fill_nxt     = fill_r;
    if (p1_commit) begin
      open_ctx_nxt = p1_ctx;
      fill_nxt     = close ? '0 : remain;
    end else if (abandon) begin
      fill_nxt = '0;
    end
    abandon_new = reset_hits(open_ctx_nxt[CTX_IDX_W-1:TC_W]) && (fill_nxt != '0);
  end

  // Open cell
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r             <= '0;
      open_has_first_r   <= 1'b0;
      open_first_r       <= '0;
      open_first_index_r <= '0;
      open_ctx_r         <= '0;
      close_pending_r    <= 1'b0;
      abandon_pending_r  <= 1'b0;
      recent_r[0]        <= '0;
      recent_r[1]        <= '0;
    end else begin
      recent_r          <= recent_nxt;
      open_ctx_r        <= open_ctx_nxt;
      fill_r            <= fill_nxt;
      abandon_pending_r <= (abandon_pending_r && !advance) || abandon_new;
      if (advance && close_pending_r) begin
        close_pending_r <= 1'b0;
      end
      if (abandon) begin
        open_has_first_r <= 1'b0;
      end
      if (p1_commit) begin
        close_pending_r <= full && close_cell;
        if (full || close) begin
          open_has_first_r <= 1'b0;
        end else if (p1_beat_r.sop && !open_has_first_r) begin
          open_has_first_r   <= 1'b1;
          open_first_r       <= fill_r;
          open_first_index_r <= p1_state.index;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pool units
  // ---------------------------------------------------------------------------

  // pk_buf reserved the cells of each packet in its pool before the pop.
  // The units not yet spent on a cell are held for the open stream, and
  // each packet end, packed or dropped, returns all of them but the one of
  // a cell that stays open. Emptying an open cell returns its unit too.
  localparam int unsigned HELD_W = PKT_CELLS_W + 1;

  logic      [HELD_W-1:0] held_r;
  logic      [HELD_W-1:0] held_in;
  logic      [HELD_W-1:0] held_used;
  logic      [HELD_W-1:0] held_open;
  logic      [HELD_W-1:0] held_left;
  logic      [HELD_W-1:0] held_nxt;
  logic                   fill_open;
  logic      [POOL_W-1:0] stream_pool_r;
  logic                   ret_valid_r;
  pool_ret_t              ret_r;
  pool_ret_t              ret_nxt;
  logic                   ret_due;

  // The units are counted as if P1 takes its beat, from registers and
  // compares of registers, and the take selects last, so that i_cell_ready
  // meets the return only in its final select
  assign fill_open = fill_r != '0;
  assign held_in   = held_r + (p1_beat_r.sop ? HELD_W'(p1_beat_r.cells) : '0);

  // Units of the cells the beat emits and, at a packet end, of the cell
  // left open. A packed packet end emits or keeps at least one cell.
  always_comb begin
    if (p1_stale_r) begin
      held_used = HELD_W'(p1_beat_r.eop && fill_open);
      held_open = HELD_W'(fill_open);
    end else begin
      held_used = p1_beat_r.eop ? HELD_W'(over ? 2'd2 : 2'd1) : HELD_W'(full);
      held_open = HELD_W'(!close && !exact);
    end
  end

  assign held_left = held_in - held_used;

  always_comb begin
    held_nxt     = held_r;
    ret_due      = 1'b0;
    ret_nxt      = '0;
    ret_nxt.pool = p1_beat_r.pool;
    if (p1_take) begin
      held_nxt      = p1_beat_r.eop ? held_open : held_left;
      ret_due       = p1_beat_r.eop && held_in != held_used;
      ret_nxt.cells = held_left;
    end else if (abandon) begin
      held_nxt      = '0;
      ret_due       = held_r != '0;
      ret_nxt.pool  = stream_pool_r;
      ret_nxt.cells = held_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r        <= '0;
      stream_pool_r <= '0;
      ret_valid_r   <= 1'b0;
    end else begin
      held_r      <= held_nxt;
      ret_valid_r <= ret_due;
      if (p1_take && p1_beat_r.sop) begin
        stream_pool_r <= p1_beat_r.pool;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    ret_r <= ret_nxt;
  end

  assign o_pool_ret_valid = ret_valid_r;
  assign o_pool_ret       = ret_r;

  // Discarded packets: only a packet whose first beat is dropped counts
  // here, because it took no packet index. A packet whose header went into
  // a cell, sent or emptied, is counted by the receiver from the index.
  logic discarded;

  assign discarded = p1_drop && p1_beat_r.sop;

  always_ff @(posedge i_clk) begin
    if (p1_commit && full && close_cell) begin
      close_hdr_r <= close_hdr;
    end
  end

  // A peer reset wins over a write in the same cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_known_r       <= '0;
      ctx_index_known_r <= '0;
    end else begin
      if (p1_commit) begin
        ctx_known_r[p1_ctx]       <= 1'b1;
        ctx_index_known_r[p1_ctx] <= 1'b1;
      end
      if (i_peer_reset_valid) begin
        for (int unsigned c = 0; c < CLASSES; c++) begin
          ctx_known_r[{i_peer_reset_dev[DEV_IDX_W-1:0], TC_W'(c)}] <= 1'b0;
          if (i_peer_reset_restart) begin
            ctx_index_known_r[{i_peer_reset_dev[DEV_IDX_W-1:0], TC_W'(c)}] <= 1'b0;
          end
        end
      end
    end
  end

  assign state_wr_en   = p1_commit;
  assign state_wr_ctx  = p1_ctx;
  assign state_wr_data = '{seq: seq_next, index: index_next};

  // ---------------------------------------------------------------------------
  // P2: placement and cell output
  // ---------------------------------------------------------------------------

  logic                   job_valid;
  logic                   job_place;
  logic [    CHUNK_W-1:0] job_chunk;
  logic [     FILL_W-1:0] job_shift;
  logic                   job_emit;
  logic                   job_emit_full;
  logic                   job_clear;
  logic [     POOL_W-1:0] job_pool;
  cell_hdr_t              job_hdr;

  always_comb begin
    job_valid     = 1'b0;
    job_place     = 1'b0;
    job_emit      = 1'b0;
    job_emit_full = 1'b0;
    job_clear     = 1'b0;
    job_pool      = p1_beat_r.pool;
    job_hdr       = full ? full_hdr : close_hdr;
    if (close_pending_r) begin
      job_valid = 1'b1;
      job_emit  = 1'b1;
      job_pool  = stream_pool_r;
      job_hdr   = close_hdr_r;
    end else if (abandon_pending_r) begin
      job_valid = 1'b1;
      job_clear = 1'b1;
    end else if (p1_commit) begin
      job_valid     = 1'b1;
      job_place     = 1'b1;
      job_emit      = full || close_cell;
      job_emit_full = full;
    end
  end

  // The data always follows the header bytes of the chunk, and a beat
  // without a header is placed 8 bytes lower instead of being moved down.
  // Its header bytes are zero, so they add nothing wherever they land.
  assign job_chunk = {p1_beat_r.data, p1_beat_r.sop ? pkt_hdr : '0};
  assign job_shift = p1_beat_r.sop ? fill_r
                   : (fill_r >= FILL_W'(PKT_HDR_BYTES)) ? fill_r - FILL_W'(PKT_HDR_BYTES)
                   : fill_r + FILL_W'(CELL_MAX_PAYLOAD - PKT_HDR_BYTES);

  pk_seg_pack u_pack (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_advance      (advance),
    .i_job_valid    (job_valid),
    .i_job_place    (job_place),
    .i_job_chunk    (job_chunk),
    .i_job_shift    (job_shift),
    .i_job_fill     (fill_r),
    .i_job_emit     (job_emit),
    .i_job_emit_full(job_emit_full),
    .i_job_clear    (job_clear),
    .i_job_pool     (job_pool),
    .i_job_hdr      (job_hdr),
    .o_cell_valid   (cell_valid),
    .o_cell         (o_cell),
    .o_cell_pool    (o_cell_pool)
  );

  assign o_cell_valid = cell_valid;

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------

  seg_stats_t stats_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stats_r <= '0;
    end else begin
      stats_r.cell_sent     <= cell_valid && i_cell_ready;
      stats_r.pkt_discarded <= SEG_DISCARD_W'(discarded);
    end
  end

  assign o_stats = stats_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_valid && !o_beat_ready |=> i_beat_valid && $stable(
    i_beat
  ))
  else $error("pk_seg: beat changed while stalled");

  a_cell_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cell_valid && !i_cell_ready |=> o_cell_valid && $stable(
    o_cell
  ))
  else $error("pk_seg: cell changed while stalled");

  a_beat_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_beat_valid |-> i_beat.bytes != '0 && i_beat.bytes <= BEAT_CNT_W'(BEAT_BYTES)
                     && (i_beat.eop || i_beat.bytes == BEAT_CNT_W'(BEAT_BYTES)))
  else $error("pk_seg: beat byte count out of range");

  a_burst_end_eop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_valid && i_beat.burst_end |-> i_beat.eop)
  else $error("pk_seg: burst end without packet end");

  a_commit_eop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p1_commit && !p1_beat_r.eop |-> !p1_beat_r.burst_end)
  else $error("pk_seg: burst end inside a packet");

  a_device_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_valid |-> 32'(i_beat.dst_dev) < DEVICES)
  else $error("pk_seg: destination device beyond the build");

  a_state_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p1_commit |-> p1_state_ok_r || rd_to_p1)
  else $error("pk_seg: context state not back at commit");

  a_context_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p1_commit && p1_ctx != open_ctx_r |-> fill_r == '0)
  else $error("pk_seg: context changed with an open cell");

  a_fill_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r < FILL_W'(CELL_MAX_PAYLOAD))
  else $error("pk_seg: fill beyond a cell payload");

  a_skid_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_take |-> !skid_valid_r)
  else $error("pk_seg: beat taken with the skid register full");

  a_close_or_abandon :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(close_pending_r && abandon_pending_r))
  else $error("pk_seg: cell close and abandon pending together");

  a_commit_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p1_commit |-> p1_beat_r.gen == gen_r[p1_beat_r.dst_dev[DEV_IDX_W-1:0]])
  else $error("pk_seg: beat of an old generation packed");

  a_held_covers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p1_take |-> held_in >= held_used)
  else $error("pk_seg: cell without a reserved pool unit");

  a_held_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p1_commit && p1_beat_r.eop |-> held_used == HELD_W'(full) + HELD_W'(close_cell) + held_open)
  else $error("pk_seg: packet end counts other units than its cells");

  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p1_valid_r |-> p1_known_r == ctx_known_r[p1_ctx])
  else $error("pk_seg: known flag of the stage 1 context out of step");

  a_index_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p1_valid_r |-> p1_index_known_r == ctx_index_known_r[p1_ctx])
  else $error("pk_seg: index flag of the stage 1 context out of step");

  a_index_covers_sequence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ctx_known_r & ~ctx_index_known_r) == '0)
  else $error("pk_seg: sequence known for a context whose index is not");

  a_restart_with_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_peer_reset_restart |-> i_peer_reset_valid)
  else $error("pk_seg: restart flag without a peer reset");

  a_full_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p1_valid_r |-> 32'(p1_full_fill_r) + 32'(p1_chunk_bytes_r) == CELL_MAX_PAYLOAD
                   && 32'(p1_chunk_bytes_r) == 32'(p1_beat_r.bytes) + (p1_beat_r.sop ? PKT_HDR_BYTES : 0))
  else $error("pk_seg: chunk size out of step with the stage 1 beat");

  a_held_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p1_take && p1_beat_r.sop |-> held_r == HELD_W'(fill_r != '0))
  else $error("pk_seg: pool units held across a packet end");

  a_one_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p1_take && (!p1_beat_r.sop || fill_r != '0) |-> p1_beat_r.pool == stream_pool_r)
  else $error("pk_seg: pool changed within a packet or an open cell");
`endif

endmodule
