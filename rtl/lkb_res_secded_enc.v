// SECDED encoder for a 16-bit slot tag (extended Hamming, 22 bits)

`include "lkb_defs.vh"

module lkb_res_secded_enc (
    input  wire [`LKB_RES_W-1:0] data,
    output reg  [          21:0] code
);

  // Code bit k holds Hamming position k; position 0 is the overall parity
  integer position;
  integer data_index;
  integer check;

  always @(*) begin
    code = 22'd0;
    data_index = 0;
    for (position = 3; position < 22; position = position + 1) begin
      if ((position & (position - 1)) != 0) begin
        code[position] = data[data_index];
        data_index = data_index + 1;
      end
    end
    for (check = 0; check < 5; check = check + 1) begin
      for (position = 3; position < 22; position = position + 1) begin
        if (((position >> check) & 1) == 1) code[1<<check] = code[1<<check] ^ code[position];
      end
    end
    code[0] = ^code[21:1];
  end

endmodule
