// Pass setup and lane controls of the vector unit

`include "lkb_defs.vh"

module lkb_fadd_decode (
    input wire [`LKB_OPC_W-1:0] opc_reg,
    input wire                  pass_reg,
    input wire                  sign_reg,
    input wire                  ge_reg,
    input wire                  borrow_reg,
    input wire [`LKB_LEN_W-1:0] len_a_reg,
    input wire [`LKB_LEN_W-1:0] len_b_reg,
    input wire [`LKB_LEN_W-1:0] len_n_reg,
    input wire [`LKB_LEN_W-1:0] len_d_reg,

    output reg [`LKB_LEN_W-1:0] setup_len_a,
    output reg [`LKB_LEN_W-1:0] setup_len_b,
    output reg [`LKB_LEN_W-1:0] setup_len_n,
    output reg [`LKB_LEN_W-1:0] setup_words,
    output reg [`LKB_LEN_W-1:0] setup_flag_word,
    output reg                  setup_peek,
    output reg                  setup_write,
    output reg                  setup_final,

    input  wire       vec_mode,
    input  wire       arr_nt,
    output wire [1:0] lane_p_sel,
    output wire [1:0] lane_q_sel,
    output wire       lane_q_inv,
    output wire [1:0] lane_r_sel,
    output wire       lane_cin
);

  localparam LW = `LKB_LEN_W;

  // Lane selects
  localparam [1:0] P_A = 2'd0;
  localparam [1:0] P_A2 = 2'd1;
  localparam [1:0] P_SUM = 2'd2;
  localparam [1:0] P_POW2 = 2'd3;
  localparam [1:0] Q_ZERO = 2'd0;
  localparam [1:0] Q_B = 2'd1;
  localparam [1:0] Q_N = 2'd2;
  localparam [1:0] Q_CARRY = 2'd3;
  localparam [1:0] R_ZERO = 2'd0;
  localparam [1:0] R_N = 2'd1;
  localparam [1:0] R_C32 = 2'd2;

  localparam [`LKB_OPC_W-1:0] OP_ADD = `LKB_OP_ADD;
  localparam [`LKB_OPC_W-1:0] OP_SUB = `LKB_OP_SUB;
  localparam [`LKB_OPC_W-1:0] OP_CMP = `LKB_OP_CMP;
  localparam [`LKB_OPC_W-1:0] OP_DBL = `LKB_OP_DBL;
  localparam [`LKB_OPC_W-1:0] OP_CANON = `LKB_OP_CANON;
  localparam [`LKB_OPC_W-1:0] OP_CLEAR = `LKB_OP_CLEAR;
  localparam [`LKB_OPC_W-1:0] OP_NINV = `LKB_OP_NINV;
  localparam [`LKB_OPC_W-1:0] OP_MSUB = `LKB_OP_MSUB;
  localparam [`LKB_OPC_W-1:0] OP_NORM = `LKB_OP_NORM;
  localparam [`LKB_OPC_W-1:0] OP_POW2 = `LKB_OP_POW2;

  // Setup of a pass
  function automatic [LW-1:0] max_len;
    input [LW-1:0] x;
    input [LW-1:0] y;
    begin
      max_len = (x > y) ? x : y;
    end
  endfunction

  always @(*) begin
    setup_len_a = len_a_reg;
    setup_len_b = {LW{1'b0}};
    setup_len_n = {LW{1'b0}};
    setup_peek  = 1'b0;
    setup_write = 1'b1;
    setup_final = 1'b1;
    case (opc_reg)
      OP_ADD, OP_SUB: setup_len_b = len_b_reg;
      OP_CMP: begin
        setup_len_b = len_b_reg;
        setup_write = 1'b0;
      end
      OP_DBL, OP_NORM: begin
        setup_len_n = len_n_reg;
        setup_peek  = 1'b1;
      end
      OP_CANON: begin
        setup_len_n = len_n_reg;
        setup_write = pass_reg;
        setup_final = pass_reg;
      end
      OP_MSUB: begin
        setup_len_b = len_b_reg;
        setup_len_n = pass_reg ? len_n_reg : {LW{1'b0}};
        setup_write = pass_reg;
        setup_final = pass_reg;
      end
      OP_CLEAR, OP_POW2: setup_len_a = {LW{1'b0}};
      OP_NINV: begin
        setup_write = 1'b0;
        setup_final = 1'b0;
      end
      default: ;
    endcase
    setup_words = max_len(max_len(setup_len_a, setup_len_b),
                          max_len(setup_len_n, setup_write ? len_d_reg : {LW{1'b0}}));
    if ((opc_reg == OP_ADD) || (opc_reg == OP_SUB)) setup_flag_word = len_d_reg - 1'b1;
    else setup_flag_word = setup_words - 1'b1;
  end

  // Lane control
  reg [1:0] vec_p_sel;
  reg [1:0] vec_q_sel;
  reg       vec_q_inv;
  reg [1:0] vec_r_sel;
  reg       vec_cin;

  always @(*) begin
    vec_p_sel = P_A;
    vec_q_sel = Q_ZERO;
    vec_q_inv = 1'b0;
    vec_r_sel = R_ZERO;
    vec_cin   = 1'b0;
    case (opc_reg)
      OP_ADD:  vec_q_sel = Q_B;
      OP_SUB, OP_CMP: begin
        vec_q_sel = Q_B;
        vec_q_inv = 1'b1;
        vec_cin   = 1'b1;
      end
      OP_DBL: begin
        vec_p_sel = P_A2;
        vec_q_sel = Q_N;
        vec_q_inv = ~sign_reg;
        vec_cin   = ~sign_reg;
      end
      OP_NORM: vec_q_sel = sign_reg ? Q_N : Q_ZERO;
      OP_CANON: begin
        vec_q_sel = (!pass_reg || ge_reg) ? Q_N : Q_ZERO;
        vec_q_inv = !pass_reg || ge_reg;
        vec_cin   = !pass_reg || ge_reg;
      end
      OP_MSUB: begin
        vec_q_sel = Q_B;
        vec_q_inv = 1'b1;
        vec_cin   = 1'b1;
        vec_r_sel = (pass_reg && borrow_reg) ? R_N : R_ZERO;
      end
      OP_POW2: vec_p_sel = P_POW2;
      default: ;
    endcase
  end

  // Fixed controls for the array stream
  assign lane_p_sel = vec_mode ? vec_p_sel : P_SUM;
  assign lane_q_sel = vec_mode ? vec_q_sel : Q_CARRY;
  assign lane_q_inv = vec_mode ? vec_q_inv : 1'b0;
  assign lane_r_sel = vec_mode ? vec_r_sel : R_C32;
  assign lane_cin   = vec_mode ? vec_cin : arr_nt;

endmodule
