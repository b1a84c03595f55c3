// =============================================================================
// pk_crc32_step.sv : CRC-32 update over one 16-byte word
// =============================================================================

module pk_crc32_step (
  input  logic [ 31:0] i_crc,
  input  logic [127:0] i_data,
  input  logic [  4:0] i_bytes,
  output logic [ 31:0] o_crc
);

  localparam int BYTES   = 16;
  localparam int WORD_W  = 8 * BYTES;
  localparam int CRC_W   = 32;
  localparam int SHIFT_W = 5;

  localparam logic [SHIFT_W-1:0] WORD_BYTES = SHIFT_W'(BYTES);
  localparam logic [CRC_W-1:0]   POLY       = 32'hEDB8_8320;

  // ---------------------------------------------------------------------------
  // Constant matrix
  // ---------------------------------------------------------------------------

  // Reflected CRC of a whole word from a zero register, one bit at a time
  function automatic logic [CRC_W-1:0] serial_crc(logic [WORD_W-1:0] message);
    logic [CRC_W-1:0] remainder;
    logic             feedback_bit;
    remainder = '0;
    for (int bit_index = 0; bit_index < WORD_W; bit_index++) begin
      feedback_bit = remainder[0] ^ message[bit_index];
      remainder    = remainder >> 1;
      if (feedback_bit) begin
        remainder = remainder ^ POLY;
      end
    end
    return remainder;
  endfunction

  // Row i lists the word bits whose parity gives CRC bit i
  function automatic logic [CRC_W-1:0][WORD_W-1:0] build_taps();
    logic [ CRC_W-1:0][WORD_W-1:0] tap_matrix;
    logic [WORD_W-1:0]             unit_message;
    logic [ CRC_W-1:0]             tap_column;
    for (int word_bit = 0; word_bit < WORD_W; word_bit++) begin
      unit_message           = '0;
      unit_message[word_bit] = 1'b1;
      tap_column             = serial_crc(unit_message);
      for (int crc_bit = 0; crc_bit < CRC_W; crc_bit++) begin
        tap_matrix[crc_bit][word_bit] = tap_column[crc_bit];
      end
    end
    return tap_matrix;
  endfunction

  localparam logic [CRC_W-1:0][WORD_W-1:0] TAPS = build_taps();

  // ---------------------------------------------------------------------------
  // Alignment
  // ---------------------------------------------------------------------------

  // The used bytes are moved to the end of the word behind zero bytes, which
  // leave a zero register unchanged, so one fixed matrix serves every length.
  // The running value is folded into the first four used bytes. With fewer
  // than four bytes its upper part passes the word and is added at the end.
  logic [       BYTES-1:0] byte_keep;
  logic [      WORD_W-1:0] data_kept;
  logic [     SHIFT_W-1:0] shift_bytes;
  logic [WORD_W+CRC_W-1:0] folded;
  logic [WORD_W+CRC_W-1:0] aligned;
  logic [      WORD_W-1:0] window;
  logic [       CRC_W-1:0] tail;

  always_comb begin
    for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
      byte_keep[byte_index] = (byte_index < int'(i_bytes));
      data_kept[8*byte_index+:8] = i_data[8*byte_index+:8] & {8{byte_keep[byte_index]}};
    end
  end

  assign shift_bytes = WORD_BYTES - i_bytes;
  assign folded      = {{CRC_W{1'b0}}, data_kept} ^ {{WORD_W{1'b0}}, i_crc};
  assign aligned     = folded << {shift_bytes, 3'b000};
  assign window      = aligned[WORD_W-1:0];
  assign tail        = aligned[WORD_W+:CRC_W];

  // ---------------------------------------------------------------------------
  // Matrix product
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int crc_bit = 0; crc_bit < CRC_W; crc_bit++) begin
      o_crc[crc_bit] = tail[crc_bit] ^ (^(window & TAPS[crc_bit]));
    end
  end

endmodule
