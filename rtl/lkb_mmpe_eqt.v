// Equivalence testers of one carry-save tree, returning the parity of each full-adder group's tester
//
// Synthesis can prove a tester equal to the XOR of the sum and majority outputs next to it and then
// fold the carry parity check into the sum check, so the testers live in this module, which the flow
// keeps as a hierarchy of its own.

module lkb_mmpe_eqt #(
    parameter GROUPS = 1,
    parameter WIDTH  = 38
) (
    input  wire [3*GROUPS*WIDTH-1:0] triples,
    output wire [        GROUPS-1:0] parity
);

  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      wire [WIDTH-1:0] x = triples[(3*g)*WIDTH+:WIDTH];
      wire [WIDTH-1:0] y = triples[(3*g+1)*WIDTH+:WIDTH];
      wire [WIDTH-1:0] z = triples[(3*g+2)*WIDTH+:WIDTH];
      assign parity[g] = ^((x | y | z) & ~(x & y & z));
    end
  endgenerate

endmodule
