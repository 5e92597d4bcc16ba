// Parity checker of one carry-save tree: parities of every full-adder group's sum and majority
// outputs, and of its equivalence tester
//
// Synthesis can prove a parity of the sum outputs equal to the parity of the inputs, or a tester
// equal to the XOR of the sum and majority outputs, and then fold the layer checks away. The
// checker therefore lives in this module, which the flow keeps as a hierarchy of its own, and
// takes the adder outputs as they are instead of recomputing them.

module lkb_mmpe_csa_chk #(
    parameter GROUPS = 1,
    parameter WIDTH  = 38
) (
    input  wire [3*GROUPS*WIDTH-1:0] triples,
    input  wire [  GROUPS*WIDTH-1:0] sums,
    input  wire [  GROUPS*WIDTH-1:0] majorities,
    output wire [        GROUPS-1:0] sum_par,
    output wire [        GROUPS-1:0] majority_par,
    output wire [        GROUPS-1:0] tester_par
);

  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      wire [WIDTH-1:0] x = triples[(3*g)*WIDTH+:WIDTH];
      wire [WIDTH-1:0] y = triples[(3*g+1)*WIDTH+:WIDTH];
      wire [WIDTH-1:0] z = triples[(3*g+2)*WIDTH+:WIDTH];
      assign sum_par[g] = ^sums[g*WIDTH+:WIDTH];
      assign majority_par[g] = ^majorities[g*WIDTH+:WIDTH];
      assign tester_par[g] = ^((x | y | z) & ~(x & y & z));
    end
  endgenerate

endmodule
