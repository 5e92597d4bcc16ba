// Proof harness of the accumulate stage of a PE: both trees and the fix-pass delay line

`include "lkb_defs.vh"

module lkb_acc_fv (
    input logic                   clk,
    input logic                   flush,
    input logic                   fix_shift,
    input logic                   fix_acc_t,
    input logic                   fix_low,
    input logic                   link_use,
    input logic                   acc_en,
    input logic [`LKB_WORD_W-1:0] s_link_sum,
    input logic [  `LKB_WORD_W:0] s_link_carry,
    input logic [           64:0] prod_sum,
    input logic [           64:0] prod_carry,
    input logic [           34:0] hi_sum_in,
    input logic [           34:0] hi_carry_in
);

`ifdef FV_SEL
  localparam int Sel = `FV_SEL;
`else
  localparam int Sel = 0;
`endif

  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;

  logic [`LKB_WORD_W-1:0] out_sum;
  logic [  `LKB_WORD_W:0] out_carry;
  logic                   out_sum_par;
  logic                   out_carry_par;
  logic [           34:0] hi_sum;
  logic [           34:0] hi_carry;
  logic                   hi_sum_par;
  logic                   hi_carry_par;
  logic                   tree_err;
  logic                   delay_err;

  // Every register and link word that feeds the stage carries its right parity
  lkb_mmpe_acc #(
      .PROD_W(65),
      .HI_W  (35)
  ) u_acc (
      .clk             (clk),
      .rst_n           (!init_reg),
      .flush           (flush),
      .fix_shift       (fix_shift),
      .fix_acc_t       (fix_acc_t),
      .fix_low         (fix_low),
      .link_use        (link_use),
      .acc_en          (acc_en),
      .s_link_sum      (s_link_sum),
      .s_link_carry    (s_link_carry),
      .s_link_sum_par  (^s_link_sum),
      .s_link_carry_par(^s_link_carry),
      .prod_sum        (prod_sum),
      .prod_carry      (prod_carry),
      .prod_par        ({^prod_carry, ^prod_sum}),
      .hi_sum_in       (hi_sum_in),
      .hi_carry_in     (hi_carry_in),
      .hi_par_in       ({^hi_carry_in, ^hi_sum_in}),
      .out_sum         (out_sum),
      .out_carry       (out_carry),
      .out_sum_par     (out_sum_par),
      .out_carry_par   (out_carry_par),
      .hi_sum          (hi_sum),
      .hi_carry        (hi_carry),
      .hi_sum_par      (hi_sum_par),
      .hi_carry_par    (hi_carry_par),
      .tree_err        (tree_err),
      .delay_err       (delay_err)
  );

  always_comb begin
    if (!init_reg) begin
      if (Sel == 0 || Sel == 1) f_acc_quiet : assert (!tree_err);
      if (Sel == 0 || Sel == 2)
        f_acc_parity :
        assert ((out_sum_par == ^out_sum) && (out_carry_par == ^out_carry) &&
            (hi_sum_par == ^hi_sum) && (hi_carry_par == ^hi_carry));
      if (Sel == 0 || Sel == 3) f_delay_quiet : assert (!delay_err);
    end
  end

endmodule

// The delay line keeps the parity of every word it holds
module lkb_acc_delay_inv (
    input logic        clk,
    input logic        rst_n,
    input logic [66:0] d0,
    input logic [66:0] d1,
    input logic [66:0] d2,
    input logic [66:0] d3,
    input logic [66:0] d4,
    input logic [66:0] d5,
    input logic [66:0] d6
);

  function automatic logic good(input logic [66:0] d);
    good = ((^d[31:0]) == d[65]) && ((^d[64:32]) == d[66]);
  endfunction

  always_comb begin
    if (rst_n) begin
      f_delay_words :
      assert (good(d0) && good(d1) && good(d2) && good(d3) && good(d4) && good(d5) && good(d6));
    end
  end

endmodule

bind lkb_mmpe_acc lkb_acc_delay_inv u_delay_inv (
    .clk  (clk),
    .rst_n(rst_n),
    .d0   (delay_reg[0]),
    .d1   (delay_reg[1]),
    .d2   (delay_reg[2]),
    .d3   (delay_reg[3]),
    .d4   (delay_reg[4]),
    .d5   (delay_reg[5]),
    .d6   (delay_reg[6])
);
