// One operand memory bank: a pair of macros holding the even and odd words

`include "lkb_defs.vh"

module lkb_bank (
    input wire clk,
    input wire rst_n,

    // Request, registered here
    input wire                     req_read,
    input wire [              1:0] req_write,
    input wire [   `LKB_ROW_W-1:0] req_row,
    input wire [2*`LKB_CODE_W-1:0] req_code,
    input wire [              1:0] req_check,
    input wire                     req_host,
    input wire                     req_chain,

    // Read result, in the second cycle after the request
    output wire [`LKB_DWORD_W-1:0] rd_data,
    output wire [             1:0] rd_corrected,
    output wire [             1:0] rd_uncorrectable,
    output wire                    rd_host,
    output wire                    rd_chain,
    output wire [  `LKB_ROW_W-1:0] rd_row
);

  localparam WORD_W = `LKB_WORD_W;
  localparam CODE_W = `LKB_CODE_W;
  localparam ROW_W = `LKB_ROW_W;

  // Access cycle
  reg                 read_reg;
  reg  [         1:0] write_reg;
  reg  [         1:0] check_reg;
  reg                 host_reg;
  reg                 chain_reg;
  reg  [   ROW_W-1:0] row_reg;
  reg  [2*CODE_W-1:0] code_reg;

  // Decode cycle
  reg  [         1:0] check_decode_reg;
  reg                 host_decode_reg;
  reg                 chain_decode_reg;
  reg  [   ROW_W-1:0] row_decode_reg;

  wire [2*CODE_W-1:0] macro_code;
  wire [         1:0] word_corrected;
  wire [         1:0] word_uncorrectable;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_reg         <= 1'b0;
      write_reg        <= 2'b00;
      check_reg        <= 2'b00;
      check_decode_reg <= 2'b00;
    end else begin
      read_reg         <= req_read;
      write_reg        <= req_write;
      check_reg        <= req_read ? req_check : 2'b00;
      check_decode_reg <= check_reg;
    end
  end

  always @(posedge clk) begin
    host_reg         <= req_host;
    chain_reg        <= req_chain;
    row_reg          <= req_row;
    code_reg         <= req_code;
    host_decode_reg  <= host_reg;
    chain_decode_reg <= chain_reg;
    row_decode_reg   <= row_reg;
  end

  // Macros and decoders, even word first
  genvar word;
  generate
    for (word = 0; word < 2; word = word + 1) begin : g_word
      lkb_ram_2048x39 u_ram (
          .clk  (clk),
          .ce   (read_reg || write_reg[word]),
          .we   (write_reg[word]),
          .addr (row_reg),
          .wdata(code_reg[word*CODE_W+:CODE_W]),
          .rdata(macro_code[word*CODE_W+:CODE_W])
      );

      lkb_secded_dec u_dec (
          .code         (macro_code[word*CODE_W+:CODE_W]),
          .data         (rd_data[word*WORD_W+:WORD_W]),
          .corrected    (word_corrected[word]),
          .uncorrectable(word_uncorrectable[word])
      );
    end
  endgenerate

  assign rd_corrected     = word_corrected & check_decode_reg;
  assign rd_uncorrectable = word_uncorrectable & check_decode_reg;
  assign rd_host          = host_decode_reg;
  assign rd_chain         = chain_decode_reg;
  assign rd_row           = row_decode_reg;

endmodule
