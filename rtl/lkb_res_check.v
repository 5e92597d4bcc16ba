// End-of-operation residue check of one chain

`include "lkb_defs.vh"

// The left side is recomputed every cycle from the latest operand residues
// through a pipeline in which every 16x16 multiply sits between registers. The
// operands of an array operation end long before its result's last row. A
// vector operation is checked against the prediction of lkb_res_vec, and every
// operation's write stream against the rows that lkb_opmem really encoded.
module lkb_res_check (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire                  start,
    input wire [`LKB_OPC_W-1:0] start_opc,

    input wire                  a_valid,
    input wire [`LKB_RES_W-1:0] a_res,
    input wire                  b_valid,
    input wire [`LKB_RES_W-1:0] b_res,
    input wire                  q_valid,
    input wire [`LKB_RES_W-1:0] q_res,
    input wire                  qf_valid,
    input wire [`LKB_RES_W-1:0] qf_res,
    input wire [`LKB_RES_W-1:0] tag_n,
    input wire [`LKB_RES_W-1:0] tag_np,
    input wire                  row_valid,
    input wire [`LKB_RES_W-1:0] row_res,
    input wire                  mem_valid,
    input wire [`LKB_RES_W-1:0] mem_res,
    input wire [`LKB_RES_W-1:0] vec_pred,

    input  wire                  check,
    output wire                  check_ok,
    output wire [           3:0] fail_reason,
    output wire [`LKB_RES_W-1:0] write_res
);

  // Reasons of a failed check
  localparam [3:0] WHY_PRODUCT = 4'd1;
  localparam [3:0] WHY_VECTOR = 4'd2;
  localparam [3:0] WHY_WRITE = 4'd3;

  localparam RW = `LKB_RES_W;

  reg  [`LKB_OPC_W-1:0] opc_reg;
  reg  [        RW-1:0] a_reg;
  reg  [        RW-1:0] b_reg;
  reg                   b_seen_reg;
  reg  [        RW-1:0] q_reg;
  reg  [        RW-1:0] qf_reg;
  reg  [        RW-1:0] w_reg;
  reg  [        RW-1:0] m_reg;
  wire [        RW-1:0] m_sum;
  wire [        RW-1:0] q_sum;
  wire [        RW-1:0] qf_sum;
  wire [        RW-1:0] w_sum;

  lkb_res_add u_add_q (
      .a  (q_reg),
      .b  (q_res),
      .sum(q_sum)
  );

  lkb_res_add u_add_qf (
      .a  (qf_reg),
      .b  (qf_res),
      .sum(qf_sum)
  );

  lkb_res_add u_add_w (
      .a  (w_reg),
      .b  (row_res),
      .sum(w_sum)
  );

  lkb_res_add u_add_m (
      .a  (m_reg),
      .b  (mem_res),
      .sum(m_sum)
  );

  // Operand residues of the running operation
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      opc_reg <= `LKB_OP_NOP;
      a_reg <= {RW{1'b0}};
      b_reg <= {RW{1'b0}};
      b_seen_reg <= 1'b0;
      q_reg <= {RW{1'b0}};
      qf_reg <= {RW{1'b0}};
      w_reg <= {RW{1'b0}};
      m_reg <= {RW{1'b0}};
    end else if (start) begin
      opc_reg <= start_opc;
      a_reg <= {RW{1'b0}};
      b_reg <= {RW{1'b0}};
      b_seen_reg <= 1'b0;
      q_reg <= {RW{1'b0}};
      qf_reg <= {RW{1'b0}};
      w_reg <= {RW{1'b0}};
      m_reg <= {RW{1'b0}};
    end else begin
      if (a_valid) a_reg <= a_res;
      if (b_valid && !b_seen_reg) begin
        b_reg <= b_res;
        b_seen_reg <= 1'b1;
      end
      if (q_valid) q_reg <= q_sum;
      if (qf_valid) qf_reg <= qf_sum;
      if (row_valid) w_reg <= w_sum;
      if (mem_valid) m_reg <= m_sum;
    end
  end

  // The left side follows its inputs seven cycles later. A check taken before
  // it has settled fails rather than passing on stale residues.
  localparam [2:0] SETTLE_CYCLES = 3'd6;

  reg  [2:0] settle_reg;
  wire       input_change = start || a_valid || (b_valid && !b_seen_reg) || q_valid || qf_valid;

  always @(posedge clk) begin
    if (!rst_n || flush) settle_reg <= 3'd0;
    else if (input_change) settle_reg <= SETTLE_CYCLES;
    else if (settle_reg != 3'd0) settle_reg <= settle_reg - 1'b1;
  end

  // Left side: |A||B| + (|Q||N'| + |qf|)|N|, one multiply or one modular add
  // per stage
  reg  [2*RW-1:0] prod_ab_reg;
  reg  [2*RW-1:0] prod_qn_reg;
  reg  [  RW-1:0] ab1_reg;
  reg  [  RW-1:0] qn1_reg;
  reg  [  RW-1:0] qf2_reg;
  reg  [  RW-1:0] ab2_reg;
  reg  [  RW-1:0] qn2_reg;
  reg  [  RW-1:0] ab3_reg;
  reg  [2*RW-1:0] prod_n_reg;
  reg  [  RW-1:0] ab4_reg;
  reg  [  RW-1:0] n4_reg;
  reg  [  RW-1:0] lhs_reg;
  wire [  RW-1:0] fold_ab;
  wire [  RW-1:0] fold_qn;
  wire [  RW-1:0] fold_n;
  wire [  RW-1:0] qn_plus_qf;
  wire [  RW-1:0] lhs_mm;
  wire [  RW-1:0] lhs_nt;

  lkb_res_add u_fold_ab (
      .a  (prod_ab_reg[2*RW-1:RW]),
      .b  (prod_ab_reg[RW-1:0]),
      .sum(fold_ab)
  );

  lkb_res_add u_fold_qn (
      .a  (prod_qn_reg[2*RW-1:RW]),
      .b  (prod_qn_reg[RW-1:0]),
      .sum(fold_qn)
  );

  lkb_res_add u_add_qf_term (
      .a  (qn1_reg),
      .b  (qf2_reg),
      .sum(qn_plus_qf)
  );

  lkb_res_add u_fold_n (
      .a  (prod_n_reg[2*RW-1:RW]),
      .b  (prod_n_reg[RW-1:0]),
      .sum(fold_n)
  );

  lkb_res_add u_add_mm (
      .a  (ab4_reg),
      .b  (n4_reg),
      .sum(lhs_mm)
  );

  lkb_res_add u_add_nt (
      .a  (ab4_reg),
      .b  ({{(RW - 1) {1'b0}}, 1'b1}),
      .sum(lhs_nt)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      prod_ab_reg <= {2 * RW{1'b0}};
      prod_qn_reg <= {2 * RW{1'b0}};
      ab1_reg <= {RW{1'b0}};
      qn1_reg <= {RW{1'b0}};
      qf2_reg <= {RW{1'b0}};
      ab2_reg <= {RW{1'b0}};
      qn2_reg <= {RW{1'b0}};
      ab3_reg <= {RW{1'b0}};
      prod_n_reg <= {2 * RW{1'b0}};
      ab4_reg <= {RW{1'b0}};
      n4_reg <= {RW{1'b0}};
      lhs_reg <= {RW{1'b0}};
    end else begin
      prod_ab_reg <= a_reg * b_reg;
      prod_qn_reg <= q_reg * tag_np;
      ab1_reg <= fold_ab;
      qn1_reg <= fold_qn;
      qf2_reg <= qf_reg;
      ab2_reg <= ab1_reg;
      qn2_reg <= qn_plus_qf;
      ab3_reg <= ab2_reg;
      prod_n_reg <= qn2_reg * tag_n;
      ab4_reg <= ab3_reg;
      n4_reg <= fold_n;
      case (opc_reg)
        `LKB_OP_MM: lhs_reg <= lhs_mm;
        `LKB_OP_PRODNT: lhs_reg <= lhs_nt;
        default: lhs_reg <= ab4_reg;
      endcase
    end
  end

  // The last row may still be on its way into w_reg and m_reg when the check is
  // taken
  wire [RW-1:0] w_final = row_valid ? w_sum : w_reg;
  wire [RW-1:0] w_canon = (w_final == {RW{1'b1}}) ? {RW{1'b0}} : w_final;
  wire [RW-1:0] m_final = mem_valid ? m_sum : m_reg;
  wire [RW-1:0] m_canon = (m_final == {RW{1'b1}}) ? {RW{1'b0}} : m_final;
  wire [RW-1:0] lhs_canon = (lhs_reg == {RW{1'b1}}) ? {RW{1'b0}} : lhs_reg;
  wire [RW-1:0] pred_canon = (vec_pred == {RW{1'b1}}) ? {RW{1'b0}} : vec_pred;
  wire          array_op;
  reg           vector_op;
  wire          product_fail;
  wire          vector_fail;
  wire          write_fail;

  assign array_op = (opc_reg == `LKB_OP_MM) || (opc_reg == `LKB_OP_PROD) ||
                    (opc_reg == `LKB_OP_PRODNT);

  // CMP writes nothing and NINV is checked through the PRODNT that follows it
  always @(*) begin
    case (opc_reg)
      `LKB_OP_ADD, `LKB_OP_SUB, `LKB_OP_DBL, `LKB_OP_CANON, `LKB_OP_COPY, `LKB_OP_CLEAR,
      `LKB_OP_MSUB, `LKB_OP_NORM, `LKB_OP_POW2:
      vector_op = 1'b1;
      default: vector_op = 1'b0;
    endcase
  end

  assign product_fail = array_op && ((settle_reg != 3'd0) || (w_canon != lhs_canon));
  assign vector_fail = vector_op && (w_canon != pred_canon);
  assign write_fail = (m_canon != w_canon);
  assign check_ok = !check || !(product_fail || vector_fail || write_fail);
  assign fail_reason = product_fail ? WHY_PRODUCT : vector_fail ? WHY_VECTOR : WHY_WRITE;
  assign write_res = w_canon;

endmodule
