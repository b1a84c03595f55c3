// =============================================================================
// tb_pk_arb.sv : round-robin arbiter and bit search against models
// =============================================================================

`timescale 1ns / 1ps

// One search with random vectors and starts, against a wrapping scan
module find_next_harness #(
  parameter int N        = 128,
  parameter int PIPELINE = 0
) (
  input  logic clk,
  input  logic rst_n,
  output int   failures,
  output int   checks
);

  localparam int INDEX_W = (N > 1) ? $clog2(N) : 1;

  logic               valid;
  logic [      N-1:0] vec;
  logic [INDEX_W-1:0] start;
  logic               out_valid;
  logic               found;
  logic [INDEX_W-1:0] index;

  pk_find_next #(
    .N       (N),
    .PIPELINE(PIPELINE)
  ) u_dut (
    .i_clk  (clk),
    .i_rst_n(rst_n),
    .i_valid(valid),
    .i_vec  (vec),
    .i_start(start),
    .o_valid(out_valid),
    .o_found(found),
    .o_index(index)
  );

  bit expect_valid;
  bit expect_found;
  int expect_index;

  function automatic int scan(logic [N-1:0] bits, int first);
    for (int step = 0; step < N; step++) begin
      if (bits[(first+step)%N]) begin
        return (first + step) % N;
      end
    end
    return -1;
  endfunction

  initial begin
    failures     = 0;
    checks       = 0;
    valid        = 1'b0;
    vec          = '0;
    start        = '0;
    expect_valid = 1'b0;
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      expect_valid = 1'b0;
    end else begin
      // Registered result of the last cycle
      if (PIPELINE != 0) begin
        if (out_valid != expect_valid) begin
          failures++;
          $display("error: pk_find_next N=%0d: valid %0d, expected %0d", N, out_valid,
                   expect_valid);
        end else if (expect_valid) begin
          checks++;
          if (found != expect_found || (expect_found && int'(index) != expect_index)) begin
            failures++;
            $display("error: pk_find_next N=%0d: index %0d, expected %0d", N, index,
                     expect_index);
          end
        end
      end

      valid = ($urandom_range(9) != 0);
      for (int word = 0; word < (N + 31) / 32; word++) begin
        logic [31:0] bits;
        case ($urandom_range(3))
          0:       bits = '0;
          1:       bits = $urandom & $urandom & $urandom;
          default: bits = $urandom;
        endcase
        for (int bit_index = 0; bit_index < 32; bit_index++) begin
          if (32 * word + bit_index < N) begin
            vec[32*word+bit_index] = bits[bit_index];
          end
        end
      end
      start = INDEX_W'($urandom_range(N - 1));
      #1;
      expect_valid = valid;
      expect_index = scan(vec, int'(start));
      expect_found = (expect_index >= 0);
      if (PIPELINE == 0 && valid) begin
        checks++;
        if (!out_valid || found != expect_found ||
            (expect_found && int'(index) != expect_index)) begin
          failures++;
          $display("error: pk_find_next N=%0d: index %0d, expected %0d", N, index,
                   expect_index);
        end
      end
    end
  end

endmodule

// One arbiter with random requests and advances, against a pointer model
module rr_arb_harness #(
  parameter int N = 4
) (
  input  logic clk,
  input  logic rst_n,
  output int   failures,
  output int   checks
);

  localparam int INDEX_W = (N > 1) ? $clog2(N) : 1;

  logic [      N-1:0] req;
  logic               advance;
  logic               valid;
  logic [      N-1:0] grant;
  logic [INDEX_W-1:0] index;

  pk_rr_arb #(
    .N(N)
  ) u_dut (
    .i_clk    (clk),
    .i_rst_n  (rst_n),
    .i_req    (req),
    .i_advance(advance),
    .o_valid  (valid),
    .o_grant  (grant),
    .o_index  (index)
  );

  int pointer;
  int grants [N];

  initial begin
    failures = 0;
    checks   = 0;
    req      = '0;
    advance  = 1'b0;
    pointer  = 0;
    foreach (grants[requester]) begin
      grants[requester] = 0;
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      pointer = 0;
      advance = 1'b0;
    end else begin
      int expected;
      for (int requester = 0; requester < N; requester++) begin
        req[requester] = ($urandom_range(2) != 0);
      end
      #1;
      expected = -1;
      for (int step = 0; step < N; step++) begin
        if (req[(pointer+step)%N]) begin
          expected = (pointer + step) % N;
          break;
        end
      end
      checks++;
      if (valid != (expected >= 0) ||
          (expected >= 0 && (int'(index) != expected || grant != N'(1) << expected)) ||
          (expected < 0 && grant != '0)) begin
        failures++;
        $display("error: pk_rr_arb N=%0d: grant %0d, expected %0d", N, index, expected);
      end
      advance = valid && ($urandom_range(3) != 0);
      if (advance) begin
        pointer = (expected + 1) % N;
        grants[expected]++;
      end
    end
  end

endmodule

module tb_pk_arb;

  localparam int CYCLES = 30000;
  localparam int HARNESSES = 8;

  logic clk;
  logic rst_n;
  int   failures [HARNESSES];
  int   checks   [HARNESSES];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  find_next_harness #(
    .N       (128),
    .PIPELINE(0)
  ) u_find_128 (
    .clk     (clk),
    .rst_n   (rst_n),
    .failures(failures[0]),
    .checks  (checks[0])
  );

  find_next_harness #(
    .N       (128),
    .PIPELINE(1)
  ) u_find_128_pipe (
    .clk     (clk),
    .rst_n   (rst_n),
    .failures(failures[1]),
    .checks  (checks[1])
  );

  find_next_harness #(
    .N       (37),
    .PIPELINE(1)
  ) u_find_37_pipe (
    .clk     (clk),
    .rst_n   (rst_n),
    .failures(failures[2]),
    .checks  (checks[2])
  );

  find_next_harness #(
    .N       (5),
    .PIPELINE(0)
  ) u_find_5 (
    .clk     (clk),
    .rst_n   (rst_n),
    .failures(failures[3]),
    .checks  (checks[3])
  );

  rr_arb_harness #(
    .N(1)
  ) u_arb_1 (
    .clk     (clk),
    .rst_n   (rst_n),
    .failures(failures[4]),
    .checks  (checks[4])
  );

  rr_arb_harness #(
    .N(4)
  ) u_arb_4 (
    .clk     (clk),
    .rst_n   (rst_n),
    .failures(failures[5]),
    .checks  (checks[5])
  );

  rr_arb_harness #(
    .N(12)
  ) u_arb_12 (
    .clk     (clk),
    .rst_n   (rst_n),
    .failures(failures[6]),
    .checks  (checks[6])
  );

  rr_arb_harness #(
    .N(128)
  ) u_arb_128 (
    .clk     (clk),
    .rst_n   (rst_n),
    .failures(failures[7]),
    .checks  (checks[7])
  );

  int seed;
  int total;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (CYCLES / 2) @(negedge clk);

    // Reset in mid-traffic: the pointers return to zero
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    repeat (CYCLES / 2) @(negedge clk);

    total = 0;
    for (int harness = 0; harness < HARNESSES; harness++) begin
      total += failures[harness];
      if (checks[harness] < CYCLES / 2) begin
        total++;
        $display("error: harness %0d made only %0d checks", harness, checks[harness]);
      end
    end
    if (total == 0) begin
      $display("PASS pk_rr_arb pk_find_next");
    end else begin
      $display("FAIL pk_rr_arb pk_find_next: %0d errors", total);
    end
    $finish;
  end

endmodule
