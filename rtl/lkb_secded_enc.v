// SECDED encoder, extended Hamming (39,32)

`include "lkb_defs.vh"

module lkb_secded_enc (
    input  wire [`LKB_WORD_W-1:0] data,
    output wire [`LKB_CODE_W-1:0] code
);

  localparam WORD_W = `LKB_WORD_W;
  localparam HAMMING_W = 6;

  // Check bits 0 and 1 are stored inverted. An all-zero or stuck-low macro
  // output then decodes as a double error instead of a clean zero word.
  localparam [HAMMING_W-1:0] CHECK_INVERT = 6'b000011;

  // Data bit i sits at the i-th Hamming position that is not a power of two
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

  function [WORD_W-1:0] check_mask;
    input [4:0] check;
    integer index;
    integer position;
    begin
      check_mask = {WORD_W{1'b0}};
      for (index = 0; index < WORD_W; index = index + 1) begin
        position = data_position(index);
        check_mask[index] = position[check];
      end
    end
  endfunction

  wire [HAMMING_W-1:0] hamming;

  genvar check;
  generate
    for (check = 0; check < HAMMING_W; check = check + 1) begin : g_check
      localparam [WORD_W-1:0] MASK = check_mask(check);
      assign hamming[check] = ^(data & MASK);
    end
  endgenerate

  // Data in bits 31:0, Hamming checks in 37:32, overall parity in 38
  assign code = {^{data, hamming}, hamming ^ CHECK_INVERT, data};

endmodule
