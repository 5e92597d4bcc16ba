// Accumulate stage of a PE: adds the T word, the low product word and the carried high part
//
// In a normal pass the T word comes from the upstream link. In a fix pass the link words are held
// in a delay line until the product of q_f and the matching N word is ready, and the two low words
// of the sum, which are zero modulo 2^32, only pass their carry on.

`include "lkb_defs.vh"

module lkb_mmpe_acc #(
    parameter PROD_W = 65,
    parameter HI_W   = 35
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire fix_shift,
    input wire fix_acc_t,
    input wire fix_low,
    input wire link_use,
    input wire acc_en,

    input wire [`LKB_WORD_W-1:0] s_link_sum,
    input wire [  `LKB_WORD_W:0] s_link_carry,
    input wire                   s_link_sum_par,
    input wire                   s_link_carry_par,

    input wire [PROD_W-1:0] prod_sum,
    input wire [PROD_W-1:0] prod_carry,
    input wire [1:0] prod_par,
    input wire [HI_W-1:0] hi_sum_in,
    input wire [HI_W-1:0] hi_carry_in,
    input wire [1:0] hi_par_in,

    output wire [`LKB_WORD_W-1:0] out_sum,
    output wire [  `LKB_WORD_W:0] out_carry,
    output wire                   out_sum_par,
    output wire                   out_carry_par,
    output wire [       HI_W-1:0] hi_sum,
    output wire [       HI_W-1:0] hi_carry,
    output wire                   hi_sum_par,
    output wire                   hi_carry_par,
    output wire                   tree_err,
    output wire                   delay_err
);

  localparam WW = `LKB_WORD_W;
  localparam ACC_W = 38;
  localparam FIX_DELAY = 7;

  // Fix-pass delay line of link words (sum, carry, two parity bits), shifted only in a fix pass
  localparam DL_W = WW + WW + 1 + 2;
  reg [DL_W-1:0] delay_reg[0:FIX_DELAY-1];

  integer d;
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      for (d = 0; d < FIX_DELAY; d = d + 1) delay_reg[d] <= {DL_W{1'b0}};
    end else if (fix_shift) begin
      delay_reg[0] <= {s_link_carry_par, s_link_sum_par, s_link_carry, s_link_sum};
      for (d = 1; d < FIX_DELAY; d = d + 1) delay_reg[d] <= delay_reg[d-1];
    end
  end

  // Product parities of the word and high parts, split from the parity of the whole register
  wire prod_sum_hi_par = ^prod_sum[PROD_W-1:WW];
  wire prod_carry_hi_par = ^prod_carry[PROD_W-1:WW];
  wire prod_sum_lo_par = prod_par[0] ^ prod_sum_hi_par;
  wire prod_carry_lo_par = prod_par[1] ^ prod_carry_hi_par;

  // Accumulate operands
  wire [DL_W-1:0] delay_out = delay_reg[FIX_DELAY-1];
  reg [WW-1:0] t_sum;
  reg [WW:0] t_carry;
  reg t_sum_par;
  reg t_carry_par;
  always @(*) begin
    t_sum       = {WW{1'b0}};
    t_carry     = {(WW + 1) {1'b0}};
    t_sum_par   = 1'b0;
    t_carry_par = 1'b0;
    if (fix_acc_t) begin
      t_sum       = delay_out[WW-1:0];
      t_carry     = delay_out[2*WW:WW];
      t_sum_par   = delay_out[2*WW+1];
      t_carry_par = delay_out[2*WW+2];
    end else if (link_use) begin
      t_sum       = s_link_sum;
      t_carry     = s_link_carry;
      t_sum_par   = s_link_sum_par;
      t_carry_par = s_link_carry_par;
    end
  end

  wire [6*ACC_W-1:0] acc_ops = {
    {(ACC_W - HI_W) {1'b0}},
    hi_carry_in,
    {(ACC_W - HI_W) {1'b0}},
    hi_sum_in,
    {(ACC_W - WW) {1'b0}},
    prod_carry[WW-1:0],
    {(ACC_W - WW) {1'b0}},
    prod_sum[WW-1:0],
    {(ACC_W - WW - 1) {1'b0}},
    t_carry,
    {(ACC_W - WW) {1'b0}},
    t_sum
  };
  wire [5:0] acc_ops_par = {
    hi_par_in[1], hi_par_in[0], prod_carry_lo_par, prod_sum_lo_par, t_carry_par, t_sum_par
  };

  wire [ACC_W-1:0] acc_sum;
  wire [ACC_W-1:0] acc_carry;
  wire acc_sum_par;
  wire acc_carry_par;
  wire acc_tree_err;

  lkb_mmcsa #(
      .NUM_IN(6),
      .WIDTH (ACC_W)
  ) u_acc_tree (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush),
      .check    (acc_en),
      .ops      (acc_ops),
      .ops_par  (acc_ops_par),
      .sum      (acc_sum),
      .carry    (acc_carry),
      .sum_par  (acc_sum_par),
      .carry_par(acc_carry_par),
      .error    (acc_tree_err)
  );

  // Word out and the part carried to the next word
  assign out_sum   = acc_sum[WW-1:0];
  assign out_carry = acc_carry[WW:0];
  wire out_sum_hi_par = ^acc_sum[ACC_W-1:WW];
  wire out_carry_hi_par = ^acc_carry[ACC_W-1:WW+1];
  assign out_sum_par   = acc_sum_par ^ out_sum_hi_par;
  assign out_carry_par = acc_carry_par ^ out_carry_hi_par;

  // Words 0 and 1 of the fix sum are zero modulo 2^32, so their sum and carry words add up
  // to 0 or 2^32 and a nonzero test gives the carry without an adder
  wire fix_low_nz = fix_low && ((|out_sum) || (|out_carry[WW-1:0]));
  wire fix_low_top = fix_low && out_carry[WW];

  wire [5*HI_W-1:0] hi_ops = {
    {(HI_W - 1) {1'b0}},
    fix_low_top,
    {(HI_W - (PROD_W - WW)) {1'b0}},
    prod_carry[PROD_W-1:WW],
    {(HI_W - (PROD_W - WW)) {1'b0}},
    prod_sum[PROD_W-1:WW],
    {(HI_W - (ACC_W - WW)) {1'b0}},
    acc_carry[ACC_W-1:WW+1],
    fix_low_nz,
    {(HI_W - (ACC_W - WW)) {1'b0}},
    acc_sum[ACC_W-1:WW]
  };
  wire [4:0] hi_ops_par = {
    fix_low_top, prod_carry_hi_par, prod_sum_hi_par, out_carry_hi_par ^ fix_low_nz, out_sum_hi_par
  };

  wire hi_tree_err;

  lkb_mmcsa #(
      .NUM_IN(5),
      .WIDTH (HI_W)
  ) u_hi_tree (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush),
      .check    (acc_en),
      .ops      (hi_ops),
      .ops_par  (hi_ops_par),
      .sum      (hi_sum),
      .carry    (hi_carry),
      .sum_par  (hi_sum_par),
      .carry_par(hi_carry_par),
      .error    (hi_tree_err)
  );

  assign tree_err = acc_tree_err || hi_tree_err;

  // Delay line parity, checked as the words leave it
  assign delay_err = fix_acc_t &&
      (((^delay_out[WW-1:0]) ^ delay_out[2*WW+1]) || ((^delay_out[2*WW:WW]) ^ delay_out[2*WW+2]));

endmodule
