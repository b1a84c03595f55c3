// =============================================================================
// pk_frx_read.sv : round-robin readout of staged cells
// =============================================================================

module pk_frx_read
  import pk_pkg::*;
#(
  parameter  int unsigned LINKS    = 4,
  parameter  int unsigned LANES    = CELL_MAX_WORDS,
  parameter  int unsigned SLOTS    = FRX_DATA_CELLS,
  parameter  bit          TRIM     = 1'b1,
  localparam int unsigned SOURCES  = LINKS + 1,
  localparam int unsigned PHASES   = FRX_LANE_PHASES,
  localparam int unsigned GROUPS   = (LINKS + PHASES - 1) / PHASES,
  localparam int unsigned STAGES   = GROUPS + 1,
  localparam int unsigned INPUT_W  = $clog2(PHASES),
  localparam int unsigned BASE_W   = $clog2(PHASES),
  localparam int unsigned OFFSET_W = 2,
  localparam int unsigned COUNT_W  = $clog2(SLOTS + 1),
  localparam int unsigned DATA_W = LANES * WORD_W
) (
  input logic i_clk,
  input logic i_rst_n,

  // Staged cells per source, the loopback last
  input logic [SOURCES-1:0][COUNT_W-1:0] i_count,
  input logic [  LINKS-1:0]              i_restart,

  // Read of a cell, as its stage, its input there and its place in line
  output logic [  STAGES-1:0] o_read,
  output logic [ INPUT_W-1:0] o_read_input,
  output logic [OFFSET_W-1:0] o_read_offset,

  // Read data of every stage, two cycles after its read
  input logic [STAGES-1:0][DATA_W-1:0] i_rd_data,
  input logic [STAGES-1:0][BASE_W-1:0] i_rd_base,

  // Release of the cell that reached the output
  output logic [SOURCES-1:0] o_pop,
  output logic [ STAGES-1:0] o_pop_stage,
  output logic [INPUT_W-1:0] o_pop_input,

  output logic                    o_valid,
  input  logic                    i_ready,
  output logic [      DATA_W-1:0] o_data,
  output logic [CELL_WORDS_W-1:0] o_words,
  output logic [      LINK_W-1:0] o_link
);

  localparam int unsigned SOURCE_W = $clog2(SOURCES);
  localparam int unsigned STAGE_W  = $clog2(STAGES);

  localparam logic [SOURCE_W-1:0] LAST_SOURCE = SOURCE_W'(LINKS);

  typedef struct packed {
    logic [DATA_W-1:0]       data;
    logic [CELL_WORDS_W-1:0] words;
    logic [LINK_W-1:0]       link;
  } cell_t;

  function automatic logic [STAGE_W-1:0] stage_of(logic [SOURCE_W-1:0] source);
    if (source == LAST_SOURCE) begin
      return STAGE_W'(GROUPS);
    end
    return STAGE_W'(source / SOURCE_W'(PHASES));
  endfunction

  function automatic logic [INPUT_W-1:0] input_of(logic [SOURCE_W-1:0] source);
    if (source == LAST_SOURCE) begin
      return '0;
    end
    return INPUT_W'(source);
  endfunction

  function automatic logic [LINK_W-1:0] link_of(logic [SOURCE_W-1:0] source);
    if (source == LAST_SOURCE) begin
      return LOOPBACK_LINK;
    end
    return LINK_W'(source);
  endfunction

  // ---------------------------------------------------------------------------
  // Source choice
  // ---------------------------------------------------------------------------

  // A read does not take the cell out of its stage. The cell leaves only when
  // it reaches the output register, so a read that finds no room there is
  // dropped with every read behind it, and the cells are read again.
  logic [ SOURCES-1:0][OFFSET_W-1:0] in_flight_r;
  logic [ SOURCES-1:0]               request;
  logic [SOURCE_W-1:0]               ptr_r;
  logic                              found;
  logic [SOURCE_W-1:0]               pick;
  logic                              issue;
  logic                              land;
  logic                              drop;
  logic                              squash;

  always_comb begin
    for (int unsigned s = 0; s < SOURCES; s++) begin
      request[s] = 32'(i_count[s]) > 32'(in_flight_r[s]);
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // Combinational instance, valid follows the input
  logic pick_valid;
  // verilator lint_on UNUSEDSIGNAL

  pk_find_next #(
    .N       (SOURCES),
    .PIPELINE(0)
  ) u_pick (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(1'b1),
    .i_vec  (request),
    .i_start(ptr_r),
    .o_valid(pick_valid),
    .o_found(found),
    .o_index(pick)
  );

  // The read goes out whatever happens at the output in this cycle, so the
  // round-robin choice does not wait for i_ready. A dropped read is marked
  // only in the pipe.
  //
  // A cell that lands without room is read again at once from the head of
  // its source, in place of the new read. While the output stalls, the pipe
  // thus keeps bringing back the cells that come next, and a stall of any
  // length costs no cycle once it ends. Only this last select waits for
  // i_ready.
  logic                rewind;
  logic [SOURCE_W-1:0] read_source;
  logic                read_valid_r;
  logic [SOURCE_W-1:0] read_source_r;
  logic                ram_valid_r;
  logic [SOURCE_W-1:0] ram_source_r;

  assign issue       = found;
  assign rewind      = drop && i_restart == '0;
  assign read_source = rewind ? ram_source_r : pick;

  always_comb begin
    o_read        = '0;
    o_read_input  = input_of(read_source);
    o_read_offset = rewind ? '0 : in_flight_r[pick];
    if (issue || rewind) begin
      o_read[stage_of(read_source)] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Read pipe
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
      ram_valid_r  <= 1'b0;
      ptr_r        <= '0;
      in_flight_r  <= '0;
    end else begin
      read_valid_r <= rewind || (issue && !squash);
      ram_valid_r  <= read_valid_r && !squash;
      if (issue && !squash) begin
        ptr_r <= (pick == LAST_SOURCE) ? '0 : pick + 1'b1;
      end
      for (int unsigned s = 0; s < SOURCES; s++) begin
        if (squash) begin
          in_flight_r[s] <= OFFSET_W'(rewind && ram_source_r == SOURCE_W'(s));
        end else begin
          in_flight_r[s] <= in_flight_r[s] + OFFSET_W'(issue && pick == SOURCE_W'(s))
                          - OFFSET_W'(land && ram_source_r == SOURCE_W'(s));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    read_source_r <= read_source;
    ram_source_r  <= read_source_r;
  end

  always_comb begin
    o_pop       = '0;
    o_pop_stage = '0;
    o_pop_input = input_of(ram_source_r);
    if (land) begin
      o_pop[ram_source_r]                 = 1'b1;
      o_pop_stage[stage_of(ram_source_r)] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Cell format
  // ---------------------------------------------------------------------------

  // Word k of a cell sits in lane base + k of its stage, and lanes past its
  // length hold stale words. One select per stage and base, gated per word by
  // the length, feeds an AND-OR per bit.
  logic  [STAGES-1:0][PHASES-1:0] pick_lanes;
  logic  [      15:0]             header;
  logic  [ LANES-1:0]             keep;
  cell_t                          formed;

  always_comb begin
    pick_lanes = '0;
    for (int unsigned st = 0; st < STAGES; st++) begin
      for (int unsigned b = 0; b < PHASES; b++) begin
        // The loopback stage always starts a cell in lane 0
        if (st < GROUPS || b == 0) begin
          pick_lanes[st][b] = stage_of(ram_source_r) == STAGE_W'(st) && i_rd_base[st] == BASE_W'(b);
        end
      end
    end

    header = '0;
    for (int unsigned st = 0; st < STAGES; st++) begin
      for (int unsigned b = 0; b < PHASES; b++) begin
        header |= i_rd_data[st][WORD_W*b+:16] & {16{pick_lanes[st][b]}};
      end
    end

    formed.words = TRIM ? CELL_WORDS_W'(header[15:8]) : CELL_WORDS_W'(LANES);
    formed.link  = link_of(ram_source_r);
    for (int unsigned k = 0; k < LANES; k++) begin
      keep[k] = !TRIM || k < 32'(formed.words);
    end

    formed.data = '0;
    for (int unsigned k = 0; k < LANES; k++) begin
      for (int unsigned st = 0; st < STAGES; st++) begin
        for (int unsigned b = 0; b < PHASES; b++) begin
          formed.data[WORD_W*k+:WORD_W] |= i_rd_data[st][WORD_W*((k+b)%LANES)+:WORD_W]
                                         & {WORD_W{pick_lanes[st][b] && keep[k]}};
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------

  logic  out_valid_r;
  cell_t out_r;
  logic  out_load;
  logic  land_room;

  assign out_load = !out_valid_r || i_ready;
  assign land     = ram_valid_r && land_room;
  assign drop     = ram_valid_r && !land_room;

  // A link that comes up empties its stage, so reads of it in flight are
  // dropped with the rest
  assign squash   = drop || i_restart != '0;

  // The skid takes the cell that finds the output register stalled
  logic  skid_valid_r;
  cell_t skid_r;
  logic  skid_load;

  assign land_room = out_load || !skid_valid_r;
  assign skid_load = land && (skid_valid_r ? out_load : !out_load);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      if (out_load) begin
        out_valid_r <= skid_valid_r || land;
      end
      skid_valid_r <= skid_load || (skid_valid_r && !out_load);
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load) begin
      out_r <= skid_valid_r ? skid_r : formed;
    end
    if (skid_load) begin
      skid_r <= formed;
    end
  end

  assign o_valid = out_valid_r;
  assign o_data  = out_r.data;
  assign o_words = out_r.words;
  assign o_link  = out_r.link;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> request[pick])
  else $error("pk_frx_read: read of a source with no unread cell");

  a_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(in_flight_r[pick]) <= 2)
  else $error("pk_frx_read: more reads in flight than the pipe holds");

  a_rewind_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rewind |-> i_count[ram_source_r] != '0)
  else $error("pk_frx_read: read again of a source with no staged cell");

  a_land_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) land |-> in_flight_r[ram_source_r] != '0)
  else $error("pk_frx_read: cell reached the output with no read in flight");

  a_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_ready |=> o_valid && $stable(
    {o_data, o_words, o_link}
  ))
  else $error("pk_frx_read: cell changed while stalled");
`endif

endmodule
