// Duplicate quotient adder of the PE, built as a complemented subtraction

`include "lkb_defs.vh"

module lkb_mmqadd (
    input  wire [`LKB_WORD_W-1:0] sum,
    input  wire [  `LKB_WORD_W:0] carry,
    input  wire [            1:0] cin,
    output wire [`LKB_WORD_W+1:0] total
);

  localparam WW = `LKB_WORD_W;

  assign total = ~((~{2'b00, sum}) -{1'b0, carry} -{{WW{1'b0}}, cin});

endmodule
