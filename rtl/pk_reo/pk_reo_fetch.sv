// =============================================================================
// pk_reo_fetch.sv : turn start lookup and slot read issue
// =============================================================================

module pk_reo_fetch
  import pk_pkg::*;
  import pk_reo_pkg::*;
#(
  parameter build_t BUILD = BUILD_DEFAULT
) (
  input  logic              i_clk,
  input  logic              i_rst_n,

  // Tokens from the walker
  input  logic              i_token_valid,
  output logic              o_token_ready,
  input  token_t            i_token,

  // Cell information, written when a cell is stored
  input  logic              i_info_wr_en,
  // verilator lint_off UNUSEDSIGNAL
  // Slot fields are full width, the table holds the build's slots
  input  logic [SLOT_W-1:0] i_info_wr_slot,
  // verilator lint_on UNUSEDSIGNAL
  input  cell_info_t        i_info_wr_data,

  // Slot reads, whose data is valid exactly two cycles later
  output logic              o_rd_valid,
  output logic [SLOT_W-1:0] o_rd_slot,
  input  logic [BEAT_W-1:0] i_rd_data,

  // Stream state written back at the end of a turn
  input  logic              i_str_wr_valid,
  input  logic [CTX_W-1:0]  i_str_wr_ctx,
  input  stream_t           i_str_wr_data,

  // Items to the parser
  output logic              o_item_valid,
  input  logic              i_item_ready,
  output item_t             o_item,
  output cell_info_t        o_item_info,
  output logic [BEAT_W-1:0] o_item_data,

  output logic              o_init_done
);

  localparam int unsigned CONTEXTS    = BUILD.reo_contexts;
  localparam int unsigned CTX_INDEX_W = $clog2(CONTEXTS);
  localparam int unsigned SLOTS       = BUILD.reo_slots;
  localparam int unsigned SLOT_INDEX_W = $clog2(SLOTS);
  localparam int unsigned TURN_DEPTH  = 8;
  localparam int unsigned TURN_CNT_W  = $clog2(TURN_DEPTH) + 1;
  localparam int unsigned INFLIGHT    = 8;
  localparam int unsigned QUEUE       = 16;
  localparam int unsigned QUEUE_W     = $clog2(QUEUE);
  localparam int unsigned FLIGHT_W    = $clog2(INFLIGHT);

  typedef struct packed {
    token_t  token;
    stream_t stream;
  } turn_t;

  // An item as it waits in the queue, without the landing fields
  typedef struct packed {
    item_e                    kind;
    turn_e                    turn;
    logic                     first;
    logic                     last;
    logic                     stale;
    logic [CTX_W-1:0]         ctx;
    cell_ref_t                location;
    logic                     cell_first;
    logic                     second;
    logic                     resume;
    logic [SLOT_OFFSET_W-1:0] start;
    stream_t                  stream;
  } meta_t;

  // ---------------------------------------------------------------------------
  // Stream table and initialization
  // ---------------------------------------------------------------------------

  logic                   init_done_r;
  logic [CTX_INDEX_W-1:0] init_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r  <= 1'b0;
      init_index_r <= '0;
    end else if (!init_done_r) begin
      init_index_r <= init_index_r + 1'b1;
      if (init_index_r == CTX_INDEX_W'(CONTEXTS - 1)) begin
        init_done_r <= 1'b1;
      end
    end
  end

  assign o_init_done = init_done_r;

  logic    str_rd_en;
  stream_t str_rd_data;

  pk_ram_1r1w #(
    .WIDTH ($bits(stream_t)),
    .DEPTH (CONTEXTS)
  ) u_streams (
    .i_clk     (i_clk),
    .i_wr_en   (!init_done_r || i_str_wr_valid),
    .i_wr_addr (init_done_r ? i_str_wr_ctx[CTX_INDEX_W-1:0] : init_index_r),
    .i_wr_data (init_done_r ? i_str_wr_data : fresh_stream()),
    .i_rd_en   (str_rd_en),
    .i_rd_addr (i_token.ctx[CTX_INDEX_W-1:0]),
    .o_rd_data (str_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Turns in flight
  // ---------------------------------------------------------------------------

  // A turn reads its stream state only after every earlier turn of the same
  // context has written it back.
  logic [INFLIGHT-1:0]    flight_valid_r;
  logic [CTX_W-1:0]       flight_ctx_r   [INFLIGHT];
  logic [FLIGHT_W-1:0]    flight_head_r;
  logic [FLIGHT_W-1:0]    flight_tail_r;
  logic                   hazard;
  logic                   flight_full;

  always_comb begin
    hazard = i_str_wr_valid && (i_str_wr_ctx == i_token.ctx);
    for (int unsigned slot = 0; slot < INFLIGHT; slot++) begin
      if (flight_valid_r[slot] && (flight_ctx_r[slot] == i_token.ctx)) begin
        hazard = 1'b1;
      end
    end
  end

  assign flight_full = flight_valid_r[flight_tail_r];

  // ---------------------------------------------------------------------------
  // Turn lookup
  // ---------------------------------------------------------------------------

  logic               lookup_go;
  logic [1:0]         lookup_valid_r;
  token_t             lookup_token_r [2];
  logic               turn_push;
  logic [TURN_CNT_W-1:0] turn_count;
  logic               turn_valid;
  logic               turn_pop;
  turn_t              turn_in;
  turn_t              turn_head;

  assign lookup_go = init_done_r && i_token_valid &&
                     (turn_count + TURN_CNT_W'(lookup_valid_r[0]) + TURN_CNT_W'(lookup_valid_r[1]) <
                      TURN_CNT_W'(TURN_DEPTH)) &&
                     !(i_token.first && (hazard || flight_full));
  assign str_rd_en     = lookup_go && i_token.first;
  assign o_token_ready = lookup_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_valid_r <= '0;
      flight_valid_r <= '0;
      flight_head_r  <= '0;
      flight_tail_r  <= '0;
    end else begin
      lookup_valid_r <= {lookup_valid_r[0], lookup_go};
      if (str_rd_en) begin
        flight_valid_r[flight_tail_r] <= 1'b1;
        flight_tail_r                 <= flight_tail_r + 1'b1;
      end
      if (i_str_wr_valid) begin
        flight_valid_r[flight_head_r] <= 1'b0;
        flight_head_r                 <= flight_head_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (str_rd_en) begin
      flight_ctx_r[flight_tail_r] <= i_token.ctx;
    end
    lookup_token_r[0] <= i_token;
    lookup_token_r[1] <= lookup_token_r[0];
  end

  assign turn_push       = lookup_valid_r[1];
  assign turn_in.token   = lookup_token_r[1];
  assign turn_in.stream  = str_rd_data;

  pk_reo_queue #(
    .WIDTH ($bits(turn_t)),
    .DEPTH (TURN_DEPTH)
  ) u_turns (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_push  (turn_push),
    .i_data  (turn_in),
    .o_valid (turn_valid),
    .i_pop   (turn_pop),
    .o_data  (turn_head),
    .o_count (turn_count)
  );

  // ---------------------------------------------------------------------------
  // Item issue
  // ---------------------------------------------------------------------------

  // A token becomes up to four items in order: the two slots of a resume
  // cell left by the last turn, then the two slots of the token's cell.
  localparam int unsigned STEP_RESUME_FIRST  = 0;
  localparam int unsigned STEP_RESUME_SECOND = 1;
  localparam int unsigned STEP_CELL_FIRST    = 2;
  localparam int unsigned STEP_CELL_SECOND   = 3;

  logic [1:0]               step_r;
  logic                     resume_due_r;
  cell_ref_t                resume_cell_r;
  logic [CELL_OFFSET_W-1:0] resume_offset_r;
  logic                     token_started_r;

  token_t                   token;
  logic                     resume_due;
  cell_ref_t                resume_cell;
  logic [CELL_OFFSET_W-1:0] resume_offset;
  logic [3:0]               present;
  logic [1:0]               step;
  logic                     more;
  logic                     issue;
  meta_t                    item;

  assign token         = turn_head.token;
  assign resume_due    = token.first && !token_started_r ?
                         ((token.turn == TURN_NORMAL) && turn_head.stream.resume) : resume_due_r;
  assign resume_cell   = token.first && !token_started_r ? turn_head.stream.resume_cell : resume_cell_r;
  assign resume_offset = token.first && !token_started_r ? turn_head.stream.resume_offset : resume_offset_r;

  always_comb begin
    present = '0;
    if (token.kind == TOKEN_CELL) begin
      present[STEP_RESUME_FIRST]  = resume_due;
      present[STEP_RESUME_SECOND] = resume_due && !resume_offset[CELL_OFFSET_W-1] && resume_cell.two;
      present[STEP_CELL_FIRST]    = 1'b1;
      present[STEP_CELL_SECOND]   = token.location.two;
    end else begin
      present[STEP_CELL_FIRST] = 1'b1;
    end

    step = 2'(STEP_CELL_FIRST);
    for (int unsigned index = 4; index > 0; index--) begin
      if (present[index-1] && (2'(index - 1) >= step_r)) begin
        step = 2'(index - 1);
      end
    end

    more = 1'b0;
    for (int unsigned index = 0; index < 4; index++) begin
      if (present[index] && (2'(index) > step)) begin
        more = 1'b1;
      end
    end
  end

  assign turn_pop = issue && !more;

  always_comb begin
    item            = '0;
    item.turn       = token.turn;
    item.ctx        = token.ctx;
    item.stale      = token.stale;
    item.location       = token.location;
    item.first      = token.first && !token_started_r;
    item.last       = token.last && !more;
    item.stream     = turn_head.stream;
    case (token.kind)
      TOKEN_CELL: item.kind = ITEM_SLOT;
      TOKEN_FREE: item.kind = ITEM_FREE;
      TOKEN_MARK: item.kind = ITEM_MARK;
      TOKEN_END:  item.kind = ITEM_END;
      default:    item.kind = ITEM_SLOT;
    endcase
    if (token.kind == TOKEN_CELL) begin
      case (step)
        2'(STEP_RESUME_FIRST): begin
          item.location       = resume_cell;
          item.resume     = 1'b1;
          item.cell_first = 1'b1;
          item.second     = resume_offset[CELL_OFFSET_W-1];
          item.start      = resume_offset[SLOT_OFFSET_W-1:0];
        end
        2'(STEP_RESUME_SECOND): begin
          item.location   = resume_cell;
          item.resume = 1'b1;
          item.second = 1'b1;
        end
        2'(STEP_CELL_FIRST): begin
          item.cell_first = 1'b1;
        end
        default: begin
          item.second = 1'b1;
        end
      endcase
    end
  end

  assign o_rd_valid = issue && (item.kind == ITEM_SLOT);
  assign o_rd_slot  = item.second ? item.location.second : item.location.slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r          <= '0;
      resume_due_r    <= 1'b0;
      token_started_r <= 1'b0;
    end else if (issue) begin
      if (more) begin
        step_r          <= step + 1'b1;
        token_started_r <= 1'b1;
      end else begin
        step_r          <= '0;
        token_started_r <= 1'b0;
      end
      // A resume cell waits for the first cell token of its turn, which
      // may come after the free of a stale duplicate
      if (token.first && !token_started_r) begin
        resume_cell_r   <= turn_head.stream.resume_cell;
        resume_offset_r <= turn_head.stream.resume_offset;
        resume_due_r    <= resume_due;
      end
      if ((token.kind == TOKEN_CELL) && !more) begin
        resume_due_r <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Item queue
  // ---------------------------------------------------------------------------

  // Items wait in two RAMs of QUEUE entries. The issue writes the item and
  // its stream position, and two cycles later the landing writes the slot
  // data, the cell information and the view. The parser takes the head
  // from one register, which the RAMs refill from behind.
  typedef struct packed {
    cell_info_t               info;
    slot_view_t               view;
    logic [BEAT_W-1:0]        data;
  } landed_t;

  typedef struct packed {
    logic                     second;
    logic [SLOT_OFFSET_W-1:0] start;
    logic [QUEUE_W-1:0]       index;
  } landing_t;

  logic [QUEUE_W:0] tail_r;
  logic [QUEUE_W:0] land_r;
  logic [QUEUE_W:0] head_r;
  logic [QUEUE_W:0] queued;

  assign queued = tail_r - head_r;
  assign issue  = turn_valid && (queued < (QUEUE_W + 1)'(QUEUE));

  // Read request and cell information, both valid two cycles after issue
  logic       landing_valid_r [2];
  landing_t   landing_r       [2];
  cell_info_t info_rd_data;

  pk_ram_1r1w #(
    .WIDTH       ($bits(cell_info_t)),
    .DEPTH       (SLOTS),
    .HOLD_OUTPUT (1'b0)
  ) u_info (
    .i_clk     (i_clk),
    .i_wr_en   (i_info_wr_en),
    .i_wr_addr (i_info_wr_slot[SLOT_INDEX_W-1:0]),
    .i_wr_data (i_info_wr_data),
    .i_rd_en   (o_rd_valid),
    .i_rd_addr (item.location.slot[SLOT_INDEX_W-1:0]),
    .o_rd_data (info_rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      landing_valid_r[0] <= 1'b0;
      landing_valid_r[1] <= 1'b0;
    end else begin
      landing_valid_r[0] <= issue;
      landing_valid_r[1] <= landing_valid_r[0];
    end
  end

  always_ff @(posedge i_clk) begin
    landing_r[0].second <= item.second;
    landing_r[0].start  <= item.start;
    landing_r[0].index  <= tail_r[QUEUE_W-1:0];
    landing_r[1]        <= landing_r[0];
  end

  // Where the slot's bytes lie is worked out here, so the parser starts
  // its step from registers
  logic [CELL_OFFSET_W-1:0] land_base;
  logic [CELL_OFFSET_W-1:0] land_limit;
  logic [CELL_OFFSET_W-1:0] land_start;
  logic [CELL_OFFSET_W-1:0] land_first;
  landed_t                  landed;

  always_comb begin
    land_base  = landing_r[1].second ? CELL_OFFSET_W'(REO_SLOT_BYTES) : '0;
    land_start = CELL_OFFSET_W'(landing_r[1].start);
    if (landing_r[1].second) begin
      land_limit = (info_rd_data.payload_bytes > CELL_OFFSET_W'(REO_SLOT_BYTES)) ?
                   info_rd_data.payload_bytes - CELL_OFFSET_W'(REO_SLOT_BYTES) : '0;
    end else begin
      land_limit = (info_rd_data.payload_bytes > CELL_OFFSET_W'(REO_SLOT_BYTES)) ?
                   CELL_OFFSET_W'(REO_SLOT_BYTES) : info_rd_data.payload_bytes;
    end
    land_first = info_rd_data.first_offset - land_base;

    landed.info       = info_rd_data;
    landed.data       = i_rd_data;
    landed.view.base  = land_base;
    landed.view.limit = land_limit;
    landed.view.avail = (land_limit > land_start) ? land_limit - land_start : '0;
    landed.view.hit   = (info_rd_data.first_offset != NO_FIRST_HEADER) &&
                        (info_rd_data.first_offset >= land_base) &&
                        (land_first < land_limit);
    landed.view.first = land_first;
  end

  // ---------------------------------------------------------------------------
  // Head register
  // ---------------------------------------------------------------------------

  // Every cycle reads the entry that the head register takes next, assuming
  // a pop, and the pop of this cycle only picks between two precomputed
  // addresses. The read is used the next cycle if the parser popped or the
  // register was empty. An entry is read only from the cycle after its
  // landing, because a RAM returns old data on a read of the word it writes.
  logic             head_valid_r;
  logic             read_ok_r;
  logic             pop;
  logic             arrive;
  logic             head_valid_nxt;
  logic [QUEUE_W:0] head_nxt;
  logic [QUEUE_W-1:0] read_index;
  logic [QUEUE_W:0] landed_count;
  logic             read_ok;
  meta_t            meta_rd_data;
  landed_t          landed_rd_data;
  meta_t            head_meta_r;
  landed_t          head_landed_r;

  assign pop            = head_valid_r && i_item_ready;
  assign arrive         = read_ok_r && (!head_valid_r || pop);
  assign head_valid_nxt = (head_valid_r && !pop) || arrive;
  assign head_nxt       = head_r + (QUEUE_W + 1)'(pop);
  assign read_index     = head_nxt[QUEUE_W-1:0] + QUEUE_W'(head_valid_nxt);
  assign landed_count   = land_r - head_nxt;
  assign read_ok        = head_valid_nxt ? (landed_count >= (QUEUE_W + 1)'(2'd2)) :
                                           (landed_count != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r       <= '0;
      land_r       <= '0;
      head_r       <= '0;
      head_valid_r <= 1'b0;
      read_ok_r    <= 1'b0;
    end else begin
      if (issue) begin
        tail_r <= tail_r + 1'b1;
      end
      if (landing_valid_r[1]) begin
        land_r <= land_r + 1'b1;
      end
      head_r       <= head_nxt;
      head_valid_r <= head_valid_nxt;
      read_ok_r    <= read_ok;
    end
  end

  pk_ram_1r1w #(
    .WIDTH        ($bits(meta_t)),
    .DEPTH        (QUEUE),
    .FORCE_MACROS (1'b1),
    .OUTPUT_REG   (1'b0)
  ) u_meta (
    .i_clk     (i_clk),
    .i_wr_en   (issue),
    .i_wr_addr (tail_r[QUEUE_W-1:0]),
    .i_wr_data (item),
    .i_rd_en   (read_ok),
    .i_rd_addr (read_index),
    .o_rd_data (meta_rd_data)
  );

  pk_ram_1r1w #(
    .WIDTH        ($bits(landed_t)),
    .DEPTH        (QUEUE),
    .FORCE_MACROS (1'b1),
    .OUTPUT_REG   (1'b0)
  ) u_landed (
    .i_clk     (i_clk),
    .i_wr_en   (landing_valid_r[1]),
    .i_wr_addr (landing_r[1].index),
    .i_wr_data (landed),
    .i_rd_en   (read_ok),
    .i_rd_addr (read_index),
    .o_rd_data (landed_rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (arrive) begin
      head_meta_r   <= meta_rd_data;
      head_landed_r <= landed_rd_data;
    end
  end

  always_comb begin
    o_item            = '0;
    o_item.kind       = head_meta_r.kind;
    o_item.turn       = head_meta_r.turn;
    o_item.first      = head_meta_r.first;
    o_item.last       = head_meta_r.last;
    o_item.stale      = head_meta_r.stale;
    o_item.ctx        = head_meta_r.ctx;
    o_item.location   = head_meta_r.location;
    o_item.cell_first = head_meta_r.cell_first;
    o_item.second     = head_meta_r.second;
    o_item.resume     = head_meta_r.resume;
    o_item.start      = head_meta_r.start;
    o_item.stream     = head_meta_r.stream;
    o_item.view       = head_landed_r.view;
  end

  assign o_item_valid = head_valid_r;
  assign o_item_info  = head_landed_r.info;
  assign o_item_data  = head_landed_r.data;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_queue_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queued <= (QUEUE_W + 1)'(QUEUE))
  else $error("pk_reo_fetch: item queue overflow");

  a_landed_in_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((land_r - head_r) <= queued) && ((tail_r - land_r) <= (QUEUE_W + 1)'(2'd2)))
  else $error("pk_reo_fetch: landing pointer out of range");

  a_head_landed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_valid_r |-> (land_r != head_r))
  else $error("pk_reo_fetch: head register holds an entry not landed");

  a_write_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_str_wr_valid |-> (flight_valid_r[flight_head_r] && (flight_ctx_r[flight_head_r] == i_str_wr_ctx)))
  else $error("pk_reo_fetch: stream write for a turn not in flight");
`endif

endmodule
