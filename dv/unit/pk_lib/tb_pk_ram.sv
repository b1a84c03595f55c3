// =============================================================================
// tb_pk_ram.sv : RAM wrappers, macro tiling and flops, against a model
// =============================================================================

`timescale 1ns / 1ps

// One wrapper with random accesses over a small address set, so that reads
// often meet writes to the same word
module ram_harness #(
  parameter bit TWO_PORT = 1'b0,
  parameter int WIDTH    = 32,
  parameter int DEPTH    = 64,
  parameter bit MACROS   = 1'b0
) (
  input  logic clk,
  output int   failures,
  output int   reads
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int LATENCY = 2;

  logic              write;
  logic [ADDR_W-1:0] write_addr;
  logic [ WIDTH-1:0] write_data;
  logic              read;
  logic [ADDR_W-1:0] read_addr;
  logic [ WIDTH-1:0] read_data;
  logic              storage_is_macro;

  if (TWO_PORT) begin : g_two_port
    pk_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
    ) u_dut (
      .i_clk    (clk),
      .i_wr_en  (write),
      .i_wr_addr(write_addr),
      .i_wr_data(write_data),
      .i_rd_en  (read),
      .i_rd_addr(read_addr),
      .o_rd_data(read_data)
    );

    assign storage_is_macro = u_dut.USE_MACROS;
  end else begin : g_one_port
    pk_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
    ) u_dut (
      .i_clk  (clk),
      .i_en   (read || write),
      .i_we   (write),
      .i_addr (write ? write_addr : read_addr),
      .i_wdata(write_data),
      .o_rdata(read_data)
    );

    assign storage_is_macro = u_dut.USE_MACROS;
  end

  logic [WIDTH-1:0] model      [DEPTH];
  bit               known      [DEPTH];
  logic [WIDTH-1:0] pipe_data  [LATENCY];
  bit               pipe_valid [LATENCY];
  bit               pipe_known [LATENCY];
  logic [WIDTH-1:0] shown;
  bit               shown_known;
  int               hot        [4];
  string            name;

  function automatic logic [ADDR_W-1:0] pick_addr();
    if ($urandom_range(1) == 1) begin
      return ADDR_W'(hot[$urandom_range(3)]);
    end
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  initial begin
    name = $sformatf("%s WIDTH=%0d DEPTH=%0d", TWO_PORT ? "pk_ram_1r1w" : "pk_ram_sp", WIDTH,
                     DEPTH);
    failures    = 0;
    reads       = 0;
    shown_known = 1'b0;
    write       = 1'b0;
    read        = 1'b0;
    write_addr  = '0;
    read_addr   = '0;
    write_data  = '0;
    foreach (known[index]) begin
      known[index] = 1'b0;
    end
    foreach (pipe_valid[index]) begin
      pipe_valid[index] = 1'b0;
    end
    foreach (hot[index]) begin
      hot[index] = $urandom_range(DEPTH - 1);
    end
  end

  always @(negedge clk) begin
    if (storage_is_macro != MACROS) begin
      failures++;
      $display("error: %s does not use the expected storage", name);
    end

    // Data of the read two cycles ago, then held until the next one lands
    if (pipe_valid[LATENCY-1]) begin
      shown       = pipe_data[LATENCY-1];
      shown_known = pipe_known[LATENCY-1];
      reads++;
    end
    if (shown_known && read_data !== shown) begin
      failures++;
      if (failures <= 5) begin
        $display("error: %s read %h, expected %h", name, read_data, shown);
      end
    end

    for (int stage = LATENCY - 1; stage > 0; stage--) begin
      pipe_valid[stage] = pipe_valid[stage-1];
      pipe_data[stage]  = pipe_data[stage-1];
      pipe_known[stage] = pipe_known[stage-1];
    end

    // A one-port RAM reads or writes, a two-port RAM can do both
    write      = ($urandom_range(2) == 0);
    write_addr = pick_addr();
    write_data = WIDTH'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                         $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                         $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                         $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                         $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                         $urandom, $urandom});
    read      = TWO_PORT ? ($urandom_range(1) == 0) : (!write && $urandom_range(1) == 0);
    read_addr = pick_addr();

    // The read sees the old word when it meets a write to the same address
    pipe_valid[0] = read;
    pipe_data[0]  = model[read_addr];
    pipe_known[0] = known[read_addr];
    if (write) begin
      model[write_addr] = write_data;
      known[write_addr] = 1'b1;
    end
  end

endmodule

module tb_pk_ram;

  localparam int CYCLES = 40000;
  localparam int HARNESSES = 10;

`ifdef PK_MACRO_MODELS
  localparam bit MACROS = 1'b1;
