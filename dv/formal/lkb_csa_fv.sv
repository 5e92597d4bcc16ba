// Proof harness of one carry-save layer group and its parity checker

`include "lkb_defs.vh"

module lkb_csa_fv (
    input logic              clk,
    input logic              check,
    input logic [`CSA_W-1:0] x,
    input logic [`CSA_W-1:0] y,
    input logic [`CSA_W-1:0] z
);

  localparam int W = `CSA_W;
`ifdef FV_SEL
  localparam int Sel = `FV_SEL;
`else
  localparam int Sel = 0;
`endif

  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;

  logic [W-1:0] sum;
  logic [W-1:0] carry;
  logic         sum_par;
  logic         carry_par;
  logic         error;

  // Operand parities are right, as every layer's inputs are when the layer before is exact
  lkb_mmcsa #(
      .NUM_IN    (3),
      .WIDTH     (W),
      .CHECK_LAST(`CSA_LAST)
  ) u_csa (
      .clk      (clk),
      .rst_n    (!init_reg),
      .clear    (1'b0),
      .check    (check),
      .ops      ({z, y, x}),
      .ops_par  ({^z, ^y, ^x}),
      .sum      (sum),
      .carry    (carry),
      .sum_par  (sum_par),
      .carry_par(carry_par),
      .error    (error)
  );

  // The layer total fits when the tree's total fits, because no layer before has lost a bit
  logic [W+1:0] total;
  logic         fits;
  assign total = {2'b00, x} + {2'b00, y} + {2'b00, z};
  assign fits  = (total[W+1:W] == 2'b00);

  always_comb begin
    if (!init_reg) begin
      if (Sel == 1) f_layer_quiet : assert (!error);
      if (Sel == 2) begin
        assume (fits);
        f_layer_exact :
        assert (({2'b00, sum} + {2'b00, carry} == total) &&
            (sum_par == ^sum) && (carry_par == ^carry));
      end
    end
  end

endmodule
