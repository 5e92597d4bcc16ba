// Complemented copy of lkb_seq control state, kept as an instance of its own

module lkb_seq_mirror #(
    parameter             WIDTH       = 24,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             write,
    input  wire [WIDTH-1:0] next,
    output wire [WIDTH-1:0] copy
);

  // Held inverted, so that synthesis cannot merge it with the register it mirrors
  reg [WIDTH-1:0] copy_b_reg;

  always @(posedge clk) begin
    if (!rst_n) copy_b_reg <= ~RESET_VALUE;
    else if (write) copy_b_reg <= ~next;
  end

  assign copy = ~copy_b_reg;

endmodule
