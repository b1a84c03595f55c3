// =============================================================================
// tb_pk_crc32_step.sv : CRC-32 step checked against zlib
// =============================================================================

`timescale 1ns / 1ps

module tb_pk_crc32_step;

  localparam int BYTES = 16;
  localparam int MESSAGES = 20000;
  localparam int MAX_MESSAGE = 300;

  import "DPI-C" function int unsigned zlib_crc32_byte(
    input int unsigned  previous,
    input byte unsigned value
  );

  logic [ 31:0] crc_in;
  logic [127:0] data;
  logic [  4:0] count;
  logic [ 31:0] crc_out;

  pk_crc32_step u_dut (
    .i_crc  (crc_in),
    .i_data (data),
    .i_bytes(count),
    .o_crc  (crc_out)
  );

  int    failures;
  string first_failure;

  function automatic void fail(string reason);
    if (failures == 0) begin
      first_failure = reason;
    end
    failures++;
    $display("error: %s", reason);
  endfunction

  // Runs a message through the step in words of random length, with garbage
  // in the unused bytes, and returns the finished CRC
  task automatic hardware_crc(input byte unsigned message[], output int unsigned result);
    int position;
    crc_in   = 32'hFFFF_FFFF;
    position = 0;
    while (position < message.size()) begin
      int take;
      take = $urandom_range(BYTES, 1);
      if (take > message.size() - position) begin
        take = message.size() - position;
      end
      for (int index = 0; index < BYTES; index++) begin
        data[8*index+:8] = (index < take) ? message[position+index] : 8'($urandom);
      end
      count = 5'(take);
      #1;
      crc_in = crc_out;
      position += take;
    end
    result = ~crc_in;
  endtask

  int seed;

  initial begin
    byte unsigned message[];
    int unsigned  expected;
    int unsigned  seen;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    failures = 0;

    // Check value of the CRC-32 catalogue
    message = new[9];
    foreach (message[index]) begin
      message[index] = byte'("1" + index);
    end
    hardware_crc(message, seen);
    if (seen != 32'hCBF4_3926) begin
      fail($sformatf("check value %08x, expected cbf43926", seen));
    end

    // Random messages against zlib
    for (int number = 0; number < MESSAGES; number++) begin
      message = new[$urandom_range(MAX_MESSAGE, 1)];
      expected = 0;
      foreach (message[index]) begin
        message[index] = 8'($urandom);
        expected       = zlib_crc32_byte(expected, message[index]);
      end
      hardware_crc(message, seen);
      if (seen != expected) begin
        fail($sformatf("message of %0d bytes: %08x, zlib %08x", message.size(), seen, expected));
      end
    end

    // A zero count leaves the value unchanged
    crc_in = $urandom;
    data   = {4{$urandom}};
    count  = '0;
    #1;
    if (crc_out != crc_in) begin
      fail("zero bytes changed the value");
    end

    if (failures == 0) begin
      $display("PASS pk_crc32_step");
    end else begin
      $display("FAIL pk_crc32_step: %s", first_failure);
    end
    $finish;
  end

endmodule
