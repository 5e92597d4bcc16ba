// Proof harness of the per-pass residue checks of a PE, one stage at a time

`include "lkb_defs.vh"

module lkb_pe_res_fv (
    input logic                   clk,
    input logic                   flush,
    input logic                   normal_start,
    input logic                   fix_start,
    input logic [`LKB_WORD_W-1:0] in_sum,
    input logic [  `LKB_WORD_W:0] in_carry,
    input logic [`LKB_WORD_W-1:0] out_sum,
    input logic [  `LKB_WORD_W:0] out_carry,
    input logic [`LKB_WORD_W-1:0] a_word,
    input logic [`LKB_WORD_W-1:0] q_word,
    input logic [`LKB_WORD_W-1:0] fix_word,
    input logic [ `LKB_RES_W-1:0] res_b,
    input logic [ `LKB_RES_W-1:0] res_nt,
    input logic                   prod_mode,
    input logic                   link_use,
    input logic                   in_last,
    input logic                   out_valid,
    input logic                   out_first,
    input logic                   delta_stage1,
    input logic                   delta_stage2,
    input logic                   delta_stage3,
    input logic                   pass_check,
    input logic                   fix_t_take,
    input logic                   fix_clear_hi,
    input logic                   fix_n_take,
    input logic                   fix_last,
    input logic                   fix_out_valid,
    input logic                   fix_check,
    input logic [           35:0] probe,
    input logic [           47:0] layer_probe
);

  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;

  lkb_mmpe_res u_res (
      .clk          (clk),
      .rst_n        (!init_reg),
      .flush        (flush),
      .normal_start (normal_start),
      .fix_start    (fix_start),
      .in_sum       (in_sum),
      .in_carry     (in_carry),
      .out_sum      (out_sum),
      .out_carry    (out_carry),
      .a_word       (a_word),
      .q_word       (q_word),
      .fix_word     (fix_word),
      .res_b        (res_b),
      .res_nt       (res_nt),
      .prod_mode    (prod_mode),
      .link_use     (link_use),
      .in_last      (in_last),
      .out_valid    (out_valid),
      .out_first    (out_first),
      .delta_stage1 (delta_stage1),
      .delta_stage2 (delta_stage2),
      .delta_stage3 (delta_stage3),
      .pass_check   (pass_check),
      .fix_t_take   (fix_t_take),
      .fix_clear_hi (fix_clear_hi),
      .fix_n_take   (fix_n_take),
      .fix_last     (fix_last),
      .fix_out_valid(fix_out_valid),
      .fix_check    (fix_check),
      .pass_error   (),
      .fix_error    ()
  );

endmodule

// One-step properties of lkb_mmpe_res, bound into it. Every register is compared with
// plain arithmetic modulo 2^16-1 on the values it was formed from a cycle earlier.
module lkb_pe_res_props (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] in_sum,
    input logic [32:0] in_carry,
    input logic [31:0] out_sum,
    input logic [32:0] out_carry,
    input logic [31:0] a_word,
    input logic [31:0] q_word,
    input logic [31:0] fix_word,
    input logic [15:0] res_b,
    input logic [15:0] res_nt_eff,
    input logic        in_first,
    input logic        in_use,
    input logic        in_last_late,
    input logic        out_valid,
    input logic        out_first,
    input logic        delta_stage1,
    input logic        delta_stage2,
    input logic        delta_stage3,
    input logic        fix_start,
    input logic        fix_clear_hi,
    input logic        fix_n_take,
    input logic        fix_last,
    input logic        fix_out_valid,
    input logic        pass_check,
    input logic        fix_check,
    input logic [31:0] in_res,
    input logic [31:0] in_acc,
    input logic [31:0] in_snap,
    input logic [31:0] out_acc,
    input logic [15:0] q_res,
    input logic [15:0] a_res,
    input logic [31:0] mul_q,
    input logic [31:0] mul_a,
    input logic [15:0] neg_q,
    input logic [15:0] delta,
    input logic [31:0] pass_total,
    input logic [15:0] n_acc,
    input logic [15:0] qf_res,
    input logic [31:0] fix_mul,
    input logic [31:0] fix_acc,
    input logic [15:0] fix_word_res,
    input logic [31:0] fix_out_total,
    input logic [31:0] fix_total,
    input logic        pass_error,
    input logic        fix_error,
    input logic [35:0] probe,
    input logic [47:0] layer_probe
);

