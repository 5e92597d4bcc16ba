// Addition modulo 2^16-1 with end-around carry

`include "lkb_defs.vh"

module lkb_res_add (
    input  wire [`LKB_RES_W-1:0] a,
    input  wire [`LKB_RES_W-1:0] b,
    output wire [`LKB_RES_W-1:0] sum
);

  localparam RW = `LKB_RES_W;

  wire [RW:0] total = {1'b0, a} + {1'b0, b};

  // Both 0 and 0xFFFF stand for zero; the result never overflows 16 bits
  assign sum = total[RW-1:0] + {{(RW - 1) {1'b0}}, total[RW]};

endmodule