`else
  localparam bit MACROS = 1'b0;
`endif

  logic clk;
  int   failures [HARNESSES];
  int   reads    [HARNESSES];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  ram_harness #(
    .TWO_PORT(1'b0),
    .WIDTH   (1024),
    .DEPTH   (512),
    .MACROS  (MACROS)
  ) u_sp_page (
    .clk     (clk),
    .failures(failures[0]),
    .reads   (reads[0])
  );

  ram_harness #(
    .TWO_PORT(1'b0),
    .WIDTH   (39),
    .DEPTH   (4096),
    .MACROS  (MACROS)
  ) u_sp_deep (
    .clk     (clk),
    .failures(failures[1]),
    .reads   (reads[1])
  );

  ram_harness #(
    .TWO_PORT(1'b0),
    .WIDTH   (300),
    .DEPTH   (20),
    .MACROS  (MACROS)
  ) u_sp_shallow (
    .clk     (clk),
    .failures(failures[2]),
    .reads   (reads[2])
  );

  ram_harness #(
    .TWO_PORT(1'b0),
    .WIDTH   (32),
    .DEPTH   (64),
    .MACROS  (1'b0)
  ) u_sp_flops (
    .clk     (clk),
    .failures(failures[3]),
    .reads   (reads[3])
  );

  ram_harness #(
    .TWO_PORT(1'b0),
    .WIDTH   (39),
    .DEPTH   (5000),
    .MACROS  (MACROS)
  ) u_sp_three_rows (
    .clk     (clk),
    .failures(failures[8]),
    .reads   (reads[8])
  );

  ram_harness #(
    .TWO_PORT(1'b1),
    .WIDTH   (300),
    .DEPTH   (16),
    .MACROS  (MACROS)
  ) u_1r1w_shallow (
    .clk     (clk),
    .failures(failures[9]),
    .reads   (reads[9])
  );

  ram_harness #(
    .TWO_PORT(1'b1),
    .WIDTH   (64),
    .DEPTH   (256),
    .MACROS  (MACROS)
  ) u_1r1w_table (
    .clk     (clk),
    .failures(failures[4]),
    .reads   (reads[4])
  );

  ram_harness #(
    .TWO_PORT(1'b1),
    .WIDTH   (12),
    .DEPTH   (1024),
    .MACROS  (MACROS)
  ) u_1r1w_narrow (
    .clk     (clk),
    .failures(failures[5]),
    .reads   (reads[5])
  );

  ram_harness #(
    .TWO_PORT(1'b1),
    .WIDTH   (100),
    .DEPTH   (50),
    .MACROS  (MACROS)
  ) u_1r1w_odd (
    .clk     (clk),
    .failures(failures[6]),
    .reads   (reads[6])
  );

  ram_harness #(
    .TWO_PORT(1'b1),
    .WIDTH   (16),
    .DEPTH   (32),
    .MACROS  (1'b0)
  ) u_1r1w_flops (
    .clk     (clk),
    .failures(failures[7]),
    .reads   (reads[7])
  );

  int    seed;
  int    total;
  string storage;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    storage = "flops";
    if (MACROS) begin
      storage = "macros";
    end
    repeat (CYCLES) @(negedge clk);
    total = 0;
    for (int harness = 0; harness < HARNESSES; harness++) begin
      total += failures[harness];
      if (reads[harness] < CYCLES / 8) begin
        total++;
        $display("error: harness %0d made only %0d reads", harness, reads[harness]);
      end
    end
    if (total == 0) begin
      $display("PASS pk_ram_sp pk_ram_1r1w %s", storage);
    end else begin
      $display("FAIL pk_ram_sp pk_ram_1r1w %s: %0d errors", storage, total);
    end
    $finish;
  end

endmodule
