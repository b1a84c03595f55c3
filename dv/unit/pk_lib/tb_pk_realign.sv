// =============================================================================
// tb_pk_realign.sv : byte packer checked against a byte-queue model
// =============================================================================

`timescale 1ns / 1ps

module tb_pk_realign #(
  parameter int BYTES = 128
);

  localparam int OFFSET_W = $clog2(BYTES);
  localparam int COUNT_W = $clog2(BYTES) + 1;
  localparam int DATA_W = 8 * BYTES;
  localparam int MAX_PACKET = 5 * BYTES + 7;
  localparam int RANDOM_PACKETS = 3000;
  localparam int RATE_PACKETS = 3000;
  localparam int WATCHDOG_CYCLES = 200;

  typedef struct {
    logic [  DATA_W-1:0] data;
    logic [OFFSET_W-1:0] offset;
    logic [ COUNT_W-1:0] bytes;
    logic                eop;
  } in_beat_t;

  typedef struct {
    byte unsigned data[$];
    bit           sop;
    bit           eop;
  } out_beat_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic                clk;
  logic                rst_n;
  logic                in_valid;
  logic                in_ready;
  logic [  DATA_W-1:0] in_data;
  logic [OFFSET_W-1:0] in_offset;
  logic [ COUNT_W-1:0] in_bytes;
  logic                in_eop;
  logic                out_valid;
  logic                out_ready;
  logic [  DATA_W-1:0] out_data;
  logic [ COUNT_W-1:0] out_bytes;
  logic                out_sop;
  logic                out_eop;

  pk_realign #(
    .BYTES(BYTES)
  ) u_dut (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .i_valid (in_valid),
    .o_ready (in_ready),
    .i_data  (in_data),
    .i_offset(in_offset),
    .i_bytes (in_bytes),
    .i_eop   (in_eop),
    .o_valid (out_valid),
    .i_ready (out_ready),
    .o_data  (out_data),
    .o_bytes (out_bytes),
    .o_sop   (out_sop),
    .o_eop   (out_eop)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------

  in_beat_t  input_beats [$];
  out_beat_t expected    [$];
  int        failures;
  string     first_failure;
  int        cycle;
  int        progress_cycle;
  int        in_gap_pct;
  int        out_gap_pct;

  // Bytes of the open packet that do not fill an output beat yet
  int        held;
  bit        stall_allowed;
  int        unexpected_stalls;
  int        extra_cycles;

  function automatic void fail(string reason);
    if (failures == 0) begin
      first_failure = reason;
    end
    failures++;
    $display("%0d: error: %s", cycle, reason);
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // Splits a random packet into input beats and expected output beats
  function automatic void add_packet();
    int           length;
    int           position;
    byte unsigned packet[$];

    length = (chance(30)) ? $urandom_range(2 * BYTES, 1) : $urandom_range(MAX_PACKET, 1);
    for (int index = 0; index < length; index++) begin
      packet.push_back(8'($urandom));
    end

    position = 0;
    while (position < length) begin
      in_beat_t beat;
      int       offset;
      int       count;
      offset = chance(50) ? 0 : $urandom_range(BYTES - 1);
      count  = $urandom_range(BYTES - offset, 1);
      if (count > length - position) begin
        count = length - position;
      end
      for (int index = 0; index < DATA_W / 32; index++) begin
        beat.data[32*index+:32] = $urandom;
      end
      for (int index = 0; index < count; index++) begin
        beat.data[8*(offset+index)+:8] = packet[position+index];
      end
      beat.offset = OFFSET_W'(offset);
      beat.bytes  = COUNT_W'(count);
      position += count;
      beat.eop = (position == length);
      input_beats.push_back(beat);
    end

    position = 0;
    while (position < length) begin
      out_beat_t beat;
      beat.sop = (position == 0);
      while (beat.data.size() < BYTES && position < length) begin
        beat.data.push_back(packet[position]);
        position++;
      end
      beat.eop = (position == length);
      expected.push_back(beat);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------

  bit accepted_last;

  task automatic step();
    @(negedge clk);
    cycle++;
    if (accepted_last) begin
      in_valid = 1'b0;
    end
    accepted_last = 1'b0;
    out_ready     = !chance(out_gap_pct);
    #1;

    if (out_valid && out_ready) begin
      if (expected.size() == 0) begin
        fail("output beat with nothing expected");
      end else begin
        out_beat_t beat;
        beat = expected.pop_front();
        if (int'(out_bytes) != beat.data.size() || out_sop != beat.sop || out_eop != beat.eop)
        begin
          fail($sformatf("beat of %0d bytes sop %0d eop %0d, expected %0d bytes sop %0d eop %0d",
                         out_bytes, out_sop, out_eop, beat.data.size(), beat.sop, beat.eop));
        end
        for (int index = 0; index < BYTES; index++) begin
          byte unsigned want;
          want = (index < beat.data.size()) ? beat.data[index] : 8'h00;
          if (out_data[8*index+:8] !== want) begin
            fail($sformatf("output byte %0d is %02x, expected %02x", index, out_data[8*index+:8],
                           want));
            break;
          end
        end
        progress_cycle = cycle;
      end
    end

    // A stall of the input is allowed only behind a stalled output, or once
    // after a last beat that leaves bytes over a full beat
    if (!in_ready && !stall_allowed && !(out_valid && !out_ready)) begin
      unexpected_stalls++;
      fail("input stalled without cause");
    end
    if (!in_ready && stall_allowed) begin
      extra_cycles++;
    end
    if (in_ready) begin
      stall_allowed = 1'b0;
    end

    if (!in_valid && input_beats.size() > 0 && !chance(in_gap_pct)) begin
      in_valid  = 1'b1;
      in_data   = input_beats[0].data;
      in_offset = input_beats[0].offset;
      in_bytes  = input_beats[0].bytes;
      in_eop    = input_beats[0].eop;
    end
    #1;
    if (in_valid && in_ready) begin
      int total;
      total = held + int'(in_bytes);
      if (in_eop) begin
        stall_allowed = stall_allowed || (total > BYTES);
        held          = 0;
      end else begin
        held = total % BYTES;
      end
      void'(input_beats.pop_front());
      accepted_last  = 1'b1;
      progress_cycle = cycle;
    end

    if (cycle - progress_cycle > WATCHDOG_CYCLES) begin
      fail("no progress");
      finish_run();
    end
  endtask

  task automatic finish_run();
    string name;
    name = $sformatf("pk_realign BYTES=%0d", BYTES);
    if (failures == 0) begin
      $display("PASS %s", name);
    end else begin
      $display("FAIL %s: %s", name, first_failure);
    end
    $finish;
  endtask

  task automatic run_packets(int count);
    for (int number = 0; number < count; number++) begin
      add_packet();
      while (input_beats.size() > 8) begin
        step();
      end
    end
    while (input_beats.size() > 0 || expected.size() > 0) begin
      step();
    end
  endtask

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    failures          = 0;
    cycle             = 0;
    progress_cycle    = 0;
    held              = 0;
    stall_allowed     = 1'b0;
    unexpected_stalls = 0;
    extra_cycles      = 0;
    accepted_last     = 1'b0;
    in_valid          = 1'b0;
    in_data           = '0;
    in_offset         = '0;
    in_bytes          = '0;
    in_eop            = 1'b0;
    out_ready         = 1'b0;

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Gaps and backpressure
    in_gap_pct  = 20;
    out_gap_pct = 30;
    run_packets(RANDOM_PACKETS);

    // Full rate
    in_gap_pct  = 0;
    out_gap_pct = 0;
    run_packets(RATE_PACKETS);
    $display("extra cycles for leftover bytes: %0d", extra_cycles);

    finish_run();
  end

endmodule
