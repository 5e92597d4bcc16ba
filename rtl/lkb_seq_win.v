// One window decoder of lkb_seq with its own copy of the exponent rows

`include "lkb_defs.vh"

module lkb_seq_win (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    row_we,
    input  wire [             1:0] row_sel,
    input  wire [`LKB_DWORD_W-1:0] row_data,
    input  wire [            10:0] window,
    input  wire [            10:0] windows,
    input  wire [             1:0] top_bits,
    input  wire                    verify,
    output wire [             3:0] digit0,
    output wire [             3:0] digit1
);

  reg [`LKB_DWORD_W-1:0] row_reg[0:2];
  reg [3:0] mask;

  // The top window of an exponent keeps only the bits below its length
  wire top = (window == windows - 1'b1);
  always @* begin
    if (!top || (top_bits == 2'd0)) mask = 4'b1111;
    else if (top_bits == 2'd1) mask = 4'b0001;
    else if (top_bits == 2'd2) mask = 4'b0011;
    else mask = 4'b0111;
  end

  wire [`LKB_DWORD_W-1:0] row0 = verify ? row_reg[2] : row_reg[0];
  wire [`LKB_DWORD_W-1:0] row1 = row_reg[1];

  assign digit0 = row0[{window[3:0], 2'b00}+:4] & mask;
  assign digit1 = row1[{window[3:0], 2'b00}+:4] & mask;

  integer i;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < 3; i = i + 1) row_reg[i] <= {`LKB_DWORD_W{1'b0}};
    end else if (row_we && (row_sel != 2'd3)) begin
      row_reg[row_sel] <= row_data;
    end
  end

endmodule
