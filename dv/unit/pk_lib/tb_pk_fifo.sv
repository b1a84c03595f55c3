// =============================================================================
// tb_pk_fifo.sv : FIFOs and the skid checked against a queue model
// =============================================================================

`timescale 1ns / 1ps

// One FIFO with its own random traffic and model
module fifo_harness #(
  parameter bit USE_RAM      = 1'b0,
  parameter bit OUTPUT_FLOPS = 1'b0,
  parameter int WIDTH        = 8,
  parameter int DEPTH        = 4
) (
  input  logic clk,
  input  logic rst_n,
  input  int   push_pct,
  input  int   pop_pct,
  input  bit   check_rate,
  output int   failures,
  output int   pops
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic               in_valid;
  logic               in_ready;
  logic [  WIDTH-1:0] in_data;
  logic               out_valid;
  logic               out_ready;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  if (USE_RAM) begin : g_ram
    pk_fifo_ram #(
      .WIDTH       (WIDTH),
      .DEPTH       (DEPTH),
      .OUTPUT_FLOPS(OUTPUT_FLOPS)
    ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .o_ready(in_ready),
      .i_data (in_data),
      .o_valid(out_valid),
      .i_ready(out_ready),
      .o_data (out_data),
      .o_count(count)
    );
  end else begin : g_flop
    pk_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
    ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .o_ready(in_ready),
      .i_data (in_data),
      .o_valid(out_valid),
      .i_ready(out_ready),
      .o_data (out_data),
      .o_count(count)
    );
  end

  logic [WIDTH-1:0] model[$];
  string            name;

  function automatic void fail(string reason);
    failures++;
    if (failures <= 5) begin
      $display("%0t %s: error: %s", $time, name, reason);
    end
  endfunction

  initial begin
    name          = $sformatf("%s WIDTH=%0d DEPTH=%0d OUTPUT_FLOPS=%0d",
                              USE_RAM ? "pk_fifo_ram" : "pk_fifo", WIDTH, DEPTH, OUTPUT_FLOPS);
    failures      = 0;
    pops          = 0;
    in_valid      = 1'b0;
    in_data       = '0;
    out_ready     = 1'b0;
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      model.delete();
      in_valid  = 1'b0;
      out_ready = 1'b0;
    end else begin
      // Outputs against the model
      if (int'(count) != model.size()) begin
        fail($sformatf("count %0d, model %0d", count, model.size()));
      end
      if (in_ready != (model.size() < DEPTH)) begin
        fail($sformatf("ready %0d with %0d words", in_ready, model.size()));
      end
      if (out_valid && (model.size() == 0 || out_data !== model[0])) begin
        fail("wrong word at the head");
      end
      if (out_valid != (model.size() > 0)) begin
        fail("valid does not match the count");
      end
      if (check_rate && !(out_valid && in_ready)) begin
        fail("one push and one pop per cycle not sustained");
      end

      // Next transfers
      in_valid  = ($urandom_range(99) < push_pct);
      in_data   = WIDTH'({$urandom, $urandom});
      out_ready = ($urandom_range(99) < pop_pct);
      if (out_valid && out_ready) begin
        void'(model.pop_front());
        pops++;
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
      end
    end
  end

endmodule

// The skid with a source that holds its word until it is taken
module skid_harness #(
  parameter int WIDTH = 8
) (
  input  logic clk,
  input  logic rst_n,
  input  int   push_pct,
  input  int   pop_pct,
  output int   failures,
  output int   pops
);

  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;
  logic [WIDTH-1:0] model     [$];
  bit               first;

  pk_skid #(
    .WIDTH(WIDTH)
  ) u_dut (
    .i_clk  (clk),
    .i_rst_n(rst_n),
    .i_valid(in_valid),
    .o_ready(in_ready),
    .i_data (in_data),
    .o_valid(out_valid),
    .i_ready(out_ready),
    .o_data (out_data)
  );

  function automatic void fail(string reason);
    failures++;
    if (failures <= 5) begin
      $display("%0t pk_skid WIDTH=%0d: error: %s", $time, WIDTH, reason);
    end
  endfunction

  initial begin
    failures  = 0;
    pops      = 0;
    in_valid  = 1'b0;
    in_data   = '0;
    out_ready = 1'b0;
  end

  // The outputs are combinational from the inputs, so they are checked a
  // little after the inputs change
  always @(negedge clk) begin
    if (!rst_n) begin
      model.delete();
      in_valid  = 1'b0;
      out_ready = 1'b0;
      first     = 1'b1;
    end else begin
      if (in_ready && (model.size() != 0)) begin
        fail("ready while a word waits");
      end
      if (!in_ready && (model.size() == 0) && !first) begin
        fail("not ready while empty");
      end
      if (model.size() > 1) begin
        fail("more than one word held");
      end
      first = 1'b0;

      if (!(in_valid && !in_ready)) begin
        in_valid = ($urandom_range(99) < push_pct);
        in_data  = WIDTH'({$urandom, $urandom});
      end
      out_ready = ($urandom_range(99) < pop_pct);
      #1;
      if (in_valid && in_ready) begin
        model.push_back(in_data);
      end
      if (out_valid != (model.size() > 0)) begin
        fail("valid does not match the words taken");
      end
      if (out_valid && (out_data !== model[0])) begin
        fail("wrong word at the output");
      end
      if (out_valid && out_ready) begin
        void'(model.pop_front());
        pops++;
      end
    end
  end

endmodule

module tb_pk_fifo;

  localparam int PHASE_CYCLES = 20000;

  logic clk;
  logic rst_n;
  int   push_pct;
  int   pop_pct;
  bit   check_rate;
  int   failures [7];
  int   pops     [7];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  fifo_harness #(
    .USE_RAM(1'b0),
    .WIDTH  (8),
    .DEPTH  (1)
  ) u_flop_one (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_pct  (push_pct),
    .pop_pct   (pop_pct),
    .check_rate(1'b0),
    .failures  (failures[0]),
    .pops      (pops[0])
  );

  fifo_harness #(
    .USE_RAM(1'b0),
    .WIDTH  (16),
    .DEPTH  (5)
  ) u_flop_five (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_pct  (push_pct),
    .pop_pct   (pop_pct),
    .check_rate(1'b0),
    .failures  (failures[1]),
    .pops      (pops[1])
  );

  fifo_harness #(
    .USE_RAM(1'b1),
    .WIDTH  (40),
    .DEPTH  (48)
  ) u_ram_48 (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_pct  (push_pct),
    .pop_pct   (pop_pct),
    .check_rate(check_rate),
    .failures  (failures[2]),
    .pops      (pops[2])
  );

  fifo_harness #(
    .USE_RAM(1'b1),
    .WIDTH  (12),
    .DEPTH  (4)
  ) u_ram_4 (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_pct  (push_pct),
    .pop_pct   (pop_pct),
    .check_rate(1'b0),
    .failures  (failures[3]),
    .pops      (pops[3])
  );

  fifo_harness #(
    .USE_RAM(1'b0),
    .WIDTH  (24),
    .DEPTH  (2)
  ) u_flop_two (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_pct  (push_pct),
    .pop_pct   (pop_pct),
    .check_rate(1'b0),
    .failures  (failures[4]),
    .pops      (pops[4])
  );

  fifo_harness #(
    .USE_RAM     (1'b1),
    .OUTPUT_FLOPS(1'b1),
    .WIDTH       (40),
    .DEPTH       (48)
  ) u_ram_48_flops (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_pct  (push_pct),
    .pop_pct   (pop_pct),
    .check_rate(check_rate),
    .failures  (failures[5]),
    .pops      (pops[5])
  );

  skid_harness #(
    .WIDTH(20)
  ) u_skid (
    .clk     (clk),
    .rst_n   (rst_n),
    .push_pct(push_pct),
    .pop_pct (pop_pct),
    .failures(failures[6]),
    .pops    (pops[6])
  );

  int seed;
  int total;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    check_rate = 1'b0;
    push_pct   = 0;
    pop_pct    = 0;
    rst_n      = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Balanced, filling and emptying traffic
    push_pct = 50;
    pop_pct  = 50;
    repeat (PHASE_CYCLES) @(negedge clk);
    push_pct = 80;
    pop_pct  = 30;
    repeat (PHASE_CYCLES) @(negedge clk);
    push_pct = 30;
    pop_pct  = 80;
    repeat (PHASE_CYCLES) @(negedge clk);

    // Reset in mid-traffic
    push_pct = 60;
    pop_pct  = 60;
    repeat (PHASE_CYCLES / 10) @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    repeat (PHASE_CYCLES / 10) @(negedge clk);

    // Continuous push and pop from a half-full RAM FIFO
    push_pct = 100;
    pop_pct  = 0;
    repeat (24) @(negedge clk);
    pop_pct = 100;
    repeat (8) @(negedge clk);
    check_rate = 1'b1;
    repeat (PHASE_CYCLES / 4) @(negedge clk);
    check_rate = 1'b0;
    repeat (2) @(negedge clk);

    total = 0;
    foreach (failures[index]) begin
      total += failures[index];
      if (pops[index] < 1000) begin
        total++;
        $display("error: harness %0d moved only %0d words", index, pops[index]);
      end
    end
    if (total == 0) begin
      $display("PASS pk_fifo pk_fifo_ram pk_skid");
    end else begin
      $display("FAIL pk_fifo pk_fifo_ram pk_skid: %0d errors", total);
    end
    $finish;
  end

endmodule
