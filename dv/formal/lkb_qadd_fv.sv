// Proof harness of the duplicate quotient adder and the residue adder

`include "lkb_defs.vh"

module lkb_qadd_fv (
    input logic [`LKB_WORD_W-1:0] sum,
    input logic [  `LKB_WORD_W:0] carry,
    input logic [            1:0] cin,
    input logic [ `LKB_RES_W-1:0] res_a,
    input logic [ `LKB_RES_W-1:0] res_b
);

`ifdef FV_SEL
  localparam int Sel = `FV_SEL;
`else
  localparam int Sel = 0;
`endif

  // The main adder of the PE's quotient resolve, as written in lkb_mmpe
  logic [`LKB_WORD_W+1:0] dup_total;
  logic [`LKB_WORD_W+1:0] main_total;
  assign main_total = {2'b00, sum} + {1'b0, carry} + {{`LKB_WORD_W{1'b0}}, cin};

  lkb_mmqadd u_qadd (
      .sum  (sum),
      .carry(carry),
      .cin  (cin),
      .total(dup_total)
  );

  logic [`LKB_RES_W-1:0] res_sum;
  lkb_res_add u_res_add (
      .a  (res_a),
      .b  (res_b),
      .sum(res_sum)
  );

  // A 16x16 product folded to 16 bits by the same adder, as every residue multiplier does
  logic [31:0] product;
  logic [`LKB_RES_W-1:0] product_fold;
  assign product = {16'd0, res_a} * {16'd0, res_b};
  lkb_res_add u_fold (
      .a  (product[31:16]),
      .b  (product[15:0]),
      .sum(product_fold)
  );

  logic [16:0] plain;
  assign plain = {1'b0, res_a} + {1'b0, res_b};

  always_comb begin
    if (Sel == 0 || Sel == 1) f_qadd_agree : assert (dup_total == main_total);
    if (Sel == 0 || Sel == 2)
      f_res_add : assert (({1'b0, res_sum} % 17'd65535) == (plain % 17'd65535));
    if (Sel == 0 || Sel == 3)
      f_res_fold : assert (({16'd0, product_fold} % 32'd65535) == (product % 32'd65535));
  end

endmodule
