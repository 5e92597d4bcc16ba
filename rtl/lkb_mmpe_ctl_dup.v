// Complemented copy of the PE pass control, compared with the main control every cycle
//
// The copy counts down in complemented form from its own start and stop conditions and keeps its
// own complemented word counts, loaded from the start inputs, so a flip in either counter, in a
// word count, or in the increment or stop logic makes the two disagree. It also predicts the PE's
// valid flags from the main counters, which the counter compare covers, and from its own word
// counts. It sits in a module of its own, kept as a hierarchy by synthesis, so that the compares
// are not folded away.

`include "lkb_defs.vh"

module lkb_mmpe_ctl_dup (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire retired,

    input wire                  normal_start,
    input wire                  fix_start,
    input wire [           1:0] start_mode,
    input wire [`LKB_LEN_W-1:0] pass_words,
    input wire [`LKB_LEN_W-1:0] emit_words,
    input wire                  emit_drop,
    input wire                  s_op_valid,

    // Main counters and word counts
    input wire                  acc_on,
    input wire [`LKB_LEN_W-1:0] acc_j,
    input wire                  fix_on,
    input wire [`LKB_LEN_W-1:0] fix_f,
    input wire [`LKB_LEN_W-1:0] words,
    input wire [`LKB_LEN_W-1:0] words_emit,

    // Main valid flags, the result and quotient flags as the PE drives them
    input wire link_valid,
    input wire link_first,
    input wire op1_valid,
    input wire op2_valid,
    input wire emit_valid,
    input wire q_valid,
    input wire qf_valid,

    output wire error,
    output wire flag_error
);

  localparam LW = `LKB_LEN_W;

  localparam [1:0] MODE_MM = 2'd0;

  // Complement of the fix pass step 1 and of the step of the last fix word (words + 6)
  localparam [LW-1:0] F_START_INV = ~8'd1;
  localparam [LW-1:0] F_LAST_OFFSET = 8'd6;

  // Fix steps of the two quotient words and of the first result word
  localparam [LW-1:0] F_QF0 = 8'd3;
  localparam [LW-1:0] F_QF1 = 8'd4;
  localparam [LW-1:0] F_EMIT = 8'd9;

  // Flag copies, complemented
  localparam FLAG_LINK_VALID = 0;
  localparam FLAG_LINK_FIRST = 1;
  localparam FLAG_OP1_VALID = 2;
  localparam FLAG_OP2_VALID = 3;
  localparam FLAG_EMIT_VALID = 4;
  localparam FLAG_Q_VALID = 5;
  localparam FLAG_QF_VALID = 6;
  localparam FLAGS = 7;

  reg acc_off_reg;
  reg [LW-1:0] acc_j_inv_reg;
  reg fix_off_reg;
  reg [LW-1:0] fix_f_inv_reg;
  reg [LW-1:0] words_inv_reg;
  reg [LW-1:0] emit_words_inv_reg;
  reg started_reg;
  reg [FLAGS-1:0] flag_n_reg;
  reg error_reg;

  wire [LW-1:0] own_words = ~words_inv_reg;
  wire acc_stop = acc_j_inv_reg == ~(own_words - 8'd1);
  wire fix_stop = fix_f_inv_reg == ~(own_words + F_LAST_OFFSET);

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_off_reg        <= 1'b1;
      acc_j_inv_reg      <= {LW{1'b1}};
      fix_off_reg        <= 1'b1;
      fix_f_inv_reg      <= {LW{1'b1}};
      words_inv_reg      <= {LW{1'b1}};
      emit_words_inv_reg <= {LW{1'b1}};
    end else begin
      if (normal_start) begin
        acc_off_reg   <= 1'b0;
        acc_j_inv_reg <= {LW{1'b1}};
      end else if (!acc_off_reg) begin
        acc_off_reg   <= acc_stop;
        acc_j_inv_reg <= acc_j_inv_reg - 8'd1;
      end

      if (fix_start) begin
        fix_off_reg   <= 1'b0;
        fix_f_inv_reg <= F_START_INV;
      end else if (!fix_off_reg) begin
        fix_off_reg   <= fix_stop;
        fix_f_inv_reg <= fix_f_inv_reg - 8'd1;
      end

      // A fix start takes the word count and clears the emit count, as in the main control
      if (normal_start || fix_start) words_inv_reg <= ~pass_words;
      if (fix_start) emit_words_inv_reg <= {LW{1'b1}};
      else if (normal_start) emit_words_inv_reg <= ~emit_words;

      if (flush) begin
        acc_off_reg <= 1'b1;
        fix_off_reg <= 1'b1;
      end
    end
  end

  // Flag predictions, one cycle ahead of the flags they are compared with
  wire normal_emit_now = acc_on && (acc_j < ~emit_words_inv_reg);
  wire fix_emit_now = fix_on && (fix_f >= F_EMIT);
  wire qf_now = fix_on && ((fix_f == F_QF0) || (fix_f == F_QF1));

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      started_reg <= 1'b0;
      flag_n_reg  <= {FLAGS{1'b1}};
    end else begin
      started_reg <= normal_start;
      flag_n_reg[FLAG_LINK_VALID] <= !acc_on;
      flag_n_reg[FLAG_LINK_FIRST] <= !(acc_on && started_reg);
      flag_n_reg[FLAG_OP1_VALID] <= !s_op_valid;
      flag_n_reg[FLAG_OP2_VALID] <= flag_n_reg[FLAG_OP1_VALID];
      flag_n_reg[FLAG_EMIT_VALID] <= !((normal_start && emit_drop) || normal_emit_now ||
          fix_emit_now);
      flag_n_reg[FLAG_Q_VALID] <= !(normal_start && (start_mode == MODE_MM));
      flag_n_reg[FLAG_QF_VALID] <= !qf_now;
    end
  end

  // Counter compare
  //
  // The counter values are compared only while a pass runs. An idle counter is reloaded by the
  // next start, so a flip in it is harmless, and comparing it would raise an alarm on every
  // operation until this PE happened to start that kind of pass again.
  wire acc_mismatch = (acc_on || !acc_off_reg) && (acc_j != ~acc_j_inv_reg);
  wire fix_mismatch = (fix_on || !fix_off_reg) && (fix_f != ~fix_f_inv_reg);

  always @(posedge clk) begin
    if (!rst_n || flush) error_reg <= 1'b0;
    else
      error_reg <= (acc_on == acc_off_reg) || (fix_on == fix_off_reg) || acc_mismatch ||
          fix_mismatch;
  end

  // Word counts and flags
  //
  // The word counts are compared while a pass that uses them runs, for the reason above. The
  // result and quotient flags are compared as they leave the PE, after the retirement gate.
  wire words_mismatch = (!acc_off_reg || !fix_off_reg) && (words != own_words);
  wire emit_words_mismatch = !acc_off_reg && (words_emit != ~emit_words_inv_reg);
  wire [FLAGS-1:0] flag_now = {
    qf_valid, q_valid, emit_valid, op2_valid, op1_valid, link_first, link_valid
  };
  wire [FLAGS-1:0] flag_gate = {!retired, !retired, !retired, 1'b1, 1'b1, 1'b1, 1'b1};
  wire flag_mismatch = |(flag_now ^ (~flag_n_reg & flag_gate));

  assign error = error_reg;
  assign flag_error = words_mismatch || emit_words_mismatch || flag_mismatch;

endmodule
