// Job-state word of lkb_seq under SECDED, corrected on read and written back

`include "lkb_defs.vh"

module lkb_seq_hold #(
    parameter WIDTH = 31
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             load,
    input  wire [WIDTH-1:0] load_data,
    output wire [WIDTH-1:0] data,
    output wire             corrected,
    output wire             uncorrectable
);

  localparam WORD_W = `LKB_WORD_W;

  reg  [`LKB_CODE_W-1:0] code_reg;
  wire [`LKB_CODE_W-1:0] code_next;
  wire [     WORD_W-1:0] word;
  wire [     WORD_W-1:0] word_in;
  wire                   single;

  lkb_secded_dec u_dec (
      .code         (code_reg),
      .data         (word),
      .corrected    (single),
      .uncorrectable(uncorrectable)
  );

  // A word narrower than the code fills up with zeros
  wire [WORD_W-1:0] load_word;

  generate
    if (WIDTH < WORD_W) begin : g_pad
      assign load_word = {{(WORD_W - WIDTH) {1'b0}}, load_data};
      wire unused_bits = &{1'b0, word[WORD_W-1:WIDTH]};
    end else begin : g_full
      assign load_word = load_data;
    end
  endgenerate

  // Reset goes through the encoder too, because a code word of all zeros decodes as
  // a double error.
  assign word_in = !rst_n ? {WORD_W{1'b0}} : load ? load_word : word;

  lkb_secded_enc u_enc (
      .data(word_in),
      .code(code_next)
  );

  // Write back the corrected word after a single flip
  always @(posedge clk) begin
    if (!rst_n || load || single) code_reg <= code_next;
  end

  assign data = word[WIDTH-1:0];
  assign corrected = single;

endmodule
