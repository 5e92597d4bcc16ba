// Montgomery array processing element
//
// One PE runs one pass of the Montgomery loop over the words of T: it resolves the quotient word
// from the upstream link, forms a_i*b_j + q_i*nt_j for one operand word per cycle in a carry-save
// tree, and adds the result to the shifted T word on its link to the next PE. A fix pass reuses the
// same multipliers first for q_f = T*N' mod 2^64 and then for (T + q_f*N) / 2^64 with N taken from
// the fix bus. Every layer has predicted parity, every register carries parity, and every pass,
// the fix pass included, is checked modulo 2^16-1 in lkb_mmpe_res.

`include "lkb_defs.vh"

module lkb_mmpe (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire retired,

    // Pass start
    input wire                   start,
    input wire [            1:0] start_mode,
    input wire [`LKB_ITER_W-1:0] start_iter,
    input wire [`LKB_WORD_W-1:0] start_a,
    input wire                   start_a_par,
    input wire [ `LKB_LEN_W-1:0] pass_words,
    input wire [ `LKB_LEN_W-1:0] emit_words,
    input wire                   emit_drop,
    input wire [ `LKB_RES_W-1:0] res_b,
    input wire [ `LKB_RES_W-1:0] res_nt,

    // Upstream link
    input wire                   s_link_valid,
    input wire                   s_link_first,
    input wire [`LKB_WORD_W-1:0] s_link_sum,
    input wire [  `LKB_WORD_W:0] s_link_carry,
    input wire                   s_link_sum_par,
    input wire                   s_link_carry_par,

    // Operand words from upstream
    input wire                   s_op_valid,
    input wire [`LKB_WORD_W-1:0] s_op_b,
    input wire                   s_op_b_par,
    input wire [`LKB_WORD_W-1:0] s_op_nt,
    input wire                   s_op_nt_par,
    input wire                   s_op_chain,

    // Fix bus
    input wire [`LKB_WORD_W-1:0] fix_word,
    input wire                   fix_par,

    // Downstream link
    output wire                   m_link_valid,
    output wire                   m_link_first,
    output wire [`LKB_WORD_W-1:0] m_link_sum,
    output wire [  `LKB_WORD_W:0] m_link_carry,
    output wire                   m_link_sum_par,
    output wire                   m_link_carry_par,

    // Operand words to downstream
    output wire                   m_op_valid,
    output wire [`LKB_WORD_W-1:0] m_op_b,
    output wire                   m_op_b_par,
    output wire [`LKB_WORD_W-1:0] m_op_nt,
    output wire                   m_op_nt_par,
    output wire                   m_op_chain,

    // Result words, quotients
    output wire                   emit_valid,
    output wire [ `LKB_CSW_W-1:0] emit_word,
    output wire [            1:0] emit_par,
    output wire                   q_valid,
    output wire [`LKB_WORD_W-1:0] q_data,
    output wire                   qf_valid,
    output wire [`LKB_WORD_W-1:0] qf_data,

    // Checks
    output wire                   err_csa,
    output wire                   err_reg,
    output wire                   err_qadd,
    output wire                   err_pass,
    output wire                   err_ctl,
    output wire                   err_fix,
    output wire                   err_fix_in,
    output wire                   err_op,
    output wire                   err_op_chain,
    output wire [`LKB_WIDX_W-1:0] err_word,
    output wire [`LKB_ITER_W-1:0] err_iter,
    output wire                   busy
);

  localparam WW = `LKB_WORD_W;
  localparam PROD_W = 65;
  localparam HI_W = 35;

  localparam [1:0] MODE_MM = 2'd0;
  localparam [1:0] MODE_PROD = 2'd1;
  localparam [1:0] MODE_FIX = 2'd2;

  wire normal_start = start && !retired && (start_mode != MODE_FIX);
  wire fix_start = start && !retired && (start_mode == MODE_FIX);
  wire any_start = normal_start || fix_start;

  // Pass control
  wire acc_on;
  wire [`LKB_LEN_W-1:0] acc_j;
  wire [`LKB_LEN_W-1:0] words;
  wire [`LKB_LEN_W-1:0] words_emit;
  wire [1:0] mode;
  wire [`LKB_ITER_W-1:0] iter;
  wire fix_on;
  wire [`LKB_LEN_W-1:0] fix_f;
  wire fix_sel_n;
  wire link_use;
  wire prod_on;
  wire normal_last;
  wire in_last;
  wire normal_emit;
  wire delta_stage1;
  wire delta_stage2;
  wire delta_stage3;
  wire q_gate;
  wire fix_resolve_t1;
  wire fix_resolve_qf0;
  wire fix_resolve_qf1;
  wire fix_clear_hi;
  wire fix_acc_t;
  wire fix_low;
  wire fix_emit;
  wire fix_last;
  wire fix_t_take;
  wire fix_n_take;
  wire acc_en;

  lkb_mmpe_ctl u_ctl (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .normal_start   (normal_start),
      .fix_start      (fix_start),
      .start_mode     (start_mode),
      .start_iter     (start_iter),
      .pass_words     (pass_words),
      .emit_words     (emit_words),
      .acc_on         (acc_on),
      .acc_j          (acc_j),
      .words          (words),
      .words_emit     (words_emit),
      .mode           (mode),
      .iter           (iter),
      .fix_on         (fix_on),
      .fix_f          (fix_f),
      .fix_sel_n      (fix_sel_n),
      .link_use       (link_use),
      .prod_on        (prod_on),
      .normal_last    (normal_last),
      .in_last        (in_last),
      .normal_emit    (normal_emit),
      .delta_stage1   (delta_stage1),
      .delta_stage2   (delta_stage2),
      .delta_stage3   (delta_stage3),
      .q_gate         (q_gate),
      .fix_resolve_t1 (fix_resolve_t1),
      .fix_resolve_qf0(fix_resolve_qf0),
      .fix_resolve_qf1(fix_resolve_qf1),
      .fix_clear_hi   (fix_clear_hi),
      .fix_acc_t      (fix_acc_t),
      .fix_low        (fix_low),
      .fix_emit       (fix_emit),
      .fix_last       (fix_last),
      .fix_t_take     (fix_t_take),
      .fix_n_take     (fix_n_take),
      .acc_en         (acc_en)
  );


  // Datapath registers
  reg  [        WW-1:0] a_reg;
  reg                   a_par_reg;
  reg  [        WW-1:0] q_reg;
  reg                   q_par_reg;
  reg  [           1:0] ov_reg;
  reg  [    PROD_W-1:0] prod_sum_reg;
  reg  [    PROD_W-1:0] prod_carry_reg;
  reg  [           1:0] prod_par_reg;
  reg  [      HI_W-1:0] hi_sum_reg;
  reg  [      HI_W-1:0] hi_carry_reg;
  reg  [           1:0] hi_par_reg;
  reg                   link_valid_reg;
  reg                   link_first_reg;
  reg                   link_chk_reg;
  reg  [        WW-1:0] link_sum_reg;
  reg  [          WW:0] link_carry_reg;
  reg                   link_sum_par_reg;
  reg                   link_carry_par_reg;
  reg                   op1_valid_reg;
  reg  [        WW-1:0] op1_b_reg;
  reg                   op1_b_par_reg;
  reg  [        WW-1:0] op1_nt_reg;
  reg                   op1_nt_par_reg;
  reg                   op2_valid_reg;
  reg  [        WW-1:0] op2_b_reg;
  reg                   op2_b_par_reg;
  reg  [        WW-1:0] op2_nt_reg;
  reg                   op2_nt_par_reg;
  reg                   op1_chain_reg;
  reg                   op2_chain_reg;
  reg  [        WW-1:0] fix_prev_reg;
  reg                   fix_prev_par_reg;
  reg                   emit_valid_reg;
  reg  [`LKB_CSW_W-1:0] emit_word_reg;
  reg  [           1:0] emit_par_reg;
  reg                   q_valid_reg;
  reg                   qf_valid_reg;
  reg  [        WW-1:0] qf_data_reg;
  reg                   qf_par_reg;

  // Quotient resolve
  wire                  resolve_own = fix_resolve_qf0 || fix_resolve_qf1;
  wire [        WW-1:0] rs_sum = resolve_own ? link_sum_reg : s_link_sum;
  wire [          WW:0] rs_carry = resolve_own ? link_carry_reg : s_link_carry;
  // The carry out of q_f's low word belongs to its high word
  wire [           1:0] rs_cin = (fix_resolve_t1 || fix_resolve_qf1) ? ov_reg : 2'd0;

  wire [        WW+1:0] rs_main = {2'b00, rs_sum} + {1'b0, rs_carry} + {{WW{1'b0}}, rs_cin};

  // The duplicate sits in its own module, kept whole by synthesis, because an inline copy is
  // merged with rs_main and the compare is then tied low
  wire [        WW+1:0] rs_dup;
  lkb_mmqadd u_qadd_dup (
      .sum  (rs_sum),
      .carry(rs_carry),
      .cin  (rs_cin),
      .total(rs_dup)
  );

  wire resolve_any = normal_start || fix_start || fix_resolve_t1 || resolve_own;
  wire qadd_err = resolve_any && (rs_main != rs_dup);
  wire [WW-1:0] rs_q = rs_main[WW-1:0];
  wire [1:0] rs_ov = rs_main[WW+1:WW];

  // Probed by the datapath testbench for the four-cycle quotient loop
  /* verilator lint_off UNUSEDSIGNAL */
  wire resolve_valid = normal_start;
  /* verilator lint_on UNUSEDSIGNAL */

  // Product stage operands
  wire [WW-1:0] mul_b = fix_on ? fix_word : s_op_b;
  wire mul_b_par = fix_on ? fix_par : s_op_b_par;
  wire [WW-1:0] mul_nt = fix_sel_n ? s_op_nt : fix_prev_reg;
  wire mul_nt_par = fix_sel_n ? s_op_nt_par : fix_prev_par_reg;
  wire [WW-1:0] mul_q = q_reg & {WW{q_gate}};

  // Partial-product rows; a row's parity is its select bit times the operand parity
  wire [64*PROD_W-1:0] pp_rows;
  wire [63:0] pp_par;
  genvar r;
  generate
    for (r = 0; r < WW; r = r + 1) begin : g_row
      wire [PROD_W-1:0] row_ab = {{(PROD_W - WW) {1'b0}}, mul_b & {WW{a_reg[r]}}} << r;
      wire [PROD_W-1:0] row_qn = {{(PROD_W - WW) {1'b0}}, mul_nt & {WW{mul_q[r]}}} << r;
      assign pp_rows[r*PROD_W+:PROD_W] = row_ab;
      assign pp_rows[(WW+r)*PROD_W+:PROD_W] = row_qn;
      assign pp_par[r] = a_reg[r] & mul_b_par;
      assign pp_par[WW+r] = mul_q[r] & mul_nt_par;
    end
  endgenerate

  wire [PROD_W-1:0] prod_sum;
  wire [PROD_W-1:0] prod_carry;
  wire prod_sum_par;
  wire prod_carry_par;
  wire prod_tree_err;

  lkb_mmcsa #(
      .NUM_IN    (64),
      .WIDTH     (PROD_W),
      .CHECK_LAST(0)
  ) u_prod_tree (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush),
      .check    (prod_on),
      .ops      (pp_rows),
      .ops_par  (pp_par),
      .sum      (prod_sum),
      .carry    (prod_carry),
      .sum_par  (prod_sum_par),
      .carry_par(prod_carry_par),
      .error    (prod_tree_err)
  );

  // Accumulate stage
  wire [WW-1:0] out_sum;
  wire [WW:0] out_carry;
  wire out_sum_par;
  wire out_carry_par;
  wire [HI_W-1:0] hi_sum;
  wire [HI_W-1:0] hi_carry;
  wire hi_sum_par;
  wire hi_carry_par;
  wire acc_tree_err;
  wire delay_par_err;

  lkb_mmpe_acc #(
      .PROD_W(PROD_W),
      .HI_W  (HI_W)
  ) u_acc (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .fix_shift       (fix_start || fix_on),
      .fix_acc_t       (fix_acc_t),
      .fix_low         (fix_low),
      .link_use        (link_use),
      .acc_en          (acc_en),
      .s_link_sum      (s_link_sum),
      .s_link_carry    (s_link_carry),
      .s_link_sum_par  (s_link_sum_par),
      .s_link_carry_par(s_link_carry_par),
      .prod_sum        (prod_sum_reg),
      .prod_carry      (prod_carry_reg),
      .prod_par        (prod_par_reg),
      .hi_sum_in       (hi_sum_reg),
      .hi_carry_in     (hi_carry_reg),
      .hi_par_in       (hi_par_reg),
      .out_sum         (out_sum),
      .out_carry       (out_carry),
      .out_sum_par     (out_sum_par),
      .out_carry_par   (out_carry_par),
      .hi_sum          (hi_sum),
      .hi_carry        (hi_carry),
      .hi_sum_par      (hi_sum_par),
      .hi_carry_par    (hi_carry_par),
      .tree_err        (acc_tree_err),
      .delay_err       (delay_par_err)
  );

  // Product register parity over the whole word; the stage after it splits it
  wire [1:0] prod_par = {prod_carry_par, prod_sum_par};
  wire [1:0] hi_par = {hi_carry_par, hi_sum_par};

  // Quotient, multiplier and product registers
  //
  // A flush zeroes every data register with its parity. A fault can leave a register whose parity
  // disagrees with its data, and the next operation would otherwise check it and blame this PE.
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      a_reg              <= {WW{1'b0}};
      a_par_reg          <= 1'b0;
      q_reg              <= {WW{1'b0}};
      q_par_reg          <= 1'b0;
      ov_reg             <= 2'd0;
      prod_sum_reg       <= {PROD_W{1'b0}};
      prod_carry_reg     <= {PROD_W{1'b0}};
      prod_par_reg       <= 2'b00;
      hi_sum_reg         <= {HI_W{1'b0}};
      hi_carry_reg       <= {HI_W{1'b0}};
      hi_par_reg         <= 2'b00;
      link_sum_reg       <= {WW{1'b0}};
      link_carry_reg     <= {(WW + 1) {1'b0}};
      link_sum_par_reg   <= 1'b0;
      link_carry_par_reg <= 1'b0;
      fix_prev_reg       <= {WW{1'b0}};
      fix_prev_par_reg   <= 1'b0;
      op1_b_reg          <= {WW{1'b0}};
      op1_b_par_reg      <= 1'b0;
      op1_nt_reg         <= {WW{1'b0}};
      op1_nt_par_reg     <= 1'b0;
      op2_b_reg          <= {WW{1'b0}};
      op2_b_par_reg      <= 1'b0;
      op2_nt_reg         <= {WW{1'b0}};
      op2_nt_par_reg     <= 1'b0;
      op1_chain_reg      <= 1'b0;
      op2_chain_reg      <= 1'b0;
      emit_word_reg      <= {`LKB_CSW_W{1'b0}};
      emit_par_reg       <= 2'b00;
      qf_data_reg        <= {WW{1'b0}};
      qf_par_reg         <= 1'b0;
    end else begin
      if (normal_start || fix_start) begin
        a_reg     <= fix_start ? rs_q : start_a;
        a_par_reg <= fix_start ? ^rs_q : start_a_par;
      end else if (fix_resolve_qf0) begin
        a_reg     <= rs_q;
        a_par_reg <= ^rs_q;
      end

      if (fix_start) begin
        q_reg     <= {WW{1'b0}};
        q_par_reg <= 1'b0;
      end else if (normal_start || fix_resolve_t1 || fix_resolve_qf1) begin
        q_reg     <= rs_q;
        q_par_reg <= ^rs_q;
      end

      if (fix_start || fix_resolve_qf0) ov_reg <= rs_ov;

      if (normal_start || fix_start) begin
        prod_sum_reg   <= {PROD_W{1'b0}};
        prod_carry_reg <= {PROD_W{1'b0}};
        prod_par_reg   <= 2'b00;
      end else if (prod_on) begin
        prod_sum_reg   <= prod_sum;
        prod_carry_reg <= prod_carry;
        prod_par_reg   <= prod_par;
      end

      if (normal_start) begin
        hi_sum_reg   <= {{(HI_W - 2) {1'b0}}, rs_ov};
        hi_carry_reg <= {HI_W{1'b0}};
        hi_par_reg   <= {1'b0, ^rs_ov};
      end else if (fix_start || fix_clear_hi) begin
        hi_sum_reg   <= {HI_W{1'b0}};
        hi_carry_reg <= {HI_W{1'b0}};
        hi_par_reg   <= 2'b00;
      end else if (acc_en) begin
        hi_sum_reg   <= hi_sum;
        hi_carry_reg <= hi_carry;
        hi_par_reg   <= hi_par;
      end

      if (acc_en) begin
        link_sum_reg       <= out_sum;
        link_carry_reg     <= out_carry;
        link_sum_par_reg   <= out_sum_par;
        link_carry_par_reg <= out_carry_par;
      end

      fix_prev_reg     <= fix_word;
      fix_prev_par_reg <= fix_par;

      op1_b_reg        <= s_op_b;
      op1_b_par_reg    <= s_op_b_par;
      op1_nt_reg       <= s_op_nt;
      op1_nt_par_reg   <= s_op_nt_par;
      op2_b_reg        <= op1_b_reg;
      op2_b_par_reg    <= op1_b_par_reg;
      op2_nt_reg       <= op1_nt_reg;
      op2_nt_par_reg   <= op1_nt_par_reg;
      op1_chain_reg    <= s_op_chain;
      op2_chain_reg    <= op1_chain_reg;

      if (normal_start && emit_drop) begin
        emit_word_reg <= {{(WW + 1) {1'b0}}, rs_q};
        emit_par_reg  <= {1'b0, ^rs_q};
      end else begin
        emit_word_reg <= {out_carry, out_sum};
        emit_par_reg  <= {out_carry_par, out_sum_par};
      end

      if (fix_resolve_qf0 || fix_resolve_qf1) begin
        qf_data_reg <= rs_q;
        qf_par_reg  <= ^rs_q;
      end
    end
  end

  // Link and stream flags
  reg fix_out_reg;
  reg fix_end_reg;
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      link_valid_reg <= 1'b0;
      link_first_reg <= 1'b0;
      link_chk_reg   <= 1'b0;
      op1_valid_reg  <= 1'b0;
      op2_valid_reg  <= 1'b0;
      emit_valid_reg <= 1'b0;
      q_valid_reg    <= 1'b0;
      qf_valid_reg   <= 1'b0;
      fix_out_reg    <= 1'b0;
      fix_end_reg    <= 1'b0;
    end else begin
      link_valid_reg <= acc_on;
      link_first_reg <= acc_on && (acc_j == 8'd0);
      link_chk_reg   <= acc_en;
      op1_valid_reg  <= s_op_valid;
      op2_valid_reg  <= op1_valid_reg;
      emit_valid_reg <= (normal_start && emit_drop) || normal_emit || fix_emit;
      q_valid_reg    <= normal_start && (start_mode == MODE_MM);
      qf_valid_reg   <= fix_resolve_qf0 || fix_resolve_qf1;
      fix_out_reg    <= fix_emit;
      fix_end_reg    <= fix_last && !retired;
    end
  end

  // Control copy, with the word counts and valid flags
  wire ctl_dup_err;
  wire flag_err;
  lkb_mmpe_ctl_dup u_ctl_dup (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .retired     (retired),
      .normal_start(normal_start),
      .fix_start   (fix_start),
      .start_mode  (start_mode),
      .pass_words  (pass_words),
      .emit_words  (emit_words),
      .emit_drop   (emit_drop),
      .s_op_valid  (s_op_valid),
      .acc_on      (acc_on),
      .acc_j       (acc_j),
      .fix_on      (fix_on),
      .fix_f       (fix_f),
      .words       (words),
      .words_emit  (words_emit),
      .link_valid  (link_valid_reg),
      .link_first  (link_first_reg),
      .op1_valid   (op1_valid_reg),
      .op2_valid   (op2_valid_reg),
      .emit_valid  (emit_valid),
      .q_valid     (q_valid),
      .qf_valid    (qf_valid),
      .error       (ctl_dup_err),
      .flag_error  (flag_err)
  );

  // Per-pass residue checks
  reg  count_chk_reg;
  reg  chk_pending_reg;
  wire pass_mismatch;
  wire fix_mismatch;

  lkb_mmpe_res u_res (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .normal_start (normal_start),
      .fix_start    (fix_start),
      .in_sum       (s_link_sum),
      .in_carry     (s_link_carry),
      .out_sum      (link_sum_reg),
      .out_carry    (link_carry_reg),
      .a_word       (a_reg),
      .q_word       (q_reg),
      .fix_word     (fix_word),
      .res_b        (res_b),
      .res_nt       (res_nt),
      .prod_mode    (mode == MODE_PROD),
      .link_use     (link_use),
      .in_last      (in_last),
      .out_valid    (link_valid_reg),
      .out_first    (link_first_reg),
      .delta_stage1 (delta_stage1),
      .delta_stage2 (delta_stage2),
      .delta_stage3 (delta_stage3),
      .pass_check   (chk_pending_reg),
      .fix_t_take   (fix_t_take),
      .fix_clear_hi (fix_clear_hi),
      .fix_n_take   (fix_n_take),
      .fix_last     (fix_last),
      .fix_out_valid(fix_out_reg),
      .fix_check    (fix_end_reg),
      .pass_error   (pass_mismatch),
      .fix_error    (fix_mismatch)
  );

  // The next pass may start before this one is checked, so its iteration is kept
  reg [`LKB_ITER_W-1:0] chk_iter_reg;
  reg [`LKB_ITER_W-1:0] fix_iter_reg;
  always @(posedge clk) begin
    if (normal_last) chk_iter_reg <= iter;
    if (fix_last) fix_iter_reg <= iter;
  end

  // Output word count of each pass, checked when the last word is on the link
  reg [`LKB_LEN_W-1:0] out_count_reg;
  wire [`LKB_LEN_W-1:0] out_count_next = (link_valid_reg && link_first_reg) ? 8'd1 :
      link_valid_reg ? out_count_reg + 8'd1 : out_count_reg;
  wire count_err = count_chk_reg && (out_count_next != words);
  wire link_start_err = (normal_start || fix_start) && !(s_link_valid && s_link_first);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      chk_pending_reg <= 1'b0;
      count_chk_reg   <= 1'b0;
      out_count_reg   <= 8'd0;
    end else begin
      chk_pending_reg <= count_chk_reg;
      count_chk_reg   <= normal_last && !retired;
      out_count_reg   <= out_count_next;
    end
  end

  // Register parity
  wire link_par_err = link_chk_reg &&
      (((^link_sum_reg) ^ link_sum_par_reg) || ((^link_carry_reg) ^ link_carry_par_reg));
  wire acc_reg_par_err = acc_en && (
      ((^prod_sum_reg) ^ prod_par_reg[0]) ||
      ((^prod_carry_reg) ^ prod_par_reg[1]) ||
      ((^hi_sum_reg) ^ hi_par_reg[0]) ||
      ((^hi_carry_reg) ^ hi_par_reg[1]));
  wire mul_reg_par_err = prod_on && (((^a_reg) ^ a_par_reg) || ((^q_reg) ^ q_par_reg));
  wire op1_par_err = op1_valid_reg &&
      (((^op1_b_reg) ^ op1_b_par_reg) || ((^op1_nt_reg) ^ op1_nt_par_reg));
  wire op2_par_err = op2_valid_reg &&
      (((^op2_b_reg) ^ op2_b_par_reg) || ((^op2_nt_reg) ^ op2_nt_par_reg));
  wire emit_par_err = emit_valid_reg &&
      (((^emit_word_reg[WW-1:0]) ^ emit_par_reg[0]) || ((^emit_word_reg[`LKB_CSW_W-1:WW]) ^ emit_par_reg[1]));

  wire qf_par_err = qf_valid_reg && ((^qf_data_reg) ^ qf_par_reg);

  // Link word 0 feeds only the quotient adder, whose copy takes the same word, so its parity is
  // checked here as the pass starts. The alarm is held back a cycle, as the accumulate tree's is
  // for the later words, so that a word spoilt in a retired slot's bypass is named by the bypass.
  wire link0_par_err = any_start && s_link_valid && s_link_first &&
      (((^s_link_sum) ^ s_link_sum_par) || ((^s_link_carry) ^ s_link_carry_par));
  reg link0_err_reg;
  always @(posedge clk) begin
    if (!rst_n || flush) link0_err_reg <= 1'b0;
    else link0_err_reg <= link0_par_err;
  end

  wire own_reg_err = link_par_err || acc_reg_par_err || mul_reg_par_err || emit_par_err ||
      delay_par_err || qf_par_err || link0_err_reg || flag_err;
  wire op_err = op1_par_err || op2_par_err;
  wire reg_err_now = own_reg_err || op_err;

  // Operand words pass through for whichever chain loaded them, so their errors carry that chain
  wire op_chain_split = op1_par_err && op2_par_err && (op1_chain_reg != op2_chain_reg);
  wire op_err_chain = op2_par_err ? op2_chain_reg : op1_chain_reg;

  // Fix-bus word, checked at the PE's own input register
  //
  // A bad word makes every check of the rest of the fix pass fire, so it is reported on err_fix
  // alone and the array decides from its own bus check whether the bus or this register is at
  // fault. Operand words never come from the bus, so their checks stay on. The word in
  // fix_prev_reg is the one the product stage used a cycle earlier, which is also when the tree
  // flags below were taken.
  wire fix_bad = (fix_on || fix_end_reg) && ((^fix_prev_reg) ^ fix_prev_par_reg);
  reg fix_fault_reg;
  always @(posedge clk) begin
    if (!rst_n || flush || normal_start || fix_start) fix_fault_reg <= 1'b0;
    else if (fix_bad) fix_fault_reg <= 1'b1;
  end
  wire fix_quiet = fix_bad || fix_fault_reg;

  // Tree alarms, registered in the trees before they are combined
  wire csa_err = prod_tree_err || acc_tree_err;

  // Alarm word: a tree names the pass cycle it works in and a register names the cycle it was
  // loaded in. Cycle j is the one in which the product stage takes operand word j and the
  // accumulate stage forms output word j, so both checks of one T word name the same j.
  localparam XW = `LKB_WIDX_W + 2;
  localparam [XW-1:0] FIX_WORD_SKEW = 6;
  localparam [XW-1:0] ONE_BACK = 1;
  localparam [XW-1:0] TWO_BACK = 2;
  reg [`LKB_WIDX_W:0] pass_cyc_reg;
  reg [XW-1:0] tree_cyc_reg;
  reg [`LKB_ITER_W-1:0] tree_iter_reg;
  wire [XW-1:0] cyc_base = {1'b0, pass_cyc_reg} - (fix_on ? FIX_WORD_SKEW : {XW{1'b0}});
  wire [XW-1:0] cyc_back1 = cyc_base - ONE_BACK;
  wire [XW-1:0] cyc_back2 = cyc_base - TWO_BACK;
  wire reg_back1_err = link_par_err || acc_reg_par_err || emit_par_err || op1_par_err || fix_bad;
  wire [XW-1:0] word_pick = csa_err ? tree_cyc_reg :
      op2_par_err ? cyc_back2 : reg_back1_err ? cyc_back1 : cyc_base;
  wire [`LKB_WIDX_W-1:0] word_now = word_pick[XW-1] ? {`LKB_WIDX_W{1'b0}} :
      word_pick[XW-2] ? {`LKB_WIDX_W{1'b1}} : word_pick[`LKB_WIDX_W-1:0];

  always @(posedge clk) begin
    if (!rst_n || flush || normal_start || fix_start) pass_cyc_reg <= {(`LKB_WIDX_W + 1) {1'b0}};
    else if (!pass_cyc_reg[`LKB_WIDX_W]) pass_cyc_reg <= pass_cyc_reg + 1'b1;
    tree_cyc_reg  <= cyc_base;
    tree_iter_reg <= iter;
  end

  // Alarm record
  reg err_csa_reg;
  reg err_reg_reg;
  reg err_qadd_reg;
  reg err_pass_reg;
  reg err_ctl_reg;
  reg err_fix_reg;
  reg err_fix_in_reg;
  reg err_op_reg;
  reg err_op_chain_reg;
  reg [`LKB_WIDX_W-1:0] err_word_reg;
  reg [`LKB_ITER_W-1:0] err_iter_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      err_csa_reg  <= 1'b0;
      err_reg_reg  <= 1'b0;
      err_qadd_reg <= 1'b0;
      err_pass_reg <= 1'b0;
      err_ctl_reg  <= 1'b0;
      err_fix_reg  <= 1'b0;
      err_fix_in_reg <= 1'b0;
      err_op_reg   <= 1'b0;
      err_word_reg <= {`LKB_WIDX_W{1'b0}};
      err_iter_reg <= {`LKB_ITER_W{1'b0}};
    end else begin
      err_csa_reg  <= csa_err && !fix_quiet && !retired;
      err_reg_reg  <= ((own_reg_err && !fix_quiet) || op_err) && !retired;
      err_qadd_reg <= qadd_err && !retired;
      err_pass_reg <= (pass_mismatch || (fix_mismatch && !fix_quiet)) && !retired;
      err_ctl_reg  <= (count_err || link_start_err || ctl_dup_err) && !retired;
      err_fix_reg  <= fix_bad && !retired;
      err_fix_in_reg <= ((^fix_prev_reg) ^ fix_prev_par_reg) && !retired;
      err_op_reg   <= op_err && !(own_reg_err && !fix_quiet) && !op_chain_split && !retired;

      // The word and iteration follow the source that the array reports first
      if (csa_err) begin
        err_word_reg <= word_now;
        err_iter_reg <= tree_iter_reg;
      end else if (reg_err_now || fix_bad) begin
        err_word_reg <= any_start ? {`LKB_WIDX_W{1'b0}} : word_now;
        err_iter_reg <= any_start ? start_iter : iter;
      end else if (pass_mismatch) begin
        err_word_reg <= {`LKB_WIDX_W{1'b0}};
        err_iter_reg <= chk_iter_reg;
      end else if (fix_mismatch) begin
        err_word_reg <= {`LKB_WIDX_W{1'b0}};
        err_iter_reg <= fix_iter_reg;
      end else begin
        err_word_reg <= {`LKB_WIDX_W{1'b0}};
        err_iter_reg <= any_start ? start_iter : iter;
      end
    end
  end

  // Chain of the operand words behind err_op
  always @(posedge clk) begin
    if (!rst_n || flush) err_op_chain_reg <= 1'b0;
    else err_op_chain_reg <= op_err_chain;
  end

  // Own link and operand registers; the retirement bypass is built by the array
  assign m_link_valid = link_valid_reg;
  assign m_link_first = link_first_reg;
  assign m_link_sum = link_sum_reg;
  assign m_link_carry = link_carry_reg;
  assign m_link_sum_par = link_sum_par_reg;
  assign m_link_carry_par = link_carry_par_reg;
  assign m_op_valid = op2_valid_reg;
  assign m_op_b = op2_b_reg;
  assign m_op_b_par = op2_b_par_reg;
  assign m_op_nt = op2_nt_reg;
  assign m_op_nt_par = op2_nt_par_reg;
  assign m_op_chain = op2_chain_reg;

  assign emit_valid = emit_valid_reg && !retired;
  assign emit_word = emit_word_reg;
  assign emit_par = emit_par_reg;
  assign q_valid = q_valid_reg && !retired;
  assign q_data = q_reg;
  assign qf_valid = qf_valid_reg && !retired;
  assign qf_data = qf_data_reg;

  assign err_csa = err_csa_reg;
  assign err_reg = err_reg_reg;
  assign err_qadd = err_qadd_reg;
  assign err_pass = err_pass_reg;
  assign err_ctl = err_ctl_reg;
  assign err_fix = err_fix_reg;
  assign err_fix_in = err_fix_in_reg;
  assign err_op = err_op_reg;
  assign err_op_chain = err_op_chain_reg;
  assign err_word = err_word_reg;
  assign err_iter = err_iter_reg;
  assign busy = acc_on || fix_on || count_chk_reg || chk_pending_reg || fix_end_reg;

endmodule
