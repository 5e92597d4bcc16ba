// One word lane of the vector unit: word select, 3:2 compressor and a 32-bit adder

`include "lkb_defs.vh"

// The unit instantiates this lane twice and compares the results. Each copy
// picks its own operand words from the held rows, so a fault in the selection
// shows as a mismatch too. Hierarchy is kept so that synthesis cannot merge the
// two copies into one.
(* keep_hierarchy *)
module lkb_fadd_lane (
    input wire clk,
    input wire rst_n,

    input wire step,
    input wire first,

    input wire [`LKB_DWORD_W-1:0] a_row,
    input wire [`LKB_DWORD_W-1:0] b_row,
    input wire [`LKB_DWORD_W-1:0] n_row,
    input wire                    word_odd,
    input wire                    a_valid,
    input wire                    b_valid,
    input wire                    n_valid,
    input wire                    a_fill,
    input wire [ `LKB_WORD_W-1:0] pow2_word,
    input wire [  `LKB_CSW_W-1:0] cs_word,

    input wire [1:0] p_sel,
    input wire [1:0] q_sel,
    input wire       q_inv,
    input wire [1:0] r_sel,
    input wire       cin_first,

    output wire [`LKB_WORD_W-1:0] a_word,
    output wire [`LKB_WORD_W-1:0] sum,
    output wire [  `LKB_WORD_W:0] carries,
    output wire                   y_top,
    output wire                   pred_parity,
    output wire                   zero
);

  localparam W = `LKB_WORD_W;
  localparam DW = `LKB_DWORD_W;

  localparam [1:0] P_A = 2'd0;
  localparam [1:0] P_A2 = 2'd1;
  localparam [1:0] P_SUM = 2'd2;

  localparam [1:0] Q_ZERO = 2'd0;
  localparam [1:0] Q_B = 2'd1;
  localparam [1:0] Q_N = 2'd2;

  localparam [1:0] R_N = 2'd1;
  localparam [1:0] R_C32 = 2'd2;

  reg          carry_reg;
  reg          carry_next;
  reg          y_reg;
  reg          y_next;
  reg          c32_reg;
  reg          c32_next;
  reg          a_msb_reg;
  reg          a_msb_next;

  reg  [W-1:0] p_word;
  reg  [W-1:0] q_raw;
  reg  [W-1:0] r_word;
  wire [W-1:0] q_word;
  wire [W-1:0] x_word;
  wire [W-1:0] y_word;
  wire [W-1:0] y_shift;
  wire         cin;
  wire [  W:0] total;

  // Operand words, zero extended past their length or filled with the sign
  wire [W-1:0] a_half = word_odd ? a_row[DW-1:W] : a_row[W-1:0];
  wire [W-1:0] b_half = word_odd ? b_row[DW-1:W] : b_row[W-1:0];
  wire [W-1:0] n_half = word_odd ? n_row[DW-1:W] : n_row[W-1:0];
  wire [W-1:0] a2_word;
  wire [W-1:0] b_word;
  wire [W-1:0] n_word;

  assign a_word  = a_valid ? a_half : {W{a_fill}};
  assign a2_word = {a_word[W-2:0], a_msb_reg & ~first};
  assign b_word  = b_valid ? b_half : {W{1'b0}};
  assign n_word  = n_valid ? n_half : {W{1'b0}};

  // Operand select
  always @(*) begin
    case (p_sel)
      P_A:     p_word = a_word;
      P_A2:    p_word = a2_word;
      P_SUM:   p_word = cs_word[`LKB_CSW_SUM];
      default: p_word = pow2_word;
    endcase
  end

  always @(*) begin
    case (q_sel)
      Q_ZERO:  q_raw = {W{1'b0}};
      Q_B:     q_raw = b_word;
      Q_N:     q_raw = n_word;
      default: q_raw = cs_word[`LKB_CSW_W-2:`LKB_WORD_W];
    endcase
  end

  always @(*) begin
    case (r_sel)
      R_N:     r_word = n_word;
      R_C32:   r_word = {{(W - 1) {1'b0}}, c32_reg & ~first};
      default: r_word = {W{1'b0}};
    endcase
  end

  assign q_word = q_raw ^ {W{q_inv}};

  // 3:2 compressor, then the word adder
  assign x_word = p_word ^ q_word ^ r_word;
  assign y_word = (p_word & q_word) | (p_word & r_word) | (q_word & r_word);
  assign y_shift = {y_word[W-2:0], y_reg & ~first};
  assign cin = first ? cin_first : carry_reg;
  assign total = {1'b0, x_word} + {1'b0, y_shift} + {{W{1'b0}}, cin};

  assign sum = total[W-1:0];
  assign carries = {total[W], total[W-1:0] ^ x_word ^ y_shift};
  assign y_top = y_word[W-1];
  assign pred_parity = (^x_word) ^ (^y_shift) ^ (^carries[W-1:0]);

  // Zero sum without the carry chain, because the adder leaves no time for a
  // zero detect after it. The sum is zero exactly when the carry into every
  // bit equals that bit's propagate, and that carry is then the OR of the two
  // inputs one bit below, or cin at bit 0.
  wire [W-2:0] x_or_y = x_word[W-2:0] | y_shift[W-2:0];

  assign zero = &(~(x_word ^ y_shift ^{x_or_y, cin}));

  // Carries into the next word
  always @(*) begin
    carry_next = carry_reg;
    y_next = y_reg;
    c32_next = c32_reg;
    a_msb_next = a_msb_reg;
    if (step) begin
      a_msb_next = a_word[W-1];
      carry_next = total[W];
      y_next = y_word[W-1];
      c32_next = cs_word[`LKB_CSW_W-1];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      carry_reg <= 1'b0;
      y_reg <= 1'b0;
      c32_reg <= 1'b0;
      a_msb_reg <= 1'b0;
    end else begin
      carry_reg <= carry_next;
      y_reg <= y_next;
      c32_reg <= c32_next;
      a_msb_reg <= a_msb_next;
    end
  end

endmodule
