// Residue prediction of a vector operation's result

`include "lkb_defs.vh"

// The prediction combines the residues of the operand streams on FADD_A,
// FADD_B and FADD_N with the branch and the high residue that lkb_fadd reports
// for its writing pass. The opcode, len_d and the POW2 exponent are our own
// copies, taken from the issue, so a wrong operation in lkb_fadd does not move
// the prediction with it.
module lkb_res_vec (
    input wire clk,
    input wire rst_n,

    input wire                 op_issue,
    // Only the opcode, len_d and the address of operand B are used
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`LKB_OP_W-1:0] op_desc,
    /* verilator lint_on UNUSEDSIGNAL */

    input wire [             2:0] end_valid,
    input wire [3*`LKB_RES_W-1:0] end_res,

    input wire                  fadd_done,
    input wire                  vec_branch,
    input wire [`LKB_RES_W-1:0] vec_high,

    output wire [`LKB_RES_W-1:0] pred
);

  localparam RW = `LKB_RES_W;
  localparam LW = `LKB_LEN_W;
  localparam [RW-1:0] ZERO = {RW{1'b0}};
  localparam [RW-1:0] PLUS_ONE = {{(RW - 1) {1'b0}}, 1'b1};
  localparam [RW-1:0] MINUS_ONE = {{(RW - 1) {1'b1}}, 1'b0};

  // Operation copy
  wire [`LKB_OPC_W-1:0] issue_opc = op_desc[`LKB_OP_CODE];
  // Bit 4 of the exponent does not change 2^k modulo 2^16-1
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`LKB_OPND_W-1:0] issue_src_b = op_desc[`LKB_OP_SRC_B];
  wire [`LKB_ADDR_W-1:0] issue_k = issue_src_b[`LKB_OPND_ADDR];
  /* verilator lint_on UNUSEDSIGNAL */
  wire issue_vector = op_issue && (issue_opc >= `LKB_OP_ADD) && (issue_opc <= `LKB_OP_POW2);

  reg [`LKB_OPC_W-1:0] opc_reg;
  reg [LW-1:0] len_d_reg;
  reg [`LKB_ADDR_W-6:0] pow2_word_reg;
  reg [3:0] pow2_bit_reg;
  reg [RW-1:0] res_reg[0:2];
  integer p;

  always @(posedge clk) begin
    if (!rst_n) begin
      opc_reg    <= `LKB_OP_NOP;
      len_d_reg  <= {LW{1'b0}};
      pow2_word_reg <= {(`LKB_ADDR_W - 5) {1'b0}};
      pow2_bit_reg <= 4'd0;
      for (p = 0; p < 3; p = p + 1) res_reg[p] <= ZERO;
    end else if (issue_vector) begin
      opc_reg    <= issue_opc;
      len_d_reg  <= op_desc[`LKB_OP_LEN_D];
      pow2_word_reg <= issue_k[`LKB_ADDR_W-1:5];
      pow2_bit_reg <= issue_k[3:0];
      for (p = 0; p < 3; p = p + 1) res_reg[p] <= ZERO;
    end else begin
      for (p = 0; p < 3; p = p + 1) if (end_valid[p]) res_reg[p] <= end_res[p*RW+:RW];
    end
  end

  // The last B or N row may end in the cycle of done, so it bypasses its hold
  wire [RW-1:0] res_a = end_valid[0] ? end_res[0+:RW] : res_reg[0];
  wire [RW-1:0] res_b = end_valid[1] ? end_res[RW+:RW] : res_reg[1];
  wire [RW-1:0] res_n = end_valid[2] ? end_res[2*RW+:RW] : res_reg[2];

  // 2^k is 2^(k mod 16) modulo 2^16-1, and zero once k is past the result
  wire pow2_inside = ({1'b0, pow2_word_reg} < len_d_reg);
  wire [RW-1:0] pow2_res = pow2_inside ? (PLUS_ONE << pow2_bit_reg) : ZERO;

  // Terms of the writing pass; doubling is a rotation and negation a complement
  reg [RW-1:0] term_a;
  reg [RW-1:0] term_q;
  reg [RW-1:0] term_r;
  reg [RW-1:0] term_k;

  always @(*) begin
    term_a = res_a;
    term_q = ZERO;
    term_r = ZERO;
    term_k = ZERO;
    case (opc_reg)
      `LKB_OP_ADD: term_q = res_b;
      `LKB_OP_SUB: begin
        term_q = ~res_b;
        term_k = PLUS_ONE;
      end
      `LKB_OP_DBL: begin
        term_a = {res_a[RW-2:0], res_a[RW-1]};
        term_q = vec_branch ? res_n : ~res_n;
        term_k = vec_branch ? MINUS_ONE : PLUS_ONE;
      end
      `LKB_OP_NORM: term_q = vec_branch ? res_n : ZERO;
      `LKB_OP_CANON: begin
        term_q = vec_branch ? ~res_n : ZERO;
        term_k = vec_branch ? PLUS_ONE : ZERO;
      end
      `LKB_OP_MSUB: begin
        term_q = ~res_b;
        term_r = vec_branch ? res_n : ZERO;
        term_k = PLUS_ONE;
      end
      `LKB_OP_CLEAR: term_a = ZERO;
      `LKB_OP_POW2: term_a = pow2_res;
      default: ;
    endcase
  end

  // Carry-save sum modulo 2^16-1: the carry out of bit 15 wraps into bit 0
  function [2*RW-1:0] csa;
    input [RW-1:0] x;
    input [RW-1:0] y;
    input [RW-1:0] z;
    reg [RW-1:0] majority;
    begin
      majority = (x & y) | (x & z) | (y & z);
      csa = {{majority[RW-2:0], majority[RW-1]}, x ^ y ^ z};
    end
  endfunction

  wire [2*RW-1:0] layer1 = csa(term_a, term_q, term_r);
  wire [2*RW-1:0] layer2 = csa(layer1[RW-1:0], layer1[2*RW-1:RW], term_k);
  wire [2*RW-1:0] layer3 = csa(layer2[RW-1:0], layer2[2*RW-1:RW], ~vec_high);
  wire [  RW-1:0] pred_sum;

  lkb_res_add u_add_pred (
      .a  (layer3[RW-1:0]),
      .b  (layer3[2*RW-1:RW]),
      .sum(pred_sum)
  );

  reg [RW-1:0] pred_reg;

  always @(posedge clk) begin
    if (!rst_n) pred_reg <= ZERO;
    else if (fadd_done) pred_reg <= pred_sum;
  end

  assign pred = pred_reg;

endmodule
