// Proof harnesses of the residue arithmetic: the end check of lkb_resid and the per-pass
// checks of the PE, every one against plain arithmetic modulo 2^16-1

`include "lkb_defs.vh"

// End check of one chain, inputs free
module lkb_res_check_fv (
    input logic                  clk,
    input logic                  flush,
    input logic                  start,
    input logic [`LKB_OPC_W-1:0] start_opc,
    input logic                  a_valid,
    input logic [`LKB_RES_W-1:0] a_res,
    input logic                  b_valid,
    input logic [`LKB_RES_W-1:0] b_res,
    input logic                  q_valid,
    input logic [`LKB_RES_W-1:0] q_res,
    input logic                  qf_valid,
    input logic [`LKB_RES_W-1:0] qf_res,
    input logic [`LKB_RES_W-1:0] tag_n,
    input logic [`LKB_RES_W-1:0] tag_np,
    input logic                  row_valid,
    input logic [`LKB_RES_W-1:0] row_res,
    input logic                  mem_valid,
    input logic [`LKB_RES_W-1:0] mem_res,
    input logic [`LKB_RES_W-1:0] vec_pred,
    input logic                  check
);

  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;

  // The modulus tags of the context hold still while an operation runs
  logic [`LKB_RES_W-1:0] tag_n_reg;
  logic [`LKB_RES_W-1:0] tag_np_reg;
  always_ff @(posedge clk) begin
    tag_n_reg  <= tag_n;
    tag_np_reg <= tag_np;
  end
  always_comb if (!init_reg) assume ((tag_n == tag_n_reg) && (tag_np == tag_np_reg));

  lkb_res_check u_check (
      .clk        (clk),
      .rst_n      (!init_reg),
      .flush      (flush),
      .start      (start),
      .start_opc  (start_opc),
      .a_valid    (a_valid),
      .a_res      (a_res),
      .b_valid    (b_valid),
      .b_res      (b_res),
      .q_valid    (q_valid),
      .q_res      (q_res),
      .qf_valid   (qf_valid),
      .qf_res     (qf_res),
      .tag_n      (tag_n),
      .tag_np     (tag_np),
      .row_valid  (row_valid),
      .row_res    (row_res),
      .mem_valid  (mem_valid),
      .mem_res    (mem_res),
      .vec_pred   (vec_pred),
      .check      (check),
      .check_ok   (),
      .fail_reason(),
      .write_res  ()
  );

endmodule

// Properties of lkb_res_check, bound into it
module lkb_res_check_props (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  flush,
    input logic                  start,
    input logic                  q_valid,
    input logic [`LKB_RES_W-1:0] q_res,
    input logic                  qf_valid,
    input logic [`LKB_RES_W-1:0] qf_res,
    input logic                  row_valid,
    input logic [`LKB_RES_W-1:0] row_res,
    input logic                  mem_valid,
    input logic [`LKB_RES_W-1:0] mem_res,
    input logic [`LKB_RES_W-1:0] tag_n,
    input logic [`LKB_RES_W-1:0] tag_np,
    input logic [`LKB_OPC_W-1:0] opc,
    input logic [           2:0] settle,
    input logic [`LKB_RES_W-1:0] a,
    input logic [`LKB_RES_W-1:0] b,
    input logic [`LKB_RES_W-1:0] q,
    input logic [`LKB_RES_W-1:0] qf,
    input logic [`LKB_RES_W-1:0] w,
    input logic [`LKB_RES_W-1:0] m,
    input logic [`LKB_RES_W-1:0] lhs,
    input logic [`LKB_RES_W-1:0] w_final,
    input logic                  check,
    input logic                  product_fail,
    input logic                  array_op
);

`ifdef FV_SEL
  localparam int Sel = `FV_SEL;
`else
  localparam int Sel = 0;
`endif

  localparam logic [31:0] M = 32'd65535;

  function automatic logic [31:0] md(input logic [31:0] x);
    md = x % M;
  endfunction

  // Running sums of the residue streams, in plain arithmetic
  logic [31:0] q_sum_reg;
  logic [31:0] qf_sum_reg;
  logic [31:0] w_sum_reg;
  logic [31:0] m_sum_reg;
  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      q_sum_reg  <= 32'd0;
      qf_sum_reg <= 32'd0;
      w_sum_reg  <= 32'd0;
      m_sum_reg  <= 32'd0;
    end else begin
      if (q_valid) q_sum_reg <= md(q_sum_reg + {16'd0, q_res});
      if (qf_valid) qf_sum_reg <= md(qf_sum_reg + {16'd0, qf_res});
      if (row_valid) w_sum_reg <= md(w_sum_reg + {16'd0, row_res});
      if (mem_valid) m_sum_reg <= md(m_sum_reg + {16'd0, mem_res});
    end
  end

  // The operands of the left side over the last six cycles, the depth of its pipeline
  logic [63:0] held_reg  [0:5];
  logic        held_same;
  always_ff @(posedge clk) begin
    held_reg[0] <= {a, b, q, qf};
    for (int i = 1; i < 6; i++) held_reg[i] <= held_reg[i-1];
  end
  always_comb begin
    held_same = 1'b1;
    for (int i = 0; i < 6; i++) if (held_reg[i] != {a, b, q, qf}) held_same = 1'b0;
  end

  wire settled = (settle == 3'd0);

  always_comb begin
    if (rst_n) begin
      if (Sel == 0 || Sel == 1)
        f_res_sums :
        assert ((md(
            {16'd0, q}
        ) == q_sum_reg) && (md(
            {16'd0, qf}
        ) == qf_sum_reg) && (md(
            {16'd0, w}
        ) == w_sum_reg) && (md(
            {16'd0, m}
        ) == m_sum_reg));
      if (Sel == 0 || Sel == 2) f_res_settle : assert (!(settled && array_op) || held_same);
      if (Sel == 0 || Sel == 3)
        f_res_decide :
        assert (!(check && array_op && settled) || (product_fail == (md(
            {16'd0, w_final}
        ) != md(
            {16'd0, lhs}
        ))));
    end
  end

endmodule

bind lkb_res_check lkb_res_check_props u_props (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .start       (start),
    .q_valid     (q_valid),
    .q_res       (q_res),
    .qf_valid    (qf_valid),
    .qf_res      (qf_res),
    .row_valid   (row_valid),
    .row_res     (row_res),
    .mem_valid   (mem_valid),
    .mem_res     (mem_res),
    .tag_n       (tag_n),
    .tag_np      (tag_np),
    .opc         (opc_reg),
    .settle      (settle_reg),
    .a           (a_reg),
    .b           (b_reg),
    .q           (q_reg),
    .qf          (qf_reg),
    .w           (w_reg),
    .m           (m_reg),
    .lhs         (lhs_reg),
    .w_final     (w_final),
    .check       (check),
    .product_fail(product_fail),
    .array_op    (array_op)
);
