// =============================================================================
// pk_ftx_store.sv : word-lane cell store and skewed link transfers
// =============================================================================

module pk_ftx_store
  import pk_pkg::*;
#(
  parameter  int unsigned LINKS      = 4,
  parameter  int unsigned CELLS      = 128,
  localparam int unsigned SLOT_IDX_W = $clog2(CELLS),
  localparam int unsigned LINK_IDX_W = (LINKS > 1) ? $clog2(LINKS) : 1
) (
  input logic i_clk,
  input logic i_rst_n,

  // Whole cell written in one cycle
  input logic                  i_wr_en,
  input logic [SLOT_IDX_W-1:0] i_wr_slot,
  input logic [    CELL_W-1:0] i_wr_data,

  // Transfer of one stored cell to one link
  input logic                    i_start_valid,
  input logic [  SLOT_IDX_W-1:0] i_start_slot,
  input logic [CELL_WORDS_W-1:0] i_start_words,
  input logic [  LINK_IDX_W-1:0] i_start_link,
  input logic [      POOL_W-1:0] i_start_pool,

  // Slot whose last lane has been read, and the pool it returns to
  output logic                  o_free_valid,
  output logic [SLOT_IDX_W-1:0] o_free_slot,
  output logic [    POOL_W-1:0] o_free_pool,

  // One word per cycle into each link's transmit FIFO
  output logic [LINKS-1:0]             o_word_valid,
  output logic [LINKS-1:0][WORD_W-1:0] o_word
);

  localparam int unsigned LANES = CELL_MAX_WORDS;

  typedef struct packed {
    logic                    valid;
    logic [SLOT_IDX_W-1:0]   slot;
    logic [CELL_WORDS_W-1:0] words;
    logic [LINK_IDX_W-1:0]   link;
    logic [POOL_W-1:0]       pool;
  } transfer_t;

  // ---------------------------------------------------------------------------
  // Transfer pipeline
  // ---------------------------------------------------------------------------

  // Stage w holds the transfer that reads lane w in this cycle. Transfers
  // start at most one per cycle and advance one lane per cycle, so no two
  // of them ever read the same lane together.
  transfer_t stage_r[LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned s = 0; s < LANES; s++) begin
        stage_r[s].valid <= 1'b0;
      end
    end else begin
      stage_r[0].valid <= i_start_valid;
      for (int unsigned s = 1; s < LANES; s++) begin
        stage_r[s].valid <= stage_r[s-1].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    stage_r[0].slot  <= i_start_slot;
    stage_r[0].words <= i_start_words;
    stage_r[0].link  <= i_start_link;
    stage_r[0].pool  <= i_start_pool;
    for (int unsigned s = 1; s < LANES; s++) begin
      stage_r[s].slot  <= stage_r[s-1].slot;
      stage_r[s].words <= stage_r[s-1].words;
      stage_r[s].link  <= stage_r[s-1].link;
      stage_r[s].pool  <= stage_r[s-1].pool;
    end
  end

  assign o_free_valid = stage_r[LANES-1].valid;
  assign o_free_slot  = stage_r[LANES-1].slot;
  assign o_free_pool  = stage_r[LANES-1].pool;

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------

  // Each lane is split into rows of 128 cells, the depth of the deepest
  // register file macro, each behind its own wrapper, so that the row select
  // below is a one-hot AND-OR instead of the wrapper's binary select. The
  // read word of a row is valid only in the cycle after its read, which is
  // when the row flag selects it.
  localparam int unsigned ROW_CELLS  = (CELLS < 128) ? CELLS : 128;
  localparam int unsigned ROWS       = (CELLS + ROW_CELLS - 1) / ROW_CELLS;
  localparam int unsigned ROW_ADDR_W = $clog2(ROW_CELLS);

  logic [LANES-1:0][WORD_W-1:0] lane_data;

  for (genvar w = 0; w < LANES; w++) begin : g_lane
    logic                        read;
    logic [ROWS-1:0][WORD_W-1:0] row_data;
    logic [ROWS-1:0][WORD_W-1:0] row_kept;

    assign read = stage_r[w].valid && stage_r[w].words > CELL_WORDS_W'(unsigned'(w));

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_write;
      logic row_read;

      if (ROWS > 1) begin : g_split
        logic row_read_r;

        assign row_write   = i_wr_en && i_wr_slot[SLOT_IDX_W-1:ROW_ADDR_W] == (SLOT_IDX_W - ROW_ADDR_W)'(unsigned'(r));
        assign row_read    = read && stage_r[w].slot[SLOT_IDX_W-1:ROW_ADDR_W] == (SLOT_IDX_W - ROW_ADDR_W)'(unsigned'(r));
        assign row_kept[r] = row_data[r] & {WORD_W{row_read_r}};

        always_ff @(posedge i_clk) begin
          row_read_r <= row_read;
        end
      end else begin : g_whole
        assign row_write   = i_wr_en;
        assign row_read    = read;
        assign row_kept[r] = row_data[r];
      end

      pk_ram_1r1w #(
        .WIDTH     (WORD_W),
        .DEPTH     (ROW_CELLS),
        .OUTPUT_REG(1'b0)
      ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (row_write),
        .i_wr_addr(i_wr_slot[ROW_ADDR_W-1:0]),
        .i_wr_data(i_wr_data[WORD_W*w+:WORD_W]),
        .i_rd_en  (row_read),
        .i_rd_addr(stage_r[w].slot[ROW_ADDR_W-1:0]),
        .o_rd_data(row_data[r])
      );
    end

    always_comb begin
      lane_data[w] = '0;
      for (int unsigned r = 0; r < ROWS; r++) begin
        lane_data[w] = lane_data[w] | row_kept[r];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lane to link select
  // ---------------------------------------------------------------------------

  // Lane w data arrives with the transfer in stage w + 1, and the select is
  // decoded from stage w at the read. The word goes to the link unregistered,
  // where it is written into the transmit FIFO RAM a cycle before it counts.
  logic [LINKS-1:0][LANES-1:0] select_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      select_r <= '0;
    end else begin
      for (int unsigned l = 0; l < LINKS; l++) begin
        for (int unsigned w = 0; w < LANES; w++) begin
          select_r[l][w] <= stage_r[w].valid && stage_r[w].words > CELL_WORDS_W'(w)
                            && stage_r[w].link == LINK_IDX_W'(l);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < LINKS; l++) begin
      o_word_valid[l] = select_r[l] != '0;
      o_word[l]       = '0;
      for (int unsigned w = 0; w < LANES; w++) begin
        o_word[l] = o_word[l] | (lane_data[w] & {WORD_W{select_r[l][w]}});
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  for (genvar l = 0; l < LINKS; l++) begin : g_checks
    a_one_word :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(select_r[l]))
    else $error("pk_ftx_store: two lanes for one link in a cycle");
  end

  a_start_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start_valid |-> i_start_words >= CELL_WORDS_W'(CELL_MIN_WORDS) && i_start_words <= CELL_WORDS_W'(LANES))
  else $error("pk_ftx_store: transfer length out of range");

  a_start_link :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_valid |-> 32'(i_start_link) < LINKS)
  else $error("pk_ftx_store: transfer to a link outside the build");
`endif

endmodule
