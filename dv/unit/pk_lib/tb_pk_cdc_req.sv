// =============================================================================
// tb_pk_cdc_req.sv : clock crossing handshake with resets on either side
// =============================================================================

`timescale 1ns / 1ps

module tb_pk_cdc_req;

  localparam int WIDTH = 32;
  localparam int STAGES = 2;
  localparam int WORDS = 6000;
  localparam int MAX_WORD_TIME_CYCLES = 40;
  localparam int HANG_CYCLES = 60;
  localparam int RESET_EXCUSE_CYCLES = 8;

  // ---------------------------------------------------------------------------
  // Clocks and DUT
  // ---------------------------------------------------------------------------

  int               src_period;
  int               dst_period;
  int               slow_period;
  logic             src_clk;
  logic             dst_clk;
  logic             src_rst_n;
  logic             dst_rst_n;
  logic             src_valid;
  logic             src_ready;
  logic [WIDTH-1:0] src_data;
  logic             dst_valid;
  logic             dst_ready;
  logic [WIDTH-1:0] dst_data;

  pk_cdc_req #(
    .WIDTH (WIDTH),
    .STAGES(STAGES)
  ) u_dut (
    .i_src_clk  (src_clk),
    .i_src_rst_n(src_rst_n),
    .i_src_valid(src_valid),
    .o_src_ready(src_ready),
    .i_src_data (src_data),
    .i_dst_clk  (dst_clk),
    .i_dst_rst_n(dst_rst_n),
    .o_dst_valid(dst_valid),
    .i_dst_ready(dst_ready),
    .o_dst_data (dst_data)
  );

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    src_period  = 2 * $urandom_range(12, 3);
    dst_period  = 2 * $urandom_range(12, 3);
    slow_period = (src_period > dst_period) ? src_period : dst_period;
    src_clk     = 1'b0;
    dst_clk     = 1'b0;
    fork
      forever #(src_period / 2) src_clk = !src_clk;
      begin
        #($urandom_range(dst_period - 1));
        forever #(dst_period / 2) dst_clk = !dst_clk;
      end
    join_none
  end

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------

  int    taken_time     [int];
  int    next_word;
  int    last_delivered;
  int    delivered;
  int    excused;
  int    failures;
  string first_failure;

  // Times at which each side's reset was first seen by its own clock
  int    src_reset_times[$];
  int    dst_reset_times[$];
  int    last_take_time;

  bit    traffic_on;

  function automatic int now();
    return int'($time);
  endfunction

  function automatic void fail(string reason);
    if (failures == 0) begin
      first_failure = reason;
    end
    failures++;
    $display("%0d: error: %s", now(), reason);
  endfunction

  // A source reset excuses the words taken before it, and a destination
  // reset also those taken in the few cycles before its echo falls. A word
  // taken after a source reset is never excused by it.
  function automatic bit reset_excuses(int taken);
    foreach (src_reset_times[index]) begin
      if (src_reset_times[index] > taken &&
          src_reset_times[index] <= taken + MAX_WORD_TIME_CYCLES * slow_period) begin
        return 1'b1;
      end
    end
    foreach (dst_reset_times[index]) begin
      if (dst_reset_times[index] >= taken - RESET_EXCUSE_CYCLES * slow_period &&
          dst_reset_times[index] <= taken + MAX_WORD_TIME_CYCLES * slow_period) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Source: a word stays offered until it is taken
  bit src_in_reset_last;

  always @(posedge src_clk) begin
    if (!src_rst_n) begin
      if (!src_in_reset_last) begin
        src_reset_times.push_back(now());
      end
      src_in_reset_last = 1'b1;
    end else begin
      src_in_reset_last = 1'b0;
      if (src_valid && src_ready) begin
        taken_time[int'(src_data)] = now();
        last_take_time = now();
        next_word++;
      end
    end
  end

  always @(negedge src_clk) begin
    if (!src_rst_n) begin
      src_valid = 1'b0;
    end else if (!src_valid || src_ready) begin
      src_valid = traffic_on && ($urandom_range(3) != 0);
      src_data  = WIDTH'(next_word);
    end else begin
      src_data = WIDTH'(next_word);
    end
  end

  // Destination
  bit dst_in_reset_last;

  always @(posedge dst_clk) begin
    if (!dst_rst_n) begin
      if (!dst_in_reset_last) begin
        dst_reset_times.push_back(now());
      end
      dst_in_reset_last = 1'b1;
    end else begin
      dst_in_reset_last = 1'b0;
      if (dst_valid && dst_ready) begin
        int word;
        word = int'(dst_data);
        if (!taken_time.exists(word)) begin
          fail($sformatf("word %0d delivered but never taken", word));
        end else begin
          // Words skipped since the last delivery must have met a reset
          for (int lost = last_delivered + 1; lost < word; lost++) begin
            if (taken_time.exists(lost)) begin
              if (reset_excuses(taken_time[lost])) begin
                excused++;
              end else begin
                fail($sformatf("word %0d lost without a reset", lost));
              end
            end
          end
          if (word <= last_delivered) begin
            fail($sformatf("word %0d delivered again or out of order", word));
          end

          // A word taken before a source reset is late after STAGES + 1 cycles
          foreach (src_reset_times[index]) begin
            if (taken_time[word] < src_reset_times[index] &&
                now() > src_reset_times[index] + (STAGES + 1) * dst_period) begin
              fail($sformatf("word %0d delivered after a source reset", word));
            end
          end
          last_delivered = word;
          delivered++;
        end
      end
    end
  end

  always @(negedge dst_clk) begin
    dst_ready = ($urandom_range(3) != 0);
  end

  // Progress: a word offered to a source that is out of reset is taken soon
  // after both sides are out of reset
  int waiting_since;

  always @(posedge src_clk) begin
    if (!src_rst_n || !dst_rst_n || !src_valid || src_ready) begin
      waiting_since = now();
    end else if (now() - waiting_since > HANG_CYCLES * slow_period) begin
      fail("source not ready long after both resets");
      waiting_since = now();
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  task automatic reset_source();
    @(negedge src_clk);
    src_rst_n = 1'b0;
    repeat ($urandom_range(6, 1)) @(negedge src_clk);
    src_rst_n = 1'b1;
  endtask

  task automatic reset_destination();
    @(negedge dst_clk);
    dst_rst_n = 1'b0;
    repeat ($urandom_range(6, 1)) @(negedge dst_clk);
    dst_rst_n = 1'b1;
  endtask

  initial begin
    failures          = 0;
    next_word         = 1;
    last_delivered    = 0;
    delivered         = 0;
    excused           = 0;
    last_take_time    = 0;
    src_in_reset_last = 1'b0;
    dst_in_reset_last = 1'b0;
    waiting_since     = 0;
    traffic_on        = 1'b1;
    src_valid         = 1'b0;
    src_data          = '0;
    dst_ready         = 1'b0;
    src_rst_n         = 1'b0;
    dst_rst_n         = 1'b0;
    #1;
    repeat (4) @(negedge src_clk);
    src_rst_n = 1'b1;
    repeat (2) @(negedge dst_clk);
    dst_rst_n = 1'b1;

    while (next_word < WORDS) begin
      // Quiet traffic, then a reset of one side or both
      #(slow_period * $urandom_range(300, 40));
      case ($urandom_range(4))
        0: reset_source();
        1: reset_destination();
        // Second source reset while the source still waits for the echo of
        // the first, which the spacing rule allows
        2: begin
          reset_source();
          if (!u_dut.src_up_r) begin
            reset_source();
          end
        end
        // Second source reset as soon as the crossing is up again, the
        // earliest that the spacing rule allows once the source is up
        3: begin
          reset_source();
          do @(negedge src_clk); while (!(u_dut.src_up_r && u_dut.echo_sync));
          repeat ($urandom_range(8, 0)) @(negedge src_clk);
          reset_source();
        end
        default: begin
          fork
            reset_source();
            reset_destination();
          join
        end
      endcase
    end

    // Let the last words through
    traffic_on = 1'b0;
    #(slow_period * 2 * MAX_WORD_TIME_CYCLES);
    for (int lost = last_delivered + 1; lost < next_word; lost++) begin
      if (taken_time.exists(lost) && !reset_excuses(taken_time[lost])) begin
        fail($sformatf("word %0d never delivered", lost));
      end
    end
    $display("clocks %0d and %0d ns: %0d delivered, %0d lost to %0d resets", src_period,
             dst_period, delivered, excused, src_reset_times.size() + dst_reset_times.size());
    if (delivered < WORDS / 2) begin
      fail("too few words delivered");
    end
    if (failures == 0) begin
      $display("PASS pk_cdc_req");
    end else begin
      $display("FAIL pk_cdc_req: %s", first_failure);
    end
    $finish;
  end

endmodule
