// Per-pass residue checks of one PE, modulo 2^16-1
//
// A normal pass must give |T_out| = |T_in| - |q| + |q|·|Ñ| + |a|·|B| and a fix pass must give
// |T'| = |T_m| + |q_f|·|N|, with N taken from the fix-bus words. The word residues are kept in
// carry-save form (the carry out of bit 15 wraps into bit 0) and are never resolved by an adder:
// the check adds the complement of the expected value and tests the pair for a total of zero.

`include "lkb_defs.vh"

module lkb_mmpe_res (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire                   normal_start,
    input wire                   fix_start,
    input wire [`LKB_WORD_W-1:0] in_sum,
    input wire [  `LKB_WORD_W:0] in_carry,
    input wire [`LKB_WORD_W-1:0] out_sum,
    input wire [  `LKB_WORD_W:0] out_carry,
    input wire [`LKB_WORD_W-1:0] a_word,
    input wire [`LKB_WORD_W-1:0] q_word,
    input wire [`LKB_WORD_W-1:0] fix_word,
    input wire [ `LKB_RES_W-1:0] res_b,
    input wire [ `LKB_RES_W-1:0] res_nt,
    input wire                   prod_mode,

    // Normal pass
    input wire link_use,
    input wire in_last,
    input wire out_valid,
    input wire out_first,
    input wire delta_stage1,
    input wire delta_stage2,
    input wire delta_stage3,
    input wire pass_check,

    // Fix pass
    input wire fix_t_take,
    input wire fix_clear_hi,
    input wire fix_n_take,
    input wire fix_last,
    input wire fix_out_valid,
    input wire fix_check,

    output wire pass_error,
    output wire fix_error
);

  localparam WW = `LKB_WORD_W;
  localparam RW = `LKB_RES_W;
  localparam [RW-1:0] ZERO = {RW{1'b0}};

  // End-around-carry addition
  function [RW-1:0] res_add;
    input [RW-1:0] x;
    input [RW-1:0] y;
    reg [RW:0] s;
    begin
      s       = {1'b0, x} + {1'b0, y};
      res_add = s[RW-1:0] + {{(RW - 1) {1'b0}}, s[RW]};
    end
  endfunction

  // 3:2 layer modulo 2^16-1, carry rotated into bit 0; returns {carry, sum}
  function [2*RW-1:0] res_csa;
    input [RW-1:0] x;
    input [RW-1:0] y;
    input [RW-1:0] z;
    reg [RW-1:0] majority;
    begin
      majority = (x & y) | (x & z) | (y & z);
      res_csa  = {majority[RW-2:0], majority[RW-1], x ^ y ^ z};
    end
  endfunction

  // A carry-save pair is zero modulo 2^16-1 when its plain total is 0, 2^16-1 or 2^17-2
  function res_pair_zero;
    input [2*RW-1:0] pair;
    begin
      res_pair_zero = (pair[RW-1:0] == ~pair[2*RW-1:RW]) || (pair == {2 * RW{1'b0}}) ||
          (pair == {2 * RW{1'b1}});
    end
  endfunction

  // Residue of one carry-save word plus a carry-save pair
  function [2*RW-1:0] res_word_into;
    input [2*RW-1:0] pair;
    input [WW-1:0] s;
    input [WW:0] c;
    reg [2*RW-1:0] l1;
    reg [2*RW-1:0] l2;
    reg [2*RW-1:0] l3;
    reg [2*RW-1:0] l4;
    begin
      l1 = res_csa(pair[RW-1:0], pair[2*RW-1:RW], s[RW-1:0]);
      l2 = res_csa(l1[RW-1:0], l1[2*RW-1:RW], s[WW-1:RW]);
      l3 = res_csa(l2[RW-1:0], l2[2*RW-1:RW], c[RW-1:0]);
      l4 = res_csa(l3[RW-1:0], l3[2*RW-1:RW], c[WW-1:RW]);
      res_word_into = res_csa(l4[RW-1:0], l4[2*RW-1:RW], {{(RW - 1) {1'b0}}, c[WW]});
    end
  endfunction

  function [2*RW-1:0] res_pair_add;
    input [2*RW-1:0] x;
    input [2*RW-1:0] y;
    reg [2*RW-1:0] l1;
    begin
      l1 = res_csa(x[RW-1:0], x[2*RW-1:RW], y[RW-1:0]);
      res_pair_add = res_csa(l1[RW-1:0], l1[2*RW-1:RW], y[2*RW-1:RW]);
    end
  endfunction

  function [2*RW-1:0] res_pair_sub;
    input [2*RW-1:0] x;
    input [RW-1:0] y;
    begin
      res_pair_sub = res_csa(x[RW-1:0], x[2*RW-1:RW], ~y);
    end
  endfunction

  // Input words, one cycle late
  reg [2*RW-1:0] in_res_reg;
  reg [2*RW-1:0] in_acc_reg;
  reg [2*RW-1:0] in_snap_reg;
  reg in_first_reg;
  reg in_use_reg;
  reg in_last_late_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      in_first_reg     <= 1'b0;
      in_use_reg       <= 1'b0;
      in_last_late_reg <= 1'b0;
    end else begin
      in_first_reg     <= normal_start || fix_start;
      in_use_reg       <= link_use || fix_t_take;
      in_last_late_reg <= in_last;
    end
    in_res_reg <= res_word_into({2 * RW{1'b0}}, in_sum, in_carry);
  end

  always @(posedge clk) begin
    if (in_first_reg) in_acc_reg <= in_res_reg;
    else if (in_use_reg) in_acc_reg <= res_pair_add(in_acc_reg, in_res_reg);

    if (in_last_late_reg) in_snap_reg <= res_pair_add(in_acc_reg, in_res_reg);
  end

  // Output words, summed from the link register
  reg [2*RW-1:0] out_acc_reg;
  always @(posedge clk) begin
    if (out_valid)
      out_acc_reg <= res_word_into(out_first ? {2 * RW{1'b0}} : out_acc_reg, out_sum, out_carry);
  end

  // Expected change of a normal pass
  reg  [  RW-1:0] q_res_reg;
  reg  [  RW-1:0] a_res_reg;
  reg  [2*RW-1:0] mul_q_reg;
  reg  [2*RW-1:0] mul_a_reg;
  reg  [  RW-1:0] neg_q_reg;
  reg  [  RW-1:0] delta_reg;
  wire [  RW-1:0] res_nt_eff = prod_mode ? ZERO : res_nt;

  always @(posedge clk) begin
    if (delta_stage1) begin
      q_res_reg <= res_add(q_word[RW-1:0], q_word[WW-1:RW]);
      a_res_reg <= res_add(a_word[RW-1:0], a_word[WW-1:RW]);
    end
    if (delta_stage2) begin
      mul_q_reg <= q_res_reg * res_nt_eff;
      mul_a_reg <= a_res_reg * res_b;
      neg_q_reg <= ~q_res_reg;
    end
    if (delta_stage3) begin
      delta_reg <= res_add(
          res_add(
              res_add(
                  mul_q_reg[RW-1:0], mul_q_reg[2*RW-1:RW]
              ),
              res_add(
                  mul_a_reg[RW-1:0], mul_a_reg[2*RW-1:RW])
          ),
          neg_q_reg
      );
    end
  end

  wire [2*RW-1:0] pass_total = res_pair_sub(
      res_pair_sub(
          res_pair_sub(out_acc_reg, in_snap_reg[RW-1:0]), in_snap_reg[2*RW-1:RW]
      ),
      delta_reg
  );

  // Fix pass: |N| from the bus words, |q_f| from the multiplier registers
  reg [RW-1:0] n_acc_reg;
  reg [RW-1:0] qf_res_reg;
  reg [2*RW-1:0] fix_mul_reg;
  reg [2*RW-1:0] fix_acc_reg;
  wire [RW-1:0] fix_word_res = res_add(fix_word[RW-1:0], fix_word[WW-1:RW]);

  // The netlist shares one adder between the load and the accumulate, so an unknown sum would
  // never clear without this reset
  always @(posedge clk) begin
    if (!rst_n) n_acc_reg <= ZERO;
    else if (fix_clear_hi) n_acc_reg <= fix_word_res;
    else if (fix_n_take) n_acc_reg <= res_add(n_acc_reg, fix_word_res);
  end

  always @(posedge clk) begin
    if (fix_clear_hi) begin
      qf_res_reg <= res_add(res_add(a_word[RW-1:0], a_word[WW-1:RW]),
                            res_add(q_word[RW-1:0], q_word[WW-1:RW]));
    end

    if (fix_last) fix_mul_reg <= qf_res_reg * n_acc_reg;

    if (fix_start) fix_acc_reg <= {2 * RW{1'b0}};
    else if (fix_out_valid) fix_acc_reg <= res_word_into(fix_acc_reg, out_sum, out_carry);
  end

  // The last word of T' is still in the link register when the check is made
  wire [2*RW-1:0] fix_out_total = res_word_into(fix_acc_reg, out_sum, out_carry);
  wire [2*RW-1:0] fix_total = res_pair_sub(
      res_pair_sub(
          res_pair_sub(
              res_pair_sub(fix_out_total, fix_mul_reg[RW-1:0]), fix_mul_reg[2*RW-1:RW]
          ),
          in_acc_reg[RW-1:0]
      ),
      in_acc_reg[2*RW-1:RW]
  );

  assign pass_error = pass_check && !res_pair_zero(pass_total);
  assign fix_error  = fix_check && !res_pair_zero(fix_total);

endmodule