`ifdef FV_SEL
  localparam int Sel = `FV_SEL;
`else
  localparam int Sel = 0;
`endif

  localparam logic [35:0] M = 36'd65535;

  // Reduction modulo 2^16-1 by folding 16-bit digits, canonical in 0 to 2^16-2. Task
  // pe_res_reduce proves it equal to the remainder.
  function automatic logic [35:0] md(input logic [35:0] x);
    logic [17:0] f1;
    logic [16:0] f2;
    logic [15:0] f3;
    f1 = {2'd0, x[15:0]} + {2'd0, x[31:16]} + {14'd0, x[35:32]};
    f2 = {1'b0, f1[15:0]} + {15'd0, f1[17:16]};
    f3 = f2[15:0] + {15'd0, f2[16]};
    md = (f3 == 16'hffff) ? 36'd0 : {20'd0, f3};
  endfunction

  // Value of a carry-save residue pair and of a word
  function automatic logic [35:0] pv(input logic [31:0] p);
    pv = md({20'd0, p[15:0]} + {20'd0, p[31:16]});
  endfunction

  function automatic logic [35:0] wv(input logic [31:0] s, input logic [32:0] c);
    wv = md({4'd0, s} + {3'd0, c});
  endfunction

  function automatic logic [35:0] neg(input logic [35:0] x);
    neg = md(M - md(x));
  endfunction

  // The carry-save steps of lkb_mmpe_res, written out again so that a register can be
  // matched with the layers that formed it
  function automatic logic [31:0] layer(input logic [15:0] x, input logic [15:0] y,
                                        input logic [15:0] z);
    logic [15:0] majority;
    majority = (x & y) | (x & z) | (y & z);
    layer = {majority[14:0], majority[15], x ^ y ^ z};
  endfunction

  function automatic logic [31:0] word_into(input logic [31:0] pair, input logic [31:0] s,
                                            input logic [32:0] c);
    logic [31:0] l1;
    logic [31:0] l2;
    logic [31:0] l3;
    logic [31:0] l4;
    l1 = layer(pair[15:0], pair[31:16], s[15:0]);
    l2 = layer(l1[15:0], l1[31:16], s[31:16]);
    l3 = layer(l2[15:0], l2[31:16], c[15:0]);
    l4 = layer(l3[15:0], l3[31:16], c[31:16]);
    word_into = layer(l4[15:0], l4[31:16], {15'd0, c[32]});
  endfunction

  function automatic logic [31:0] pair_sub(input logic [31:0] pair, input logic [15:0] y);
    pair_sub = layer(pair[15:0], pair[31:16], ~y);
  endfunction

  // Everything a cycle ago
  logic        past_ok;
  logic [31:0] p_in_sum;
  logic [32:0] p_in_carry;
  logic [31:0] p_out_sum;
  logic [32:0] p_out_carry;
  logic [31:0] p_a_word;
  logic [31:0] p_q_word;
  logic [31:0] p_fix_word;
  logic        p_in_first;
  logic        p_in_use;
  logic        p_in_last_late;
  logic        p_out_valid;
  logic        p_out_first;
  logic        p_stage1;
  logic        p_stage2;
  logic        p_stage3;
  logic        p_fix_start;
  logic        p_fix_clear_hi;
  logic        p_fix_n_take;
  logic        p_fix_last;
  logic        p_fix_out_valid;
  logic [31:0] p_in_res;
  logic [31:0] p_in_acc;
  logic [31:0] p_out_acc;
  logic [15:0] p_q_res;
  logic [31:0] p_mul_q;
  logic [31:0] p_mul_a;
  logic [15:0] p_neg_q;
  logic [15:0] p_n_acc;
  logic [31:0] p_fix_acc;

  always_ff @(posedge clk) begin
    past_ok         <= rst_n;
    p_in_sum        <= in_sum;
    p_in_carry      <= in_carry;
    p_out_sum       <= out_sum;
    p_out_carry     <= out_carry;
    p_a_word        <= a_word;
    p_q_word        <= q_word;
    p_fix_word      <= fix_word;
    p_in_first      <= in_first;
    p_in_use        <= in_use;
    p_in_last_late  <= in_last_late;
    p_out_valid     <= out_valid;
    p_out_first     <= out_first;
    p_stage1        <= delta_stage1;
    p_stage2        <= delta_stage2;
    p_stage3        <= delta_stage3;
    p_fix_start     <= fix_start;
    p_fix_clear_hi  <= fix_clear_hi;
    p_fix_n_take    <= fix_n_take;
    p_fix_last      <= fix_last;
    p_fix_out_valid <= fix_out_valid;
    p_in_res        <= in_res;
    p_in_acc        <= in_acc;
    p_out_acc       <= out_acc;
    p_q_res         <= q_res;
    p_mul_q         <= mul_q;
    p_mul_a         <= mul_a;
    p_neg_q         <= neg_q;
    p_n_acc         <= n_acc;
    p_fix_acc       <= fix_acc;
  end

  // Input and output word sums. The output sum is stated by its shape, five layers over
  // the previous sum and the link word, because the direct statement did not finish.
  wire in_word_ok = pv(in_res) == wv(p_in_sum, p_in_carry);
  wire in_sum_ok = (!p_in_first || (in_acc == p_in_res)) && (p_in_first || !p_in_use || (pv(
      in_acc
  ) == md(
      pv(p_in_acc) + pv(p_in_res)
  ))) && (!p_in_last_late || (pv(
      in_snap
  ) == md(
      pv(p_in_acc) + pv(p_in_res)
  )));
  wire out_shape = !p_out_valid || (out_acc == word_into(
      (p_out_first ? 32'd0 : p_out_acc), p_out_sum, p_out_carry
  ));

  // Expected change: word residues, folded products and the negated quotient
  wire delta_ok = (!p_stage1 || ((md(
      {20'd0, q_res}
  ) == wv(
      p_q_word, 33'd0
  )) && (md(
      {20'd0, a_res}
  ) == wv(
      p_a_word, 33'd0
  )))) && (!p_stage2 || (md(
      {20'd0, neg_q}
  ) == neg(
      {20'd0, p_q_res}
  ))) && (!p_stage3 || (md(
      {20'd0, delta}
  ) == md(
      md({4'd0, p_mul_q}) + md({4'd0, p_mul_a}) + {20'd0, p_neg_q}
  )));

  // The pass check subtracts both halves of the input snapshot and the change, and tests
  // the pair for zero
  wire pass_ok = (pv(
      pass_total
  ) == md(
      pv(out_acc) + neg(pv(in_snap)) + neg({20'd0, delta})
  )) && (pass_error == (pass_check && (pv(
      pass_total
  ) != 36'd0)));

  // Fix pass: the N and q_f residues, the sum of T' with its last word, the subtraction
  // of the expected value and the zero test. The sums are stated by their shapes.
  wire fix_n_ok = (md(
      {20'd0, fix_word_res}
  ) == wv(
      fix_word, 33'd0
  )) && (!p_fix_clear_hi || ((md(
      {20'd0, n_acc}
  ) == wv(
      p_fix_word, 33'd0
  )) && (md(
      {20'd0, qf_res}
  ) == md(
      wv(p_a_word, 33'd0) + wv(p_q_word, 33'd0)
  )))) && (p_fix_clear_hi || !p_fix_n_take || (md(
      {20'd0, n_acc}
  ) == md(
      {20'd0, p_n_acc} + wv(p_fix_word, 33'd0)
  )));
  wire fix_acc_shape = (!p_fix_start || (fix_acc == 32'd0)) && (p_fix_start ||
      !p_fix_out_valid || (fix_acc == word_into(
      p_fix_acc, p_out_sum, p_out_carry
  )));
  wire fix_last_shape = fix_out_total == word_into(fix_acc, out_sum, out_carry);
  wire fix_total_shape = fix_total == pair_sub(
      pair_sub(
          pair_sub(pair_sub(fix_out_total, fix_mul[15:0]), fix_mul[31:16]), in_acc[15:0]
      ),
      in_acc[31:16]
  );
  wire fix_flag_ok = fix_error == (fix_check && (pv(fix_total) != 36'd0));

  // One layer keeps the residue of its three inputs
  wire layer_ok = pv(
      layer(layer_probe[15:0], layer_probe[31:16], layer_probe[47:32])
  ) == md(
      {20'd0, layer_probe[15:0]} + {20'd0, layer_probe[31:16]} + {20'd0, layer_probe[47:32]}
  );

  always_comb begin
    if (rst_n && past_ok) begin
      if (Sel == 0 || Sel == 1) f_pe_res_in : assert (in_word_ok);
      if (Sel == 0 || Sel == 2) f_pe_res_in_sum : assert (in_sum_ok);
      if (Sel == 0 || Sel == 3) f_pe_res_out_shape : assert (out_shape);
      if (Sel == 0 || Sel == 4) f_pe_res_delta : assert (delta_ok);
      if (Sel == 0 || Sel == 5) f_pe_res_pass : assert (pass_ok);
      if (Sel == 0 || Sel == 6) f_pe_res_fix_n : assert (fix_n_ok);
      if (Sel == 0 || Sel == 7) f_pe_res_fix_acc_shape : assert (fix_acc_shape);
      if (Sel == 0 || Sel == 8) f_pe_res_fix_last_shape : assert (fix_last_shape);
      if (Sel == 0 || Sel == 9) f_pe_res_fix_total_shape : assert (fix_total_shape);
      if (Sel == 0 || Sel == 10) f_pe_res_fix_flag : assert (fix_flag_ok);
      if (Sel == 0 || Sel == 11) f_pe_res_layer : assert (layer_ok);
      if (Sel == 0 || Sel == 12) f_pe_res_reduce : assert (md(probe) == (probe % M));
    end
  end

endmodule

bind lkb_mmpe_res lkb_pe_res_props u_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_sum       (in_sum),
    .in_carry     (in_carry),
    .out_sum      (out_sum),
    .out_carry    (out_carry),
    .a_word       (a_word),
    .q_word       (q_word),
    .fix_word     (fix_word),
    .res_b        (res_b),
    .res_nt_eff   (res_nt_eff),
    .in_first     (in_first_reg),
    .in_use       (in_use_reg),
    .in_last_late (in_last_late_reg),
    .out_valid    (out_valid),
    .out_first    (out_first),
    .delta_stage1 (delta_stage1),
    .delta_stage2 (delta_stage2),
    .delta_stage3 (delta_stage3),
    .fix_start    (fix_start),
    .fix_clear_hi (fix_clear_hi),
    .fix_n_take   (fix_n_take),
    .fix_last     (fix_last),
    .fix_out_valid(fix_out_valid),
    .pass_check   (pass_check),
    .fix_check    (fix_check),
    .in_res       (in_res_reg),
    .in_acc       (in_acc_reg),
    .in_snap      (in_snap_reg),
    .out_acc      (out_acc_reg),
    .q_res        (q_res_reg),
    .a_res        (a_res_reg),
    .mul_q        (mul_q_reg),
    .mul_a        (mul_a_reg),
    .neg_q        (neg_q_reg),
    .delta        (delta_reg),
    .pass_total   (pass_total),
    .n_acc        (n_acc_reg),
    .qf_res       (qf_res_reg),
    .fix_mul      (fix_mul_reg),
    .fix_acc      (fix_acc_reg),
    .fix_word_res (fix_word_res),
    .fix_out_total(fix_out_total),
    .fix_total    (fix_total),
    .pass_error   (pass_error),
    .fix_error    (fix_error),
    .probe        (lkb_pe_res_fv.probe),
    .layer_probe  (lkb_pe_res_fv.layer_probe)
);
