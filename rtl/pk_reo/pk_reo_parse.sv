// =============================================================================
// pk_reo_parse.sv : packet header parse and turn bookkeeping
// =============================================================================

module pk_reo_parse
  import pk_pkg::*;
  import pk_reo_pkg::*;
(
  input  logic               i_clk,
  input  logic               i_rst_n,

  // Items from fetch
  input  logic               i_item_valid,
  output logic               o_item_ready,
  input  item_t              i_item,
  input  cell_info_t         i_item_info,
  input  logic [BEAT_W-1:0]  i_item_data,

  // Byte runs to the aligner
  output logic               o_chunk_valid,
  input  logic               i_chunk_ready,
  output chunk_t             o_chunk,

  // Cells leaving the buffer
  output logic               o_free_valid,
  input  logic               i_free_ready,
  output cell_ref_t          o_free_cell,

  // Stream state write-back
  output logic               o_str_wr_valid,
  output logic [CTX_W-1:0]   o_str_wr_ctx,
  output stream_t            o_str_wr_data,

  // Turn ends for the loss timer, with or without a resume cell
  output logic               o_end_valid,
  input  logic               i_end_ready,
  output logic [CTX_W-1:0]   o_end_ctx,
  output logic               o_end_resume,

  // Statistics
  output logic [CLASSES-1:0] o_loss_drop,
  output logic               o_reset_drop,
  output logic               o_stale_drop
);

  localparam int unsigned POS_W      = SLOT_OFFSET_W + 1;
  localparam int unsigned LOSS_W     = 20;
  localparam logic [POS_W-1:0] SLOT_BYTES = POS_W'(REO_SLOT_BYTES);

  // Positions in a slot and in a cell payload share one width here
  if (POS_W != CELL_OFFSET_W) begin : g_width_check
    $error("pk_reo_parse: slot and cell positions differ in width");
  end

  // ---------------------------------------------------------------------------
  // Turn state
  // ---------------------------------------------------------------------------

  logic                     active_r;
  logic [CTX_W-1:0]         ctx_r;
  turn_e                    turn_r;
  stream_t                  stream_r;
  logic [HELD_W-1:0]        held_r;
  logic                     commit_cur_r;
  logic [CELL_OFFSET_W-1:0] commit_offset_r;
  cell_ref_t                cur_r;
  logic                     cur_valid_r;
  logic                     cursor_valid_r;
  logic [POS_W-1:0]         cursor_r;
  logic                     end_pending_r;

  // ---------------------------------------------------------------------------
  // Step on the head item
  // ---------------------------------------------------------------------------

  logic [CTX_W-1:0]         ctx;
  turn_e                    turn;
  stream_t                  stream;
  logic [HELD_W-1:0]        held;
  logic                     commit_cur;
  logic [CELL_OFFSET_W-1:0] commit_offset;
  cell_ref_t                cur;
  logic                     cur_valid;
  logic [POS_W-1:0]         cursor;

  logic                     step_chunk;
  chunk_t                   chunk;
  logic                     step_free;
  cell_ref_t                step_free_cell;
  logic                     step_done;
  logic [PKT_INDEX_W:0]     step_loss;
  logic                     step_stale;

  logic [POS_W-1:0]         limit;
  logic [POS_W-1:0]         avail;
  logic [CELL_OFFSET_W-1:0] base;
  logic [HEADER_W-1:0]      window;
  logic [HEADER_W-1:0]      joined;
  // verilator lint_off UNUSEDSIGNAL
  // Flags and reserved bytes of the packet header are not forwarded
  pkt_hdr_t                 header;
  // verilator lint_on UNUSEDSIGNAL
  logic [3:0]               need;
  logic [POS_W-1:0]         after_header;
  logic [POS_W-1:0]         avail_after;
  logic [LEN_W-1:0]         take;
  logic [8:0]               fill;

  function automatic logic [LEN_W-1:0] min_len(logic [LEN_W-1:0] a, logic [LEN_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  always_comb begin
    ctx           = active_r ? ctx_r : i_item.ctx;
    turn          = active_r ? turn_r : i_item.turn;
    stream        = active_r ? stream_r : i_item.stream;
    held          = held_r;
    commit_cur    = commit_cur_r;
    commit_offset = commit_offset_r;
    cur           = cur_r;
    cur_valid     = cur_valid_r;
    cursor        = cursor_valid_r ? cursor_r : POS_W'(i_item.start);

    step_chunk     = 1'b0;
    chunk          = '0;
    chunk.data     = i_item_data;
    chunk.ctx      = ctx;
    step_free      = 1'b0;
    step_free_cell = i_item.location;
    step_done      = 1'b1;
    step_loss      = '0;
    step_stale     = 1'b0;

    base   = i_item.second ? CELL_OFFSET_W'(REO_SLOT_BYTES) : '0;
    limit  = '0;
    if (i_item.second) begin
      if (i_item_info.payload_bytes > SLOT_BYTES) begin
        limit = i_item_info.payload_bytes - SLOT_BYTES;
      end
    end else begin
      limit = (i_item_info.payload_bytes > SLOT_BYTES) ? SLOT_BYTES : i_item_info.payload_bytes;
    end
    avail = (limit > cursor) ? limit - cursor : '0;

    for (int unsigned index = 0; index < PKT_HDR_BYTES; index++) begin
      window[8*index+:8] = '0;
      if (32'(cursor) + index < REO_SLOT_BYTES) begin
        window[8*index+:8] = i_item_data[8*(32'(cursor)+index)+:8];
      end
    end
    for (int unsigned index = 0; index < PKT_HDR_BYTES; index++) begin
      joined[8*index+:8] = (index < 32'(stream.header_count)) ? stream.header[8*index+:8] :
                           window[8*(index-32'(stream.header_count))+:8];
    end
    header       = pkt_hdr_t'(joined);
    need         = 4'(PKT_HDR_BYTES) - stream.header_count;
    after_header = cursor + POS_W'(need);
    avail_after  = (limit > after_header) ? limit - after_header : '0;
    take         = '0;
    fill         = '0;

    case (i_item.kind)
      ITEM_MARK: begin
        if (stream.open) begin
          step_chunk  = 1'b1;
          chunk.eop   = 1'b1;
          chunk.drop  = 1'b1;
          chunk.bytes = '0;
        end
        if (stream.resume) begin
          step_free      = 1'b1;
          step_free_cell = stream.resume_cell;
        end
        if (turn == TURN_FLUSH) begin
          stream = fresh_stream();
        end else begin
          step_loss            = (PKT_INDEX_W + 1)'(stream.open || stream.sop_pending);
          stream.hunting       = 1'b1;
          stream.open          = 1'b0;
          stream.sop_pending   = 1'b0;
          stream.remaining     = '0;
          stream.header_count  = '0;
          stream.resume        = 1'b0;
        end
      end

      ITEM_FREE: begin
        step_free  = 1'b1;
        step_stale = i_item.stale;
      end

      ITEM_SLOT: begin
        // Entering a new cell leaves the previous one for good
        if (!cursor_valid_r && i_item.cell_first) begin
          step_free      = cur_valid_r;
          step_free_cell = cur_r;
          cur            = i_item.location;
          cur_valid      = 1'b1;
          commit_cur     = 1'b0;
          if (i_item.resume) begin
            stream.resume = 1'b0;
          end
        end

        if (stream.hunting) begin
          // Resume at the first header that starts in a cell
          if ((i_item_info.first_offset == NO_FIRST_HEADER) ||
              (i_item_info.first_offset < base + cursor) ||
              (i_item_info.first_offset >= base + limit)) begin
            cursor = limit;
          end else begin
            cursor               = i_item_info.first_offset - base;
            step_loss            = stream.fresh ? '0 :
                                   (PKT_INDEX_W + 1)'(i_item_info.pkt_index - stream.pkt_next);
            stream.hunting       = 1'b0;
            stream.fresh         = 1'b0;
            stream.pkt_next      = i_item_info.pkt_index;
            stream.header_count  = '0;
          end
        end else if (stream.remaining == '0) begin
          if (avail >= POS_W'(need)) begin
            take                = min_len(header.length, LEN_W'(avail_after));
            step_chunk          = (take != '0) || (header.length == '0);
            chunk.offset        = SLOT_OFFSET_W'(after_header);
            chunk.bytes         = BEAT_CNT_W'(take);
            chunk.sop           = 1'b1;
            chunk.eop           = (take == header.length);
            chunk.egr_port      = header.egr_port;
            chunk.src_sysport   = header.src_sysport;
            chunk.length        = header.length;
            stream.header       = joined;
            stream.header_count = '0;
            stream.pkt_next     = stream.pkt_next + 1'b1;
            stream.remaining    = header.length - take;
            if (take == header.length) begin
              stream.open        = 1'b0;
              stream.sop_pending = 1'b0;
              held               = '0;
            end else begin
              stream.sop_pending = 1'b1;
              held               = HELD_W'(take);
              commit_cur         = 1'b1;
              commit_offset      = base + after_header;
            end
            cursor = after_header + POS_W'(take);
          end else begin
            for (int unsigned index = 0; index < PKT_HDR_BYTES; index++) begin
              if ((index >= 32'(stream.header_count)) &&
                  (index < 32'(stream.header_count) + 32'(avail))) begin
                stream.header[8*index+:8] = joined[8*index+:8];
              end
            end
            stream.header_count = stream.header_count + 4'(avail);
            cursor              = limit;
          end
        end else begin
          // Packet data: a run that would end the packet past a full beat
          // stops at the beat, so each run gives at most one beat.
          header = pkt_hdr_t'(stream.header);
          take   = min_len(stream.remaining, LEN_W'(avail));
          chunk.eop = (take == stream.remaining);
          if (chunk.eop && (9'(held) + 9'(take) > 9'(REO_SLOT_BYTES))) begin
            take      = LEN_W'(REO_SLOT_BYTES) - LEN_W'(held);
            chunk.eop = 1'b0;
          end
          fill              = 9'(held) + 9'(take);
          step_chunk        = (take != '0);
          chunk.offset      = SLOT_OFFSET_W'(cursor);
          chunk.bytes       = BEAT_CNT_W'(take);
          chunk.held        = held;
          chunk.sop         = stream.sop_pending;
          chunk.egr_port    = header.egr_port;
          chunk.src_sysport = header.src_sysport;
          chunk.length      = header.length;
          if ((held == '0) && (take != '0)) begin
            commit_cur    = 1'b1;
            commit_offset = base + cursor;
          end
          if (step_chunk && (chunk.eop || (fill >= 9'(REO_SLOT_BYTES)))) begin
            stream.sop_pending = 1'b0;
            stream.open        = !chunk.eop;
            if (!chunk.eop) begin
              commit_cur    = 1'b1;
              commit_offset = base + cursor + CELL_OFFSET_W'(REO_SLOT_BYTES) -
                              CELL_OFFSET_W'(held);
            end
          end
          held             = chunk.eop ? '0 : HELD_W'(fill);
          stream.remaining = stream.remaining - take;
          cursor           = cursor + POS_W'(take);
        end

        step_done = (cursor >= limit);
      end

      ITEM_END: begin
      end

      default: begin
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Turn end
  // ---------------------------------------------------------------------------

  // The bytes of a beat not yet complete are given back and read again on
  // the next turn from the cell that holds them.
  logic                 end_source;
  stream_t              end_in;
  logic [HELD_W-1:0]    end_held;
  logic                 end_commit_cur;
  logic [CELL_OFFSET_W-1:0] end_commit_offset;
  cell_ref_t            end_cur;
  logic                 end_cur_valid;
  turn_e                end_turn;
  stream_t              end_stream;
  logic                 end_free;
  logic                 end_drop;
  logic                 end_hold;
  logic [PKT_INDEX_W:0] end_loss;

  assign end_source        = end_pending_r;
  assign end_in            = end_source ? stream_r : stream;
  assign end_held          = end_source ? held_r : held;
  assign end_commit_cur    = end_source ? commit_cur_r : commit_cur;
  assign end_commit_offset = end_source ? commit_offset_r : commit_offset;
  assign end_cur           = end_source ? cur_r : cur;
  assign end_cur_valid     = end_source ? cur_valid_r : cur_valid;
  assign end_turn          = end_source ? turn_r : turn;

  always_comb begin
    end_stream = end_in;
    end_free   = end_cur_valid;
    end_drop   = 1'b0;
    end_loss   = '0;
    if (end_turn == TURN_FLUSH) begin
      end_stream = fresh_stream();
    end else if (end_held != '0) begin
      if (end_commit_cur && end_cur_valid) begin
        end_stream.resume        = 1'b1;
        end_stream.resume_cell   = end_cur;
        end_stream.resume_offset = end_commit_offset;
        end_stream.remaining     = end_in.remaining + LEN_W'(end_held);
        end_free                 = 1'b0;
      end else begin
        // The open bytes lie in a cell already freed, which only a cell
        // shorter than a beat in mid-packet can cause. The packet is lost.
        end_drop                 = end_in.open;
        end_loss                 = (PKT_INDEX_W + 1)'(end_in.open || end_in.sop_pending);
        end_stream.hunting       = 1'b1;
        end_stream.open          = 1'b0;
        end_stream.sop_pending   = 1'b0;
        end_stream.remaining     = '0;
        end_stream.header_count  = '0;
      end
    end
    end_hold = end_stream.resume && (end_turn != TURN_FLUSH);
  end

  // ---------------------------------------------------------------------------
  // Resource use and commit
  // ---------------------------------------------------------------------------

  // Every output here is a strobe of work that commits in this cycle. A turn
  // end that finds its resources taken by the step waits one cycle.
  logic step_valid;
  logic step_ok;
  logic end_needed;
  logic end_fits;
  logic end_ok;
  logic end_now;

  assign step_valid = i_item_valid && !end_pending_r;
  assign step_ok    = step_valid && (!step_chunk || i_chunk_ready) && (!step_free || i_free_ready);
  assign end_needed = step_valid && step_done && i_item.last;
  assign end_fits   = (!end_free || i_free_ready) && (!end_drop || i_chunk_ready) && i_end_ready;
  assign end_ok     = end_pending_r ? end_fits :
                      (step_ok && end_needed && end_fits && !(end_free && step_free) &&
                       !(end_drop && step_chunk));
  assign end_now    = end_ok;

  assign o_item_ready = step_ok && step_done;

  chunk_t drop_chunk;

  always_comb begin
    drop_chunk      = '0;
    drop_chunk.ctx  = end_source ? ctx_r : ctx;
    drop_chunk.eop  = 1'b1;
    drop_chunk.drop = 1'b1;

    if (end_pending_r) begin
      o_chunk_valid = end_ok && end_drop;
      o_chunk       = drop_chunk;
      o_free_valid  = end_ok && end_free;
      o_free_cell   = end_cur;
    end else begin
      o_chunk_valid = step_ok && (step_chunk || (end_ok && end_drop));
      o_chunk       = step_chunk ? chunk : drop_chunk;
      o_free_valid  = step_ok && (step_free || (end_ok && end_free));
      o_free_cell   = step_free ? step_free_cell : end_cur;
    end
  end

  assign o_str_wr_valid = end_now;
  assign o_str_wr_ctx   = end_source ? ctx_r : ctx;
  assign o_str_wr_data  = end_stream;
  assign o_end_valid    = end_ok;
  assign o_end_ctx      = end_source ? ctx_r : ctx;
  assign o_end_resume   = end_hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r       <= 1'b0;
      cur_valid_r    <= 1'b0;
      cursor_valid_r <= 1'b0;
      end_pending_r  <= 1'b0;
      held_r         <= '0;
    end else if (end_pending_r) begin
      if (end_ok) begin
        end_pending_r <= 1'b0;
        active_r      <= 1'b0;
        cur_valid_r   <= 1'b0;
        held_r        <= '0;
      end
    end else if (step_ok) begin
      cursor_valid_r <= !step_done;
      if (end_needed && end_ok) begin
        active_r    <= 1'b0;
        cur_valid_r <= 1'b0;
        held_r      <= '0;
      end else begin
        active_r      <= 1'b1;
        cur_valid_r   <= cur_valid;
        held_r        <= held;
        end_pending_r <= end_needed;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (step_ok) begin
      ctx_r           <= ctx;
      turn_r          <= turn;
      stream_r        <= stream;
      commit_cur_r    <= commit_cur;
      commit_offset_r <= commit_offset;
      cur_r           <= cur;
      cursor_r        <= cursor;
    end
  end

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------

  // Skipped packets can number many per event, so each class drains its
  // count one pulse per cycle.
  logic [CLASSES-1:0][LOSS_W-1:0] loss_pending_r;
  logic [LOSS_W-1:0]              loss_add;
  logic [TC_W-1:0]                loss_class;

  assign loss_add   = (step_ok ? LOSS_W'(step_loss) : '0) + (end_now ? LOSS_W'(end_loss) : '0);
  assign loss_class = end_pending_r ? ctx_r[TC_W-1:0] : ctx[TC_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loss_pending_r <= '0;
    end else begin
      for (int unsigned class_index = 0; class_index < CLASSES; class_index++) begin
        loss_pending_r[class_index] <= loss_pending_r[class_index] -
                                       LOSS_W'(loss_pending_r[class_index] != '0) +
                                       ((loss_class == TC_W'(class_index)) ? loss_add : '0);
      end
    end
  end

  always_comb begin
    for (int unsigned class_index = 0; class_index < CLASSES; class_index++) begin
      o_loss_drop[class_index] = (loss_pending_r[class_index] != '0);
    end
  end

  assign o_reset_drop = o_free_valid && ((end_pending_r ? turn_r : turn) == TURN_FLUSH);
  assign o_stale_drop = step_ok && step_stale;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_first_starts_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_item_valid && !end_pending_r && !cursor_valid_r) |-> (i_item.first == !active_r))
  else $error("pk_reo_parse: turn start out of place");

  a_single_beat_runs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_chunk_valid && !o_chunk.drop) |->
    ((9'(o_chunk.held) + 9'(o_chunk.bytes) <= 9'(REO_SLOT_BYTES)) || !o_chunk.eop))
  else $error("pk_reo_parse: packet end past one beat");

  a_run_inside_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_chunk_valid && !o_chunk.drop) |->
    (9'(o_chunk.offset) + 9'(o_chunk.bytes) <= 9'(REO_SLOT_BYTES)))
  else $error("pk_reo_parse: byte run outside the slot");
`endif

endmodule
