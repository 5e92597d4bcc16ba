// Sign, pass results and flags of one vector unit copy

`include "lkb_defs.vh"

module lkb_fadd_flags (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire                  setup_first,
    input wire                  second_pass,
    input wire [`LKB_OPC_W-1:0] opc,
    input wire                  pass_end,

    input wire sign_load,
    input wire sign_bit,

    input wire                   step,
    input wire                   first,
    input wire [ `LKB_LEN_W-1:0] word,
    input wire                   flag_word,
    input wire                   zero,
    input wire                   carry_out,
    input wire                   y_top,
    input wire [`LKB_WORD_W-1:0] a_word,

    output wire                   sign,
    output wire                   ge,
    output wire                   borrow,
    output wire                   carry_flag,
    output wire                   eq_acc,
    output wire                   flag_lt,
    output wire                   flag_eq,
    output wire                   flag_neg,
    output wire [`LKB_WORD_W-1:0] ninv_lo,
    output wire [`LKB_WORD_W-1:0] ninv_hi,
    output wire                   branch
);

  localparam W = `LKB_WORD_W;
  localparam LW = `LKB_LEN_W;

  localparam [`LKB_OPC_W-1:0] OP_ADD = `LKB_OP_ADD;
  localparam [`LKB_OPC_W-1:0] OP_SUB = `LKB_OP_SUB;
  localparam [`LKB_OPC_W-1:0] OP_CMP = `LKB_OP_CMP;
  localparam [`LKB_OPC_W-1:0] OP_DBL = `LKB_OP_DBL;
  localparam [`LKB_OPC_W-1:0] OP_CANON = `LKB_OP_CANON;
  localparam [`LKB_OPC_W-1:0] OP_NINV = `LKB_OP_NINV;
  localparam [`LKB_OPC_W-1:0] OP_MSUB = `LKB_OP_MSUB;
  localparam [`LKB_OPC_W-1:0] OP_NORM = `LKB_OP_NORM;

  reg         sign_reg;
  reg         sign_next;
  reg         ge_reg;
  reg         ge_next;
  reg         borrow_reg;
  reg         borrow_next;
  reg         carry_flag_reg;
  reg         carry_flag_next;
  reg         eq_acc_reg;
  reg         eq_acc_next;
  reg         flag_lt_reg;
  reg         flag_lt_next;
  reg         flag_eq_reg;
  reg         flag_eq_next;
  reg         flag_neg_reg;
  reg         flag_neg_next;
  reg [W-1:0] ninv_lo_reg;
  reg [W-1:0] ninv_lo_next;
  reg [W-1:0] ninv_hi_reg;
  reg [W-1:0] ninv_hi_next;

  always @(*) begin
    sign_next = sign_reg;
    ge_next = ge_reg;
    borrow_next = borrow_reg;
    carry_flag_next = carry_flag_reg;
    eq_acc_next = eq_acc_reg;
    flag_lt_next = flag_lt_reg;
    flag_eq_next = flag_eq_reg;
    flag_neg_next = flag_neg_reg;
    ninv_lo_next = ninv_lo_reg;
    ninv_hi_next = ninv_hi_reg;
    if (setup_first) begin
      sign_next = 1'b0;
      ninv_lo_next = {W{1'b0}};
      ninv_hi_next = {W{1'b0}};
    end
    if (sign_load) sign_next = sign_bit;
    if (step) begin
      eq_acc_next = zero && (first || eq_acc_reg);
      // The word's carry out leaves either from the adder or from the top
      // compressor bit; with two operands at most one of them is set
      if (flag_word) carry_flag_next = carry_out | y_top;
      if ((opc == OP_NINV) && (word == {LW{1'b0}})) ninv_lo_next = a_word;
      if ((opc == OP_NINV) && (word == {{(LW - 1) {1'b0}}, 1'b1})) ninv_hi_next = a_word;
    end
    if (pass_end) begin
      case (opc)
        OP_ADD:   flag_neg_next = carry_flag_reg;
        OP_SUB:   flag_neg_next = ~carry_flag_reg;
        OP_CMP: begin
          flag_lt_next = ~carry_flag_reg;
          flag_eq_next = eq_acc_reg;
        end
        OP_CANON: if (!second_pass) ge_next = carry_flag_reg;
        OP_MSUB:  if (!second_pass) borrow_next = ~carry_flag_reg;
        default:  ;
      endcase
    end
    if (flush) begin
      sign_next = 1'b0;
      ge_next = 1'b0;
      borrow_next = 1'b0;
      carry_flag_next = 1'b0;
      eq_acc_next = 1'b0;
      flag_lt_next = 1'b0;
      flag_eq_next = 1'b0;
      flag_neg_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sign_reg <= 1'b0;
      ge_reg <= 1'b0;
      borrow_reg <= 1'b0;
      carry_flag_reg <= 1'b0;
      eq_acc_reg <= 1'b0;
      flag_lt_reg <= 1'b0;
      flag_eq_reg <= 1'b0;
      flag_neg_reg <= 1'b0;
      ninv_lo_reg <= {W{1'b0}};
      ninv_hi_reg <= {W{1'b0}};
    end else begin
      sign_reg <= sign_next;
      ge_reg <= ge_next;
      borrow_reg <= borrow_next;
      carry_flag_reg <= carry_flag_next;
      eq_acc_reg <= eq_acc_next;
      flag_lt_reg <= flag_lt_next;
      flag_eq_reg <= flag_eq_next;
      flag_neg_reg <= flag_neg_next;
      ninv_lo_reg <= ninv_lo_next;
      ninv_hi_reg <= ninv_hi_next;
    end
  end

  assign sign = sign_reg;
  assign ge = ge_reg;
  assign borrow = borrow_reg;
  assign carry_flag = carry_flag_reg;
  assign eq_acc = eq_acc_reg;
  assign flag_lt = flag_lt_reg;
  assign flag_eq = flag_eq_reg;
  assign flag_neg = flag_neg_reg;
  assign ninv_lo = ninv_lo_reg;
  assign ninv_hi = ninv_hi_reg;

  // Branch of the writing pass, for the residue prediction
  assign branch = ((opc == OP_DBL) || (opc == OP_NORM)) ? sign_reg :
                  (opc == OP_CANON) ? ge_reg : (opc == OP_MSUB) ? borrow_reg : 1'b0;

endmodule
