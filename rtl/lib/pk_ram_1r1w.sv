// =============================================================================
// pk_ram_1r1w.sv : one-read one-write RAM wrapper for tables
// =============================================================================

module pk_ram_1r1w #(
  parameter  int WIDTH        = 32,
  parameter  int DEPTH        = 256,
  parameter  bit FORCE_MACROS = 1'b0,
  parameter  bit HOLD_OUTPUT  = 1'b1,
  parameter  bit OUTPUT_REG   = 1'b1,
  localparam int ADDR_W       = $clog2(DEPTH)
) (
  input  logic              i_clk,
  input  logic              i_wr_en,
  input  logic [ADDR_W-1:0] i_wr_addr,
  input  logic [ WIDTH-1:0] i_wr_data,
  input  logic              i_rd_en,
  input  logic [ADDR_W-1:0] i_rd_addr,
  output logic [ WIDTH-1:0] o_rd_data
);

  // ---------------------------------------------------------------------------
  // Macro selection
  // ---------------------------------------------------------------------------

  // Arrays up to this size stay in flops, because the flow rejects larger
  // inferred memories. FORCE_MACROS puts a smaller array on macros where
  // that saves more flops than the macro costs.
  localparam int FLOP_LIMIT_BITS = 4096;

`ifdef SYNTHESIS
  localparam bit MACROS_ENABLED = 1'b1;
`elsif PK_MACRO_MODELS
  localparam bit MACROS_ENABLED = 1'b1;
