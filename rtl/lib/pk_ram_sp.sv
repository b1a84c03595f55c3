// =============================================================================
// pk_ram_sp.sv : one-port RAM wrapper with registered output
// =============================================================================

module pk_ram_sp #(
  parameter  int WIDTH       = 32,
  parameter  int DEPTH       = 256,
  parameter  bit HOLD_OUTPUT = 1'b1,
  parameter  bit OUTPUT_REG  = 1'b1,
  parameter  int MAX_ROWS    = 0,
  localparam int ADDR_W      = $clog2(DEPTH)
) (
  input  logic              i_clk,
  input  logic              i_en,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [ WIDTH-1:0] i_wdata,
  output logic [ WIDTH-1:0] o_rdata
);

  // ---------------------------------------------------------------------------
  // Macro selection
  // ---------------------------------------------------------------------------

  // Arrays up to this size stay in flops, because the flow rejects larger
  // inferred memories.
  localparam int FLOP_LIMIT_BITS = 4096;

`ifdef SYNTHESIS
  localparam bit MACROS_ENABLED = 1'b1;
`elsif PK_MACRO_MODELS
  localparam bit MACROS_ENABLED = 1'b1;
`else
  localparam bit MACROS_ENABLED = 1'b0;
`endif

  localparam bit USE_MACROS = MACROS_ENABLED && (WIDTH * DEPTH > FLOP_LIMIT_BITS);

  // ASAP7 one-port fakeram macros: words, bits, and LEF size in units of 10 nm
  localparam int KINDS        = 9;
  localparam int RAM7_256X256 = 0;
  localparam int RAM7_64X256  = 1;
  localparam int RAM7_2048X39 = 2;
  localparam int RAM7_256X32  = 3;
  localparam int RAM7_256X34  = 4;
  localparam int RAM7_128X64  = 5;
  localparam int RAM7_64X21   = 6;
  localparam int RAM7_64X25   = 7;
  localparam int RAM7_64X28   = 8;

  // Columns follow the kind numbers above
  localparam int KIND_DEPTH [KINDS] = '{ 256,   64,  2048,  256,  256,  128,   64,   64,   64};
  localparam int KIND_WIDTH [KINDS] = '{ 256,  256,    39,   32,   34,   64,   21,   25,   28};
  localparam int KIND_SIZE_X[KINDS] = '{3325, 3325,  2033,  836,  893, 1672,  551, 1311, 1463};
  localparam int KIND_SIZE_Y[KINDS] = '{8400, 4680, 16660, 4200, 4200, 2160, 1120,  600,  600};

  // Keep-out on each side of a macro in units of 10 nm: the 2 um placement
  // halo plus 1 um for pin access
  localparam longint HALO = 300;

  // Pick the macro whose tiling has the smallest footprint including halos.
  // Halos make many small macros cost more than a few large ones. MAX_ROWS
  // keeps to kinds deep enough for that many macro rows, because every row
  // adds a select stage in front of the output register.
  function automatic int best_kind();
    longint lowest_cost;
    longint kind_cost;
    int     best_index;
    int     kind_rows  [KINDS];
    int     kind_tiles;
    bit     allowed;
    bit     any_allowed;
    any_allowed = 1'b0;
    for (int kind = 0; kind < KINDS; kind++) begin
      kind_rows[kind] = (DEPTH + KIND_DEPTH[kind] - 1) / KIND_DEPTH[kind];
      any_allowed |= (MAX_ROWS == 0) || (kind_rows[kind] <= MAX_ROWS);
    end
    best_index  = 0;
    lowest_cost = -1;
    for (int kind = 0; kind < KINDS; kind++) begin
      allowed    = !any_allowed || (MAX_ROWS == 0) || (kind_rows[kind] <= MAX_ROWS);
      kind_tiles = ((WIDTH + KIND_WIDTH[kind] - 1) / KIND_WIDTH[kind]) * kind_rows[kind];
      kind_cost  = longint'(kind_tiles) * (longint'(KIND_SIZE_X[kind]) + 2 * HALO) *
                   (longint'(KIND_SIZE_Y[kind]) + 2 * HALO);
      if (allowed && (lowest_cost < 0 || kind_cost < lowest_cost)) begin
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
    logic [            ROWS-1:0] row_enable;
    logic [           ROW_W-1:0] row;
    logic [           ROW_W-1:0] read_row_r;
    logic [    MACRO_ADDR_W-1:0] macro_addr;
    logic [COLS*MACRO_WIDTH-1:0] wdata_padded;
    logic [COLS*MACRO_WIDTH-1:0] row_rdata    [ROWS];

    if (ROWS > 1) begin : g_rows
      assign row = i_addr[ADDR_W-1:MACRO_ADDR_W];
      assign macro_addr = i_addr[MACRO_ADDR_W-1:0];
    end else if (ADDR_W < MACRO_ADDR_W) begin : g_short
      assign row = '0;
      assign macro_addr = MACRO_ADDR_W'(i_addr);
    end else begin : g_single
      assign row = '0;
      assign macro_addr = i_addr;
    end

    always_comb begin
      row_enable = '0;
      row_enable[row] = i_en;
    end

    if (COLS * MACRO_WIDTH > WIDTH) begin : g_pad
      assign wdata_padded = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, i_wdata};
    end else begin : g_no_pad
      assign wdata_padded = i_wdata;
    end

    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        read_row_r <= row;
      end
    end

    // Row select after the macro outputs
    assign read_word = row_rdata[read_row_r][WIDTH-1:0];

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (KIND == RAM7_256X256) begin : g_kind
          fakeram7_256x256 u_macro (
            .clk    (i_clk),
            .ce_in  (row_enable[r]),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == RAM7_64X256) begin : g_kind
          fakeram7_64x256 u_macro (
            .clk    (i_clk),
            .ce_in  (row_enable[r]),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == RAM7_2048X39) begin : g_kind
          fakeram7_2048x39 u_macro (
            .clk    (i_clk),
            .ce_in  (row_enable[r]),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == RAM7_256X32) begin : g_kind
          fakeram7_256x32 u_macro (
            .clk    (i_clk),
            .ce_in  (row_enable[r]),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == RAM7_256X34) begin : g_kind
          fakeram7_256x34 u_macro (
            .clk    (i_clk),
            .ce_in  (row_enable[r]),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == RAM7_128X64) begin : g_kind
          fakeram7_128x64 u_macro (
            .clk    (i_clk),
            .ce_in  (row_enable[r]),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == RAM7_64X21) begin : g_kind
          fakeram7_64x21 u_macro (
            .clk    (i_clk),
            .ce_in  (row_enable[r]),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == RAM7_64X25) begin : g_kind
          fakeram7_64x25 u_macro (
            .clk    (i_clk),
            .ce_in  (row_enable[r]),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == RAM7_64X28) begin : g_kind
          fakeram7_64x28 u_macro (
            .clk    (i_clk),
            .ce_in  (row_enable[r]),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end
  end else begin : g_flops
    logic [WIDTH-1:0] mem_r       [DEPTH];
    logic [WIDTH-1:0] read_word_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          read_word_r <= mem_r[i_addr];
        end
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
  // row select drives o_rdata, valid only in the cycle after the read, and
  // the user registers it behind its own select.
  if (OUTPUT_REG) begin : g_output_reg
    logic             read_pending_r;
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      read_pending_r <= i_en && !i_we;
      if (read_pending_r || !HOLD_OUTPUT) begin
        rdata_r <= read_word;
      end
    end

    assign o_rdata = rdata_r;
  end else begin : g_no_output_reg
    assign o_rdata = read_word;
  end

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------

  if (DEPTH < 2) begin : g_depth_check
    $error("pk_ram_sp needs a depth of at least two words");
  end

endmodule
