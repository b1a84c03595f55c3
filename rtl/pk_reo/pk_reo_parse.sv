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
  // verilator lint_off UNUSEDSIGNAL
  // The slot view stands in for the second-slot flag
  input  item_t              i_item,
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  // Only the packet index is read here, the slot view carries the rest
  input  cell_info_t         i_item_info,
  // verilator lint_on UNUSEDSIGNAL
  input  logic [BEAT_W-1:0]  i_item_data,

  // Runs to the aligner, sent only while it grants room
  input  logic               i_run_advance,
  output logic               o_run_valid,
  output run_t               o_run,
  output logic [BEAT_W-1:0]  o_run_data,

  // Cells leaving the buffer
  output logic               o_free_valid,
  input  logic               i_free_ready,
  output release_t           o_free,

  // Stream state write-back
  output logic               o_str_wr_valid,
  output logic [CTX_W-1:0]   o_str_wr_ctx,
  output stream_t            o_str_wr_data,

  // Turn ends for the loss timer, and whether a packet is left open
  output logic               o_end_valid,
  input  logic               i_end_ready,
  output logic [CTX_W-1:0]   o_end_ctx,
  output logic               o_end_open,

  // Statistics
  output logic [CLASSES-1:0] o_loss_drop,
  output logic               o_reset_drop,
  output logic               o_stale_drop
);

  localparam int unsigned POS_W    = SLOT_OFFSET_W + 1;
  localparam int unsigned LOSS_W   = 20;
  localparam int unsigned WINDOW_W = 8 * PKT_HDR_BYTES;
  localparam int unsigned HDR_CNT_W = 4;

  localparam logic [POS_W-1:0] SLOT_BYTES = POS_W'(REO_SLOT_BYTES);

  // Positions in a slot and in a cell payload share one width here
  if (POS_W != CELL_OFFSET_W) begin : g_width_check
    $error("pk_reo_parse: slot and cell positions differ in width");
  end

  // Bytes pos .. pos+7 of a slot. The shift runs from the top bit down, so
  // each stage keeps only the bytes that can still reach the window.
  function automatic logic [WINDOW_W-1:0] window_at(logic [BEAT_W-1:0] data,
                                                    logic [SLOT_OFFSET_W-1:0] pos);
    logic [8*(PKT_HDR_BYTES+127)-1:0] stage;
    stage = (8 * (PKT_HDR_BYTES + 127))'(data);
    for (int bit_index = SLOT_OFFSET_W - 1; bit_index >= 0; bit_index--) begin
      if (pos[bit_index]) begin
        stage = stage >> (8 * (1 << bit_index));
      end
    end
    return stage[WINDOW_W-1:0];
  endfunction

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
  logic [POS_W-1:0]         avail_r;
  logic                     end_pending_r;

  // ---------------------------------------------------------------------------
  // Output room
  // ---------------------------------------------------------------------------

  // A step is taken only when every output it may use has room. Each room
  // test reads registers alone, so none of them lengthens the step.
  logic       go;
  logic       step_fire;
  logic       end_fire;
  logic [1:0] free_count;
  logic [1:0] end_count;

  assign go        = i_run_advance && (free_count < 2'd2) && (end_count < 2'd2);
  assign step_fire = go && i_item_valid && !end_pending_r;
  assign end_fire  = go && end_pending_r;

  // ---------------------------------------------------------------------------
  // Step view
  // ---------------------------------------------------------------------------

  logic [CTX_W-1:0]         ctx;
  turn_e                    turn;
  stream_t                  stream;
  logic [POS_W-1:0]         cursor;
  logic [POS_W-1:0]         avail;
  logic [POS_W-1:0]         limit;
  logic [CELL_OFFSET_W-1:0] base;
  logic [HDR_CNT_W-1:0]     header_count;
  logic                     hunting;
  logic                     at_header;

  assign ctx          = active_r ? ctx_r : i_item.ctx;
  assign turn         = active_r ? turn_r : i_item.turn;
  assign stream       = active_r ? stream_r : i_item.stream;
  assign cursor       = cursor_valid_r ? cursor_r : POS_W'(i_item.start);
  assign avail        = cursor_valid_r ? avail_r : i_item.view.avail;
  assign limit        = i_item.view.limit;
  assign base         = i_item.view.base;
  assign header_count = stream.header_count;
  assign hunting      = stream.hunting;
  assign at_header    = !hunting && (stream.remaining == '0);

  // ---------------------------------------------------------------------------
  // Header view
  // ---------------------------------------------------------------------------

  // A header step at the first position of an item is always at byte 0,
  // because a resume position lies inside packet data. A header split over
  // two slots also continues at byte 0.
  logic [WINDOW_W-1:0] window;
  logic [WINDOW_W-1:0] head_bytes;
  logic [WINDOW_W-1:0] joined;
  logic [LEN_W-1:0]    length;
  // verilator lint_off UNUSEDSIGNAL
  // Flags and reserved bytes of the packet header are not forwarded
  pkt_hdr_t            header;
  pkt_hdr_t            stored;
  // verilator lint_on UNUSEDSIGNAL
  logic [HDR_CNT_W-1:0] need;

  assign window     = window_at(i_item_data, cursor_r[SLOT_OFFSET_W-1:0]);
  assign head_bytes = cursor_valid_r ? window : i_item_data[WINDOW_W-1:0];

  always_comb begin
    joined = head_bytes;
    for (int unsigned count = 1; count < PKT_HDR_BYTES; count++) begin
      if (header_count == HDR_CNT_W'(count)) begin
        for (int unsigned index = 0; index < PKT_HDR_BYTES; index++) begin
          if (index < count) begin
            joined[8*index+:8] = stream.header[8*index+:8];
          end else begin
            joined[8*index+:8] = i_item_data[8*(index-count)+:8];
          end
        end
      end
    end
  end

  // The length alone decides the step, so it skips the full join
  always_comb begin
    if (header_count == '0) begin
      length = head_bytes[LEN_W-1:0];
    end else if (header_count == HDR_CNT_W'(1'b1)) begin
      length = {i_item_data[LEN_W-9:0], stream.header[7:0]};
    end else begin
      length = stream.header[LEN_W-1:0];
    end
  end

  assign header = pkt_hdr_t'(joined);
  assign stored = pkt_hdr_t'(stream.header);
  assign need   = HDR_CNT_W'(PKT_HDR_BYTES) - header_count;

  // ---------------------------------------------------------------------------
  // Header step
  // ---------------------------------------------------------------------------

  logic             fits_header;
  logic [POS_W-1:0] avail_after;
  logic [POS_W-1:0] after_header;
  logic             h_eop;
  logic [POS_W-1:0] h_take;

  assign fits_header  = (avail >= POS_W'(need));
  assign avail_after  = avail - POS_W'(need);
  assign after_header = cursor + POS_W'(need);
  assign h_eop        = (length <= LEN_W'(avail_after));
  assign h_take       = h_eop ? POS_W'(length) : avail_after;

  // ---------------------------------------------------------------------------
  // Data step
  // ---------------------------------------------------------------------------

  // A run that would end the packet past a full beat stops at the beat, so
  // each run gives at most one beat.
  logic [LEN_W-1:0] remaining;
  logic [POS_W-1:0] room;
  logic             fits;
  logic             cut;
  logic             d_eop;
  logic [POS_W-1:0] d_take;
  logic             d_full;
  logic [8:0]       d_fill;

  assign remaining = stream.remaining;
  assign room      = SLOT_BYTES - POS_W'(held_r);
  assign fits      = (remaining <= LEN_W'(avail));
  assign cut       = fits && (remaining > LEN_W'(room));
  assign d_eop     = fits && !cut;
  assign d_take    = !fits ? avail : (cut ? room : POS_W'(remaining));
  assign d_fill    = 9'(held_r) + 9'(avail);
  assign d_full    = cut || (!fits && (d_fill >= 9'(REO_SLOT_BYTES)));

  // ---------------------------------------------------------------------------
  // Hunt step
  // ---------------------------------------------------------------------------

  // Packets between the last header seen and the one found are lost. A
  // new or restarted context starts from index 0, as the sender does, and a
  // kept flush leaves the index that the ended session expected next, so
  // the packets of lost cells before the first header count as well.
  logic                   u_skip;
  logic [PKT_INDEX_W-1:0] skipped;
  logic [PKT_INDEX_W-1:0] pkt_following;
  logic                   partial_header;

  assign u_skip         = !i_item.view.hit || (i_item.view.first < cursor);
  assign skipped        = i_item_info.pkt_index - stream.pkt_next;
  assign pkt_following  = stream.pkt_next + 1'b1;
  assign partial_header = (header_count != '0);

  // ---------------------------------------------------------------------------
  // Step
  // ---------------------------------------------------------------------------

  stream_t                  stream_nxt;
  logic [HELD_W-1:0]        held_nxt;
  logic                     commit_cur_nxt;
  logic [CELL_OFFSET_W-1:0] commit_offset_nxt;
  cell_ref_t                cur_nxt;
  logic                     cur_valid_nxt;
  logic [POS_W-1:0]         cursor_nxt;
  logic [POS_W-1:0]         avail_nxt;
  logic                     done;

  logic                     step_run;
  run_t                     run;
  logic [SLOT_OFFSET_W-1:0] offset;
  logic                     step_free;
  release_t                 step_release;
  logic [PKT_INDEX_W:0]     step_loss;
  logic                     step_stale;

  always_comb begin
    stream_nxt        = stream;
    held_nxt          = held_r;
    commit_cur_nxt    = commit_cur_r;
    commit_offset_nxt = commit_offset_r;
    cur_nxt           = cur_r;
    cur_valid_nxt     = cur_valid_r;
    cursor_nxt        = cursor;
    avail_nxt         = avail;
    done              = 1'b1;

    step_run           = 1'b0;
    run                = '0;
    run.ctx            = ctx;
    offset             = cursor[SLOT_OFFSET_W-1:0];
    step_free          = 1'b0;
    step_release.location  = i_item.location;
    step_release.flush = is_flush(turn);
    step_loss          = '0;
    step_stale         = 1'b0;

    case (i_item.kind)
      ITEM_MARK: begin
        if (stream.open) begin
          step_run = 1'b1;
          run.eop  = 1'b1;
          run.drop = 1'b1;
          run.out  = 1'b1;
        end
        if (stream.resume) begin
          step_free         = 1'b1;
          step_release.location = stream.resume_cell;
        end
        // A restart drops the open packet uncounted, because its sender's
        // counters went with the core reset that the restart follows. The
        // loss timeout and a kept flush count it and hunt on. A packet with
        // only part of its header counts here as well and moves the index
        // past it, because nothing may follow it on the context.
        if (turn == TURN_FLUSH) begin
          stream_nxt = fresh_stream();
        end else begin
          step_loss                = (PKT_INDEX_W + 1)'(stream.open || stream.sop_pending || partial_header);
          if (partial_header) begin
            stream_nxt.pkt_next = pkt_following;
          end
          stream_nxt.hunting       = 1'b1;
          stream_nxt.open          = 1'b0;
          stream_nxt.sop_pending   = 1'b0;
          stream_nxt.remaining     = '0;
          stream_nxt.header_count  = '0;
          stream_nxt.resume        = 1'b0;
        end
      end

      ITEM_FREE: begin
        step_free  = 1'b1;
        step_stale = i_item.stale;
      end

      ITEM_SLOT: begin
        // Entering a new cell leaves the previous one for good
        if (!cursor_valid_r && i_item.cell_first) begin
          step_free         = cur_valid_r;
          step_release.location = cur_r;
          cur_nxt           = i_item.location;
          cur_valid_nxt     = 1'b1;
          commit_cur_nxt    = 1'b0;
          if (i_item.resume) begin
            stream_nxt.resume = 1'b0;
          end
        end

        if (hunting) begin
          // Resume at the first header that starts in a cell
          if (u_skip) begin
            cursor_nxt = limit;
            avail_nxt  = '0;
          end else begin
            cursor_nxt              = i_item.view.first;
            avail_nxt               = limit - i_item.view.first;
            done                    = 1'b0;
            step_loss               = (PKT_INDEX_W + 1)'(skipped);
            stream_nxt.hunting      = 1'b0;
            stream_nxt.pkt_next     = i_item_info.pkt_index;
            stream_nxt.header_count = '0;
          end
        end else if (at_header) begin
          if (fits_header) begin
            offset                  = after_header[SLOT_OFFSET_W-1:0];
            step_run                = (h_take != '0) || (length == '0);
            run.bytes               = BEAT_CNT_W'(h_take);
            run.sop                 = 1'b1;
            run.eop                 = h_eop;
            run.out                 = h_eop;
            run.egr_port            = header.egr_port;
            run.src_sysport         = header.src_sysport;
            run.length              = header.length;
            stream_nxt.header       = joined;
            stream_nxt.header_count = '0;
            stream_nxt.pkt_next     = pkt_following;
            if (h_eop) begin
              stream_nxt.remaining   = '0;
              stream_nxt.open        = 1'b0;
              stream_nxt.sop_pending = 1'b0;
              held_nxt               = '0;
              cursor_nxt             = after_header + POS_W'(length);
              avail_nxt              = avail_after - POS_W'(length);
              done                   = (LEN_W'(avail_after) == length);
            end else begin
              stream_nxt.remaining   = length - LEN_W'(avail_after);
              stream_nxt.sop_pending = 1'b1;
              held_nxt               = HELD_W'(avail_after);
              commit_cur_nxt         = 1'b1;
              commit_offset_nxt      = base + after_header;
              cursor_nxt             = limit;
              avail_nxt              = '0;
            end
          end else begin
            for (int unsigned index = 0; index < PKT_HDR_BYTES; index++) begin
              if ((index >= 32'(header_count)) && (index < 32'(header_count) + 32'(avail))) begin
                stream_nxt.header[8*index+:8] = joined[8*index+:8];
              end
            end
            stream_nxt.header_count = header_count + HDR_CNT_W'(avail);
            cursor_nxt              = limit;
            avail_nxt               = '0;
          end
        end else begin
          step_run        = 1'b1;
          run.bytes       = d_eop ? BEAT_CNT_W'(9'(held_r) + 9'(remaining)) :
                                    BEAT_CNT_W'(REO_SLOT_BYTES);
          run.held        = held_r;
          run.sop         = stream.sop_pending;
          run.eop         = d_eop;
          run.out         = d_eop || d_full;
          run.wrap        = d_full;
          run.egr_port    = stored.egr_port;
          run.src_sysport = stored.src_sysport;
          run.length      = stored.length;
          if ((held_r == '0) && (d_take != '0)) begin
            commit_cur_nxt    = 1'b1;
            commit_offset_nxt = base + cursor;
          end
          if ((d_take != '0) && (d_eop || d_full)) begin
            stream_nxt.sop_pending = 1'b0;
            stream_nxt.open        = !d_eop;
            if (!d_eop) begin
              commit_cur_nxt    = 1'b1;
              commit_offset_nxt = base + cursor + room;
            end
          end
          step_run = (d_take != '0);
          if (!fits) begin
            held_nxt             = HELD_W'(d_fill);
            stream_nxt.remaining = remaining - LEN_W'(avail);
            cursor_nxt           = limit;
            avail_nxt            = '0;
          end else if (cut) begin
            held_nxt             = '0;
            stream_nxt.remaining = remaining - LEN_W'(room);
            cursor_nxt           = cursor + room;
            avail_nxt            = avail - room;
            done                 = 1'b0;
          end else begin
            held_nxt             = '0;
            stream_nxt.remaining = '0;
            cursor_nxt           = cursor + POS_W'(remaining);
            avail_nxt            = avail - POS_W'(remaining);
            done                 = (LEN_W'(avail) == remaining);
          end
        end
      end

      ITEM_END: begin
      end

      default: begin
      end
    endcase
  end

  assign o_item_ready = step_fire && done;

  // ---------------------------------------------------------------------------
  // Turn end
  // ---------------------------------------------------------------------------

  // The end of a turn takes a cycle of its own after the last item. Bytes of
  // a beat not yet complete are given back and read again on the next turn
  // from the cell that holds them.
  stream_t              end_stream;
  logic                 end_free;
  logic                 end_drop;
  logic [PKT_INDEX_W:0] end_loss;

  always_comb begin
    end_stream = stream_r;
    end_free   = cur_valid_r;
    end_drop   = 1'b0;
    end_loss   = '0;
    if (turn_r == TURN_FLUSH) begin
      end_stream = fresh_stream();
    end else if (turn_r == TURN_FLUSH_KEEP) begin
      end_stream = hunt_stream(stream_r.pkt_next);
    end else if (held_r != '0) begin
      if (commit_cur_r && cur_valid_r) begin
        end_stream.resume        = 1'b1;
        end_stream.resume_cell   = cur_r;
        end_stream.resume_offset = commit_offset_r;
        end_stream.remaining     = stream_r.remaining + LEN_W'(held_r);
        end_free                 = 1'b0;
      end else begin
        // The open bytes lie in a cell already freed, which only a cell
        // shorter than a beat in mid-packet can cause. The packet is lost.
        end_drop                 = stream_r.open;
        end_loss                 = (PKT_INDEX_W + 1)'(stream_r.open || stream_r.sop_pending);
        end_stream.hunting       = 1'b1;
        end_stream.open          = 1'b0;
        end_stream.sop_pending   = 1'b0;
        end_stream.remaining     = '0;
        end_stream.header_count  = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Turn registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r       <= 1'b0;
      cur_valid_r    <= 1'b0;
      cursor_valid_r <= 1'b0;
      end_pending_r  <= 1'b0;
      held_r         <= '0;
    end else if (end_fire) begin
      end_pending_r <= 1'b0;
      active_r      <= 1'b0;
      cur_valid_r   <= 1'b0;
      held_r        <= '0;
    end else if (step_fire) begin
      cursor_valid_r <= !done;
      active_r       <= 1'b1;
      cur_valid_r    <= cur_valid_nxt;
      held_r         <= held_nxt;
      end_pending_r  <= done && i_item.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (step_fire) begin
      ctx_r           <= ctx;
      turn_r          <= turn;
      stream_r        <= stream_nxt;
      commit_cur_r    <= commit_cur_nxt;
      commit_offset_r <= commit_offset_nxt;
      cur_r           <= cur_nxt;
      cursor_r        <= cursor_nxt;
      avail_r         <= avail_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Run register
  // ---------------------------------------------------------------------------

  // The run carries the slot data and the rotation that packs it behind the
  // held bytes. The aligner rotates it from these registers.
  logic [SLOT_OFFSET_W-1:0] rotate;
  run_t                     end_run;
  logic                     run_valid_r;
  run_t                     run_r;
  logic [BEAT_W-1:0]        run_data_r;

  assign rotate = run.held - offset;

  always_comb begin
    end_run      = '0;
    end_run.ctx  = ctx_r;
    end_run.eop  = 1'b1;
    end_run.drop = 1'b1;
    end_run.out  = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_valid_r <= 1'b0;
    end else begin
      run_valid_r <= (step_fire && step_run) || (end_fire && end_drop);
    end
  end

  // The aligner takes the run in the next cycle, so the run register loads
  // in every cycle
  always_ff @(posedge i_clk) begin
    run_r        <= end_pending_r ? end_run : run;
    run_r.rotate <= end_pending_r ? '0 : rotate;
    run_data_r   <= i_item_data;
  end

  assign o_run_valid = run_valid_r;
  assign o_run       = run_r;
  assign o_run_data  = run_data_r;

  // ---------------------------------------------------------------------------
  // Free and end queues
  // ---------------------------------------------------------------------------

  logic     free_push;
  release_t free_in;
  logic     end_push;

  assign free_push     = (step_fire && step_free) || (end_fire && end_free);
  assign free_in.location  = end_pending_r ? cur_r : step_release.location;
  assign free_in.flush = end_pending_r ? is_flush(turn_r) : step_release.flush;
  assign end_push      = end_fire;

  // verilator lint_off UNUSEDSIGNAL
  // Room is taken from the counts
  logic free_room;
  logic end_room;
  // verilator lint_on UNUSEDSIGNAL

  pk_fifo #(
    .WIDTH ($bits(release_t)),
    .DEPTH (2)
  ) u_free (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (free_push),
    .o_ready (free_room),
    .i_data  (free_in),
    .o_valid (o_free_valid),
    .i_ready (i_free_ready),
    .o_data  (o_free),
    .o_count (free_count)
  );

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic             open;
  } end_t;

  end_t end_in;
  end_t end_out;
  logic end_open;

  // A packet left open waits on the loss timer whether or not the turn kept
  // a cell for its unfinished beat. Its cells may stop at a beat boundary,
  // and then no held cell would ever expire the context.
  assign end_open    = end_stream.open || end_stream.sop_pending || (end_stream.header_count != '0);
  assign end_in.ctx  = ctx_r;
  assign end_in.open = end_open && !is_flush(turn_r);

  pk_fifo #(
    .WIDTH ($bits(end_t)),
    .DEPTH (2)
  ) u_end (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (end_push),
    .o_ready (end_room),
    .i_data  (end_in),
    .o_valid (o_end_valid),
    .i_ready (i_end_ready),
    .o_data  (end_out),
    .o_count (end_count)
  );

  assign o_end_ctx  = end_out.ctx;
  assign o_end_open = end_out.open;

  // ---------------------------------------------------------------------------
  // Stream write-back
  // ---------------------------------------------------------------------------

  logic             str_wr_valid_r;
  logic [CTX_W-1:0] str_wr_ctx_r;
  stream_t          str_wr_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      str_wr_valid_r <= 1'b0;
    end else begin
      str_wr_valid_r <= end_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (end_fire) begin
      str_wr_ctx_r  <= ctx_r;
      str_wr_data_r <= end_stream;
    end
  end

  assign o_str_wr_valid = str_wr_valid_r;
  assign o_str_wr_ctx   = str_wr_ctx_r;
  assign o_str_wr_data  = str_wr_data_r;

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------

  // Skipped packets can number many per event, so each class drains its
  // count one pulse per cycle. The count is registered before it is added.
  logic [LOSS_W-1:0]              loss_add_r;
  logic [LOSS_W-1:0]              loss_less_r;
  logic [TC_W-1:0]                loss_class_r;
  logic [CLASSES-1:0][LOSS_W-1:0] loss_pending_r;
  logic [LOSS_W-1:0]              loss_add;
  logic                           stale_r;

  assign loss_add = step_fire ? LOSS_W'(step_loss) : (end_fire ? LOSS_W'(end_loss) : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loss_add_r     <= '0;
      loss_less_r    <= '1;
      loss_pending_r <= '0;
      stale_r        <= 1'b0;
    end else begin
      loss_add_r  <= loss_add;
      loss_less_r <= loss_add - 1'b1;
      stale_r     <= step_fire && step_stale;
      for (int unsigned class_index = 0; class_index < CLASSES; class_index++) begin
        logic             mine;
        logic [LOSS_W-1:0] change;
        mine   = (loss_class_r == TC_W'(class_index));
        if (loss_pending_r[class_index] != '0) begin
          change = mine ? loss_less_r : '1;
        end else begin
          change = mine ? loss_add_r : '0;
        end
        loss_pending_r[class_index] <= loss_pending_r[class_index] + change;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    loss_class_r <= end_pending_r ? ctx_r[TC_W-1:0] : ctx[TC_W-1:0];
  end

  always_comb begin
    for (int unsigned class_index = 0; class_index < CLASSES; class_index++) begin
      o_loss_drop[class_index] = (loss_pending_r[class_index] != '0);
    end
  end

  assign o_reset_drop = o_free_valid && i_free_ready && o_free.flush;
  assign o_stale_drop = stale_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_first_starts_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_item_valid && !end_pending_r && !cursor_valid_r) |-> (i_item.first == !active_r))
  else $error("pk_reo_parse: turn start out of place");

  a_header_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (step_fire && (i_item.kind == ITEM_SLOT) && at_header && !cursor_valid_r) |->
    (i_item.start == '0))
  else $error("pk_reo_parse: header step at a resume position");

  a_split_header_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (step_fire && (i_item.kind == ITEM_SLOT) && at_header && (header_count != '0)) |->
    !cursor_valid_r)
  else $error("pk_reo_parse: split header continued inside a slot");

  a_single_beat_runs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_run_valid && !o_run.drop && o_run.eop) |-> (o_run.bytes <= BEAT_CNT_W'(REO_SLOT_BYTES)))
  else $error("pk_reo_parse: packet end past one beat");

  a_flush_starts_with_mark :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (step_fire && is_flush(turn) && !active_r) |-> (i_item.kind == ITEM_MARK))
  else $error("pk_reo_parse: flush turn without its mark");

  a_kept_flush_hunts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (end_fire && (turn_r == TURN_FLUSH_KEEP)) |-> (held_r == '0))
  else $error("pk_reo_parse: kept flush ended with bytes held");

  a_resume_is_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (end_fire && !is_flush(turn_r) && end_stream.resume) |-> end_open)
  else $error("pk_reo_parse: resume cell kept without an open packet");

  a_open_not_hunting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (end_fire && end_open) |-> !end_stream.hunting)
  else $error("pk_reo_parse: open packet on a hunting stream");

  a_partial_header_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (step_fire && (i_item.kind == ITEM_MARK) && (turn != TURN_FLUSH) && partial_header) |->
    (step_loss == (PKT_INDEX_W + 1)'(1'b1)))
  else $error("pk_reo_parse: packet with a partial header not counted at its mark");

  a_free_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_push |-> free_room)
  else $error("pk_reo_parse: free queue overflow");

  a_end_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_push |-> end_room)
  else $error("pk_reo_parse: end queue overflow");
`endif


endmodule