`else
  localparam bit MACROS_ENABLED = 1'b0;
`endif

  localparam bit USE_MACROS = MACROS_ENABLED && (FORCE_MACROS || (WIDTH * DEPTH > FLOP_LIMIT_BITS));

  // ASAP7 fakeregfile macros: words, bits, and LEF size in units of 10 nm
  localparam int KINDS          = 3;
  localparam int REGFILE_128X64 = 0;
  localparam int REGFILE_64X64  = 1;
  localparam int REGFILE_32X46  = 2;

  // Columns follow the kind numbers above
  localparam int KIND_DEPTH [KINDS] = '{ 128,   64,   32};
  localparam int KIND_WIDTH [KINDS] = '{  64,   64,   46};
  localparam int KIND_SIZE_X[KINDS] = '{ 836,  836,  608};
  localparam int KIND_SIZE_Y[KINDS] = '{3360, 2800, 1680};

  // Keep-out on each side of a macro in units of 10 nm: the 2 um placement
  // halo plus 1 um for pin access
  localparam longint HALO = 300;

  // Smallest tiled footprint including halos
  function automatic int best_kind();
    longint lowest_cost;
    longint kind_cost;
    int     best_index;
    int     kind_tiles;
    best_index  = 0;
    lowest_cost = -1;
    for (int kind = 0; kind < KINDS; kind++) begin
      kind_tiles = ((WIDTH + KIND_WIDTH[kind] - 1) / KIND_WIDTH[kind]) *
                   ((DEPTH + KIND_DEPTH[kind] - 1) / KIND_DEPTH[kind]);
      kind_cost  = longint'(kind_tiles) * (longint'(KIND_SIZE_X[kind]) + 2 * HALO) *
                   (longint'(KIND_SIZE_Y[kind]) + 2 * HALO);
      if (lowest_cost < 0 || kind_cost < lowest_cost) begin
        best_index  = kind;
        lowest_cost = kind_cost;
      end
    end
    return best_index;
  endfunction

  localparam int KIND         = best_kind();
  localparam int MACRO_DEPTH  = KIND_DEPTH[KIND];
  localparam int MACRO_WIDTH  = KIND_WIDTH[KIND];
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int ROWS         = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLS         = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W        = (ROWS > 1) ? $clog2(ROWS) : 1;

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  logic [WIDTH-1:0] read_word;

  if (USE_MACROS) begin : g_macro
    logic [            ROWS-1:0] wr_row_enable;
    logic [            ROWS-1:0] rd_row_enable;
    logic [           ROW_W-1:0] wr_row;
    logic [           ROW_W-1:0] rd_row;
    logic [           ROW_W-1:0] read_row_r;
    logic [    MACRO_ADDR_W-1:0] wr_macro_addr;
    logic [    MACRO_ADDR_W-1:0] rd_macro_addr;
    logic [COLS*MACRO_WIDTH-1:0] wr_data_padded;
    logic [COLS*MACRO_WIDTH-1:0] row_rdata      [ROWS];

    if (ROWS > 1) begin : g_rows
      assign wr_row = i_wr_addr[ADDR_W-1:MACRO_ADDR_W];
      assign rd_row = i_rd_addr[ADDR_W-1:MACRO_ADDR_W];
      assign wr_macro_addr = i_wr_addr[MACRO_ADDR_W-1:0];
      assign rd_macro_addr = i_rd_addr[MACRO_ADDR_W-1:0];
    end else if (ADDR_W < MACRO_ADDR_W) begin : g_short
      assign wr_row = '0;
      assign rd_row = '0;
      assign wr_macro_addr = MACRO_ADDR_W'(i_wr_addr);
      assign rd_macro_addr = MACRO_ADDR_W'(i_rd_addr);
    end else begin : g_single
      assign wr_row = '0;
      assign rd_row = '0;
      assign wr_macro_addr = i_wr_addr;
      assign rd_macro_addr = i_rd_addr;
    end

    always_comb begin
      wr_row_enable = '0;
      rd_row_enable = '0;
      wr_row_enable[wr_row] = i_wr_en;
      rd_row_enable[rd_row] = i_rd_en;
    end

    if (COLS * MACRO_WIDTH > WIDTH) begin : g_pad
      assign wr_data_padded = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, i_wr_data};
    end else begin : g_no_pad
      assign wr_data_padded = i_wr_data;
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        read_row_r <= rd_row;
      end
    end

    // Row select after the macro outputs
    assign read_word = row_rdata[read_row_r][WIDTH-1:0];

    // The wrapper returns old data when a read meets a write to the same
    // address, and relies on the macro reading before it writes.
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (KIND == REGFILE_128X64) begin : g_kind
          fakeregfile_128x64 u_macro (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (rd_row_enable[r]),
            .wen_in   (wr_row_enable[r]),
            .raddr_in (rd_macro_addr),
            .waddr_in (wr_macro_addr),
            .wdata_in (wr_data_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == REGFILE_64X64) begin : g_kind
          fakeregfile_64x64 u_macro (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (rd_row_enable[r]),
            .wen_in   (wr_row_enable[r]),
            .raddr_in (rd_macro_addr),
            .waddr_in (wr_macro_addr),
            .wdata_in (wr_data_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == REGFILE_32X46) begin : g_kind
          fakeregfile_32x46 u_macro (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (rd_row_enable[r]),
            .wen_in   (wr_row_enable[r]),
            .raddr_in (rd_macro_addr),
            .waddr_in (wr_macro_addr),
            .wdata_in (wr_data_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end
  end else begin : g_flops
    logic [WIDTH-1:0] mem_r       [DEPTH];
    logic [WIDTH-1:0] read_word_r;

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem_r[i_wr_addr] <= i_wr_data;
      end
      if (i_rd_en) begin
        read_word_r <= mem_r[i_rd_addr];
      end
    end

    assign read_word = read_word_r;
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------

  // The enable flop has no reset because the wrapper has no reset port. Its
  // value only matters after the first read, when it is always known.
  // Without HOLD_OUTPUT the register loads in every cycle and the word is
  // valid only in the second cycle after its read, which saves the enable
  // on wide data that is always taken at that time. Without OUTPUT_REG the
  // row select drives o_rd_data, valid only in the cycle after the read, and
  // the user registers it behind its own select.
  if (OUTPUT_REG) begin : g_output_reg
    logic             read_pending_r;
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      read_pending_r <= i_rd_en;
      if (read_pending_r || !HOLD_OUTPUT) begin
        rd_data_r <= read_word;
      end
    end

    assign o_rd_data = rd_data_r;
  end else begin : g_no_output_reg
    assign o_rd_data = read_word;
  end

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------

  if (DEPTH < 2) begin : g_depth_check
    $error("pk_ram_1r1w needs a depth of at least two words");
  end

endmodule
