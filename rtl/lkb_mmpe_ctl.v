// Pass control of one PE
//
// The PE runs either a normal pass, one accumulate cycle per word of T, or a fix pass, counted by
// fix_f from the fix start. Every flag that steers the datapath is decoded from the next state and
// registered, so the datapath sees only flops and never a compare against words_reg.

`include "lkb_defs.vh"

module lkb_mmpe_ctl (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire                   normal_start,
    input wire                   fix_start,
    input wire [            1:0] start_mode,
    input wire [`LKB_ITER_W-1:0] start_iter,
    input wire [ `LKB_LEN_W-1:0] pass_words,
    input wire [ `LKB_LEN_W-1:0] emit_words,

    output wire                   acc_on,
    output wire [ `LKB_LEN_W-1:0] acc_j,
    output wire [ `LKB_LEN_W-1:0] words,
    output wire [ `LKB_LEN_W-1:0] words_emit,
    output wire [            1:0] mode,
    output wire [`LKB_ITER_W-1:0] iter,
    output wire                   fix_on,
    output wire [ `LKB_LEN_W-1:0] fix_f,
    output wire                   fix_sel_n,

    // Normal pass flags
    output wire link_use,
    output wire prod_on,
    output wire normal_last,
    output wire in_last,
    output wire normal_emit,
    output wire delta_stage1,
    output wire delta_stage2,
    output wire delta_stage3,
    output wire q_gate,

    // Fix pass flags
    output wire fix_resolve_t1,
    output wire fix_resolve_qf0,
    output wire fix_resolve_qf1,
    output wire fix_clear_hi,
    output wire fix_acc_t,
    output wire fix_low,
    output wire fix_emit,
    output wire fix_last,
    output wire fix_t_take,
    output wire fix_n_take,

    output wire acc_en
);

  localparam LW = `LKB_LEN_W;

  localparam [1:0] MODE_MM = 2'd0;
  localparam [1:0] MODE_PROD = 2'd1;
  localparam [1:0] MODE_FIX = 2'd2;

  // Fix pass steps, counted in fix_f
  localparam [LW-1:0] F_RESOLVE_T1 = 8'd1;
  localparam [LW-1:0] F_ACC_QF0 = 8'd2;
  localparam [LW-1:0] F_ACC_QF1 = 8'd3;
  localparam [LW-1:0] F_RESOLVE_QF1 = 8'd4;
  localparam [LW-1:0] F_CLEAR_HI = 8'd6;
  localparam [LW-1:0] F_ACC_T = 8'd7;
  localparam [LW-1:0] F_EMIT = 8'd9;

  reg                   acc_on_reg;
  reg                   acc_on_next;
  reg [         LW-1:0] acc_j_reg;
  reg [         LW-1:0] acc_j_next;
  reg [         LW-1:0] words_reg;
  reg [         LW-1:0] words_next;
  reg [         LW-1:0] emit_words_reg;
  reg [         LW-1:0] emit_words_next;
  reg [            1:0] mode_reg;
  reg [            1:0] mode_next;
  reg [`LKB_ITER_W-1:0] iter_reg;
  reg [`LKB_ITER_W-1:0] iter_next;
  reg                   fix_on_reg;
  reg                   fix_on_next;
  reg [         LW-1:0] fix_f_reg;
  reg [         LW-1:0] fix_f_next;

  reg                   fix_sel_n_reg;
  reg                   prod_on_reg;
  reg                   link_use_reg;
  reg                   normal_last_reg;
  reg                   in_last_reg;
  reg                   normal_emit_reg;
  reg                   delta_stage1_reg;
  reg                   delta_stage2_reg;
  reg                   delta_stage3_reg;
  reg                   q_gate_reg;
  reg                   fix_resolve_t1_reg;
  reg                   fix_resolve_qf0_reg;
  reg                   fix_resolve_qf1_reg;
  reg                   fix_clear_hi_reg;
  reg                   fix_acc_t_reg;
  reg                   fix_low_reg;
  reg                   fix_emit_reg;
  reg                   fix_last_reg;
  reg                   fix_t_take_reg;
  reg                   fix_n_take_reg;
  reg                   acc_en_reg;

  // Next state
  always @(*) begin
    acc_on_next     = acc_on_reg;
    acc_j_next      = acc_j_reg;
    words_next      = words_reg;
    emit_words_next = emit_words_reg;
    mode_next       = mode_reg;
    iter_next       = iter_reg;
    fix_on_next     = fix_on_reg;
    fix_f_next      = fix_f_reg;

    if (acc_on_reg) begin
      acc_j_next  = acc_j_reg + 8'd1;
      acc_on_next = !normal_last_reg;
    end
    if (fix_on_reg) begin
      fix_f_next  = fix_f_reg + 8'd1;
      fix_on_next = !fix_last_reg;
    end

    if (normal_start) begin
      acc_on_next     = 1'b1;
      acc_j_next      = 8'd0;
      words_next      = pass_words;
      emit_words_next = emit_words;
      mode_next       = start_mode;
      iter_next       = start_iter;
    end
    if (fix_start) begin
      fix_on_next     = 1'b1;
      fix_f_next      = F_RESOLVE_T1;
      words_next      = pass_words;
      emit_words_next = 8'd0;
      mode_next       = MODE_FIX;
      iter_next       = start_iter;
    end

    if (flush) begin
      acc_on_next = 1'b0;
      fix_on_next = 1'b0;
    end
  end

  // Flags for the next cycle
  wire fix_t_next = fix_on_next && (fix_f_next >= F_ACC_T);
  wire [LW-1:0] fix_k_next = fix_f_next - F_ACC_T;

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_on_reg          <= 1'b0;
      acc_j_reg           <= 8'd0;
      words_reg           <= 8'd0;
      emit_words_reg      <= 8'd0;
      mode_reg            <= MODE_MM;
      iter_reg            <= {`LKB_ITER_W{1'b0}};
      fix_on_reg          <= 1'b0;
      fix_f_reg           <= 8'd0;
      fix_sel_n_reg       <= 1'b1;
      prod_on_reg         <= 1'b0;
      link_use_reg        <= 1'b0;
      normal_last_reg     <= 1'b0;
      in_last_reg         <= 1'b0;
      normal_emit_reg     <= 1'b0;
      delta_stage1_reg    <= 1'b0;
      delta_stage2_reg    <= 1'b0;
      delta_stage3_reg    <= 1'b0;
      q_gate_reg          <= 1'b0;
      fix_resolve_t1_reg  <= 1'b0;
      fix_resolve_qf0_reg <= 1'b0;
      fix_resolve_qf1_reg <= 1'b0;
      fix_clear_hi_reg    <= 1'b0;
      fix_acc_t_reg       <= 1'b0;
      fix_low_reg         <= 1'b0;
      fix_emit_reg        <= 1'b0;
      fix_last_reg        <= 1'b0;
      fix_t_take_reg      <= 1'b0;
      fix_n_take_reg      <= 1'b0;
      acc_en_reg          <= 1'b0;
    end else begin
      acc_on_reg <= acc_on_next;
      acc_j_reg <= acc_j_next;
      words_reg <= words_next;
      emit_words_reg <= emit_words_next;
      mode_reg <= mode_next;
      iter_reg <= iter_next;
      fix_on_reg <= fix_on_next;
      fix_f_reg <= fix_f_next;
      fix_sel_n_reg <= !fix_on_next;

      link_use_reg <= acc_on_next && (acc_j_next < words_next - 8'd1);

      prod_on_reg <= (acc_on_next && (acc_j_next < words_next - 8'd1)) || fix_on_next;
      normal_last_reg <= acc_on_next && (acc_j_next == words_next - 8'd1);
      in_last_reg <= acc_on_next && (acc_j_next == words_next - 8'd2);
      normal_emit_reg <= acc_on_next && (acc_j_next < emit_words_next);
      delta_stage1_reg <= acc_on_next && (acc_j_next == 8'd0);
      delta_stage2_reg <= acc_on_next && (acc_j_next == 8'd1);
      delta_stage3_reg <= acc_on_next && (acc_j_next == 8'd2);
      q_gate_reg <= (mode_next != MODE_PROD) || fix_on_next;

      fix_resolve_t1_reg <= fix_on_next && (fix_f_next == F_RESOLVE_T1);
      fix_resolve_qf0_reg <= fix_on_next && (fix_f_next == F_ACC_QF1);
      fix_resolve_qf1_reg <= fix_on_next && (fix_f_next == F_RESOLVE_QF1);
      fix_clear_hi_reg <= fix_on_next && (fix_f_next == F_CLEAR_HI);
      fix_acc_t_reg <= fix_t_next;
      fix_low_reg <= fix_t_next && (fix_k_next < 8'd2);
      fix_emit_reg <= fix_on_next && (fix_f_next >= F_EMIT);
      fix_last_reg <= fix_t_next && (fix_k_next == words_next - 8'd1);
      fix_t_take_reg <= fix_on_next && (fix_f_next < words_next);
      fix_n_take_reg      <= fix_on_next && (fix_f_next >= F_CLEAR_HI) &&
          (fix_k_next != words_next - 8'd1);
      acc_en_reg          <= acc_on_next || (fix_on_next && ((fix_f_next == F_ACC_QF0) ||
          (fix_f_next == F_ACC_QF1) || (fix_f_next >= F_ACC_T)));
    end
  end

  assign acc_on          = acc_on_reg;
  assign acc_j           = acc_j_reg;
  assign words           = words_reg;
  assign words_emit      = emit_words_reg;
  assign mode            = mode_reg;
  assign iter            = iter_reg;
  assign fix_on          = fix_on_reg;
  assign fix_f           = fix_f_reg;

  // A complemented copy of fix_on for the second multiplier's operand select. It halves the
  // fanout of fix_on on the worst path, and being complemented it is not merged back into fix_on.
  assign fix_sel_n       = fix_sel_n_reg;

  assign link_use        = link_use_reg;

  assign prod_on         = prod_on_reg;
  assign normal_last     = normal_last_reg;
  assign in_last         = in_last_reg;
  assign normal_emit     = normal_emit_reg;
  assign delta_stage1    = delta_stage1_reg;
  assign delta_stage2    = delta_stage2_reg;
  assign delta_stage3    = delta_stage3_reg;
  assign q_gate          = q_gate_reg;
  assign fix_resolve_t1  = fix_resolve_t1_reg;
  assign fix_resolve_qf0 = fix_resolve_qf0_reg;
  assign fix_resolve_qf1 = fix_resolve_qf1_reg;
  assign fix_clear_hi    = fix_clear_hi_reg;
  assign fix_acc_t       = fix_acc_t_reg;
  assign fix_low         = fix_low_reg;
  assign fix_emit        = fix_emit_reg;
  assign fix_last        = fix_last_reg;
  assign fix_t_take      = fix_t_take_reg;
  assign fix_n_take      = fix_n_take_reg;
  assign acc_en          = acc_en_reg;

endmodule
