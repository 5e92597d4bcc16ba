// Checker soundness inside the PE, the simulation side of the proofs in dv/formal

// Carry-save tree: with right operand parities and a total that fits, the outputs add up
// exactly, their parities are right and no layer alarms
module lkb_formal_csa_chk #(
    parameter NUM_IN = 6,
    parameter WIDTH  = 38
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    check,
    input wire [NUM_IN*WIDTH-1:0] ops,
    input wire [      NUM_IN-1:0] ops_par,
    input wire [       WIDTH-1:0] sum,
    input wire [       WIDTH-1:0] carry,
    input wire                    sum_par,
    input wire                    carry_par,
    input wire                    error
);

  localparam TW = WIDTH + 8;

  logic [TW-1:0] total;
  logic          parities_ok;
  always_comb begin
    total = '0;
    parities_ok = 1'b1;
    for (int i = 0; i < NUM_IN; i++) begin
      total = total + TW'(ops[i*WIDTH+:WIDTH]);
      if ((^ops[i*WIDTH+:WIDTH]) != ops_par[i]) parities_ok = 1'b0;
    end
  end

  wire sound = parities_ok && (total < (TW'(1) << WIDTH));

  a_csa_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      sound |-> (TW'(sum) + TW'(carry) == total) && (sum_par == ^sum) && (carry_par == ^carry));
  a_csa_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) sound && check |=> !error);

endmodule

bind lkb_mmcsa lkb_formal_csa_chk #(
    .NUM_IN(NUM_IN),
    .WIDTH (WIDTH)
) u_formal_csa_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .check    (check),
    .ops      (ops),
    .ops_par  (ops_par),
    .sum      (sum),
    .carry    (carry),
    .sum_par  (sum_par),
    .carry_par(carry_par),
    .error    (error)
);

// Accumulate stage: right input parities give right output parities, and the two
// quotient adders of the PE agree
module lkb_formal_acc_chk (
    input wire        clk,
    input wire        rst_n,
    input wire [64:0] prod_sum,
    input wire [64:0] prod_carry,
    input wire [ 1:0] prod_par,
    input wire [34:0] hi_sum_in,
    input wire [34:0] hi_carry_in,
    input wire [ 1:0] hi_par_in,
    input wire [31:0] t_sum,
    input wire [32:0] t_carry,
    input wire        t_sum_par,
    input wire        t_carry_par,
    input wire [31:0] out_sum,
    input wire [32:0] out_carry,
    input wire        out_sum_par,
    input wire        out_carry_par,
    input wire [34:0] hi_sum,
    input wire [34:0] hi_carry,
    input wire        hi_sum_par,
    input wire        hi_carry_par
);

  wire inputs_ok = ((^t_sum) == t_sum_par) && ((^t_carry) == t_carry_par) &&
      ((^prod_sum) == prod_par[0]) && ((^prod_carry) == prod_par[1]) &&
      ((^hi_sum_in) == hi_par_in[0]) && ((^hi_carry_in) == hi_par_in[1]);

  a_acc_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      inputs_ok |-> (out_sum_par == ^out_sum) && (out_carry_par == ^out_carry) &&
      (hi_sum_par == ^hi_sum) && (hi_carry_par == ^hi_carry));

endmodule

bind lkb_mmpe_acc lkb_formal_acc_chk u_formal_acc_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .prod_sum     (prod_sum),
    .prod_carry   (prod_carry),
    .prod_par     (prod_par),
    .hi_sum_in    (hi_sum_in),
    .hi_carry_in  (hi_carry_in),
    .hi_par_in    (hi_par_in),
    .t_sum        (t_sum),
    .t_carry      (t_carry),
    .t_sum_par    (t_sum_par),
    .t_carry_par  (t_carry_par),
    .out_sum      (out_sum),
    .out_carry    (out_carry),
    .out_sum_par  (out_sum_par),
    .out_carry_par(out_carry_par),
    .hi_sum       (hi_sum),
    .hi_carry     (hi_carry),
    .hi_sum_par   (hi_sum_par),
    .hi_carry_par (hi_carry_par)
);

module lkb_formal_qadd_chk (
    input wire        clk,
    input wire        rst_n,
    input wire [33:0] main_total,
    input wire [33:0] dup_total
);

  a_qadd_agree :
  assert property (@(posedge clk) disable iff (!rst_n) dup_total == main_total);

endmodule

bind lkb_mmpe lkb_formal_qadd_chk u_formal_qadd_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .main_total(rs_main),
    .dup_total (rs_dup)
);

