// SECDED decoder, extended Hamming (39,32)

`include "lkb_defs.vh"

module lkb_secded_dec (
    input  wire [`LKB_CODE_W-1:0] code,
    output wire [`LKB_WORD_W-1:0] data,
    output wire                   corrected,
    output wire                   uncorrectable
);

  localparam WORD_W = `LKB_WORD_W;
  localparam CODE_W = `LKB_CODE_W;
  localparam HAMMING_W = 6;
  localparam LAST_POSITION = CODE_W - 1;

  function integer data_position;
    input integer index;
    integer position;
    integer count;
    begin
      data_position = 0;
      count = 0;
      for (position = 3; position < 64; position = position + 1) begin
        if ((position & (position - 1)) != 0) begin
          if (count == index) data_position = position;
          count = count + 1;
        end
      end
    end
  endfunction

  // Only the Hamming bits of the re-encoded word are compared
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   CODE_W-1:0] expected;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [HAMMING_W-1:0] syndrome;
  wire                 parity_error;
  wire                 single;

  // Re-encoding the stored data cancels the inverted check bits
  lkb_secded_enc u_enc (
      .data(code[WORD_W-1:0]),
      .code(expected)
  );

  assign syndrome = expected[WORD_W+:HAMMING_W] ^ code[WORD_W+:HAMMING_W];
  assign parity_error = ^code;

  // Odd parity with a syndrome past the last position means three or more flips
  assign single = parity_error && (syndrome <= LAST_POSITION);
  assign corrected = single;
  assign uncorrectable = (parity_error && (syndrome > LAST_POSITION)) ||
                         (!parity_error && (syndrome != {HAMMING_W{1'b0}}));

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < WORD_W; bit_index = bit_index + 1) begin : g_correct
      localparam integer POSITION = data_position(bit_index);
      assign data[bit_index] = code[bit_index] ^ (single && (syndrome == POSITION[HAMMING_W-1:0]));
    end
  endgenerate

endmodule
