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

  // Slot reads, whose data is valid exactly three cycles later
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
  localparam int unsigned TURN_DEPTH  = 4;
  localparam int unsigned INFLIGHT    = 8;
  localparam int unsigned ITEM_DEPTH  = 4;
  localparam int unsigned ITEM_CNT_W  = $clog2(ITEM_DEPTH + 1);
  localparam int unsigned FLIGHT_W    = $clog2(INFLIGHT);

  typedef struct packed {
    token_t  token;
    stream_t stream;
  } turn_t;

  typedef struct packed {
    item_t                 item;
    cell_info_t            info;
    logic                  read;
  } entry_t;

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
  logic               turn_room;
  logic [2:0]         turn_count;
  logic               turn_valid;
  logic               turn_pop;
  turn_t              turn_in;
  turn_t              turn_head;

  assign lookup_go = init_done_r && i_token_valid &&
                     (turn_count + 3'(lookup_valid_r[0]) + 3'(lookup_valid_r[1]) < 3'(TURN_DEPTH)) &&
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

  pk_fifo #(
    .WIDTH ($bits(turn_t)),
    .DEPTH (TURN_DEPTH)
  ) u_turns (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (turn_push),
    .o_ready (turn_room),
    .i_data  (turn_in),
    .o_valid (turn_valid),
    .i_ready (turn_pop),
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
  logic [ITEM_CNT_W-1:0]    item_count;
  logic [ITEM_CNT_W-1:0]    flight_items;
  logic                     issue;
  item_t                    item;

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

  logic [2:0] issue_valid_r;

  assign flight_items = ITEM_CNT_W'(issue_valid_r[0]) + ITEM_CNT_W'(issue_valid_r[1]) +
                        ITEM_CNT_W'(issue_valid_r[2]);
  assign issue        = turn_valid && (item_count + flight_items < ITEM_CNT_W'(ITEM_DEPTH));
  assign turn_pop     = issue && !more;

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
  // Read pipeline
  // ---------------------------------------------------------------------------

  logic                    info_rd_en_r;
  logic [SLOT_INDEX_W-1:0] info_rd_addr_r;
  cell_info_t              info_rd_data;
  item_t                   issue_item_r [3];

  pk_ram_1r1w #(
    .WIDTH ($bits(cell_info_t)),
    .DEPTH (SLOTS)
  ) u_info (
    .i_clk     (i_clk),
    .i_wr_en   (i_info_wr_en),
    .i_wr_addr (i_info_wr_slot[SLOT_INDEX_W-1:0]),
    .i_wr_data (i_info_wr_data),
    .i_rd_en   (info_rd_en_r),
    .i_rd_addr (info_rd_addr_r),
    .o_rd_data (info_rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_valid_r <= '0;
      info_rd_en_r  <= 1'b0;
    end else begin
      issue_valid_r <= {issue_valid_r[1:0], issue};
      info_rd_en_r  <= o_rd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    info_rd_addr_r  <= item.location.slot[SLOT_INDEX_W-1:0];
    issue_item_r[0] <= item;
    issue_item_r[1] <= issue_item_r[0];
    issue_item_r[2] <= issue_item_r[1];
  end

  // Where the slot's bytes lie is worked out here, so the parser starts
  // its step from registers
  logic [CELL_OFFSET_W-1:0] land_base;
  logic [CELL_OFFSET_W-1:0] land_limit;
  logic [CELL_OFFSET_W-1:0] land_start;
  logic [CELL_OFFSET_W-1:0] land_first;
  item_t                    land_item;

  always_comb begin
    land_item  = issue_item_r[2];
    land_base  = land_item.second ? CELL_OFFSET_W'(REO_SLOT_BYTES) : '0;
    land_start = CELL_OFFSET_W'(land_item.start);
    if (land_item.second) begin
      land_limit = (info_rd_data.payload_bytes > CELL_OFFSET_W'(REO_SLOT_BYTES)) ?
                   info_rd_data.payload_bytes - CELL_OFFSET_W'(REO_SLOT_BYTES) : '0;
    end else begin
      land_limit = (info_rd_data.payload_bytes > CELL_OFFSET_W'(REO_SLOT_BYTES)) ?
                   CELL_OFFSET_W'(REO_SLOT_BYTES) : info_rd_data.payload_bytes;
    end
    land_first = info_rd_data.first_offset - land_base;

    land_item.view.base  = land_base;
    land_item.view.limit = land_limit;
    land_item.view.avail = (land_limit > land_start) ? land_limit - land_start : '0;
    land_item.view.hit   = (info_rd_data.first_offset != NO_FIRST_HEADER) &&
                           (info_rd_data.first_offset >= land_base) &&
                           (land_first < land_limit);
    land_item.view.first = land_first;
  end

  // Slot data waits in a queue of its own, one beat wide. The read takes
  // three cycles and its credit returns a cycle after the pop, so four
  // entries keep one item per cycle going.
  entry_t            entry_in;
  entry_t            entry_out;
  logic              entry_room;
  logic              data_push;
  logic              data_room;
  logic              data_valid;
  logic              data_take;
  logic [BEAT_W-1:0] data_out;

  // verilator lint_off UNUSEDSIGNAL
  // Room is taken from the item credit
  logic [ITEM_CNT_W-1:0] data_count;
  // verilator lint_on UNUSEDSIGNAL

  assign data_push     = issue_valid_r[2] && (land_item.kind == ITEM_SLOT);
  assign entry_in.item = land_item;
  assign entry_in.info = info_rd_data;
  assign entry_in.read = (land_item.kind == ITEM_SLOT);

  pk_fifo #(
    .WIDTH ($bits(entry_t)),
    .DEPTH (ITEM_DEPTH)
  ) u_items (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (issue_valid_r[2]),
    .o_ready (entry_room),
    .i_data  (entry_in),
    .o_valid (o_item_valid),
    .i_ready (i_item_ready),
    .o_data  (entry_out),
    .o_count (item_count)
  );

  pk_fifo #(
    .WIDTH (BEAT_W),
    .DEPTH (ITEM_DEPTH)
  ) u_data (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (data_push),
    .o_ready (data_room),
    .i_data  (i_rd_data),
    .o_valid (data_valid),
    .i_ready (data_take),
    .o_data  (data_out),
    .o_count (data_count)
  );

  assign data_take   = o_item_valid && i_item_ready && entry_out.read;
  assign o_item      = entry_out.item;
  assign o_item_info = entry_out.info;
  assign o_item_data = data_out;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_turn_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) turn_push |-> turn_room)
  else $error("pk_reo_fetch: turn queue overflow");

  a_data_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) data_push |-> data_room)
  else $error("pk_reo_fetch: data queue overflow");

  a_data_with_item :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) data_take |-> data_valid)
  else $error("pk_reo_fetch: slot item without its data");

  a_item_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_valid_r[2] |-> entry_room)
  else $error("pk_reo_fetch: item queue overflow");

  a_write_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_str_wr_valid |-> (flight_valid_r[flight_head_r] && (flight_ctx_r[flight_head_r] == i_str_wr_ctx)))
  else $error("pk_reo_fetch: stream write for a turn not in flight");
`endif



endmodule
