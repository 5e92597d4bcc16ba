// SECDED decoder for a 16-bit slot tag

`include "lkb_defs.vh"

module lkb_res_secded_dec (
    input  wire [          21:0] code,
    output reg  [`LKB_RES_W-1:0] data,
    output reg                   corrected,
    output reg                   uncorrectable
);

  integer        position;
  integer        data_index;
  reg     [ 4:0] syndrome;
  reg            overall;
  reg     [21:0] fixed;

  always @(*) begin
    syndrome = 5'd0;
    for (position = 1; position < 22; position = position + 1) begin
      if (code[position]) syndrome = syndrome ^ position[4:0];
    end
    overall = ^code;

    // A single error flips the bit the syndrome names; syndrome 0 is bit 0
    fixed = code;
    corrected = 1'b0;
    uncorrectable = 1'b0;
    if (overall) begin
      if (syndrome < 5'd22) begin
        fixed[syndrome] = ~code[syndrome];
        corrected = 1'b1;
      end else begin
        uncorrectable = 1'b1;
      end
    end else if (syndrome != 5'd0) begin
      uncorrectable = 1'b1;
    end

    data = {`LKB_RES_W{1'b0}};
    data_index = 0;
    for (position = 3; position < 22; position = position + 1) begin
      if ((position & (position - 1)) != 0) begin
        data[data_index] = fixed[position];
        data_index = data_index + 1;
      end
    end
  end

endmodule
