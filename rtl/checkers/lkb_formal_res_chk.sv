// Residue arithmetic of lkb_resid against plain arithmetic modulo 2^16-1, the simulation side of
// the proofs in dv/formal

`include "lkb_defs.vh"

module lkb_formal_res_add_chk (
    input wire [15:0] a,
    input wire [15:0] b,
    input wire [15:0] sum
);

  always_comb begin
    a_res_add : assert ((32'(sum) % 32'd65535) == ((32'(a) + 32'(b)) % 32'd65535));
  end

endmodule

bind lkb_res_add lkb_formal_res_add_chk u_formal_res_add_chk (
    .a  (a),
    .b  (b),
    .sum(sum)
);

module lkb_formal_res_check_chk (
    input wire        clk,
    input wire        rst_n,
    input wire [ 3:0] opc,
    input wire [ 2:0] settle,
    input wire [15:0] a,
    input wire [15:0] b,
    input wire [15:0] q,
    input wire [15:0] qf,
    input wire [15:0] tag_n,
    input wire [15:0] tag_np,
    input wire [15:0] lhs,
    input wire [15:0] w_final,
    input wire        check,
    input wire        array_op,
    input wire        product_fail
);

  localparam logic [31:0] M = 32'd65535;

  function automatic logic [31:0] md(input logic [31:0] x);
    md = x % M;
  endfunction

  wire  [31:0] ab = md(32'(a) * 32'(b));
  wire  [31:0] lhs_mm = md(ab + md(md(md(32'(q) * 32'(tag_np)) + 32'(qf)) * 32'(tag_n)));

  // The tags are read from the context while the operation runs, so the left side is
  // compared only where it has settled on the current tags
  logic [15:0] tag_n_reg                                                                 [0:7];
  logic [15:0] tag_np_reg                                                                [0:7];
  logic        tags_still;
  always_ff @(posedge clk) begin
    tag_n_reg[0]  <= tag_n;
    tag_np_reg[0] <= tag_np;
    for (int i = 1; i < 8; i++) begin
      tag_n_reg[i]  <= tag_n_reg[i-1];
      tag_np_reg[i] <= tag_np_reg[i-1];
    end
  end
  always_comb begin
    tags_still = 1'b1;
    for (int i = 0; i < 8; i++)
    if ((tag_n_reg[i] != tag_n) || (tag_np_reg[i] != tag_np)) tags_still = 1'b0;
  end

  wire settled = (settle == 3'd0) && tags_still;

  a_res_lhs_mm :
  assert property (@(posedge clk) disable iff (!rst_n) settled && (opc == `LKB_OP_MM) |-> md(
      32'(lhs)
  ) == lhs_mm);
  a_res_lhs_prod :
  assert property (@(posedge clk) disable iff (!rst_n) settled && (opc == `LKB_OP_PROD) |-> md(
      32'(lhs)
  ) == ab);
  a_res_decide :
  assert property (@(posedge clk) disable iff (!rst_n)
      check && array_op && (settle == 3'd0) |->
      product_fail == (md(
      32'(w_final)
  ) != md(
      32'(lhs)
  )));

endmodule

bind lkb_res_check lkb_formal_res_check_chk u_formal_res_check_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .opc         (opc_reg),
    .settle      (settle_reg),
    .a           (a_reg),
    .b           (b_reg),
    .q           (q_reg),
    .qf          (qf_reg),
    .tag_n       (tag_n),
    .tag_np      (tag_np),
    .lhs         (lhs_reg),
    .w_final     (w_final),
    .check       (check),
    .array_op    (array_op),
    .product_fail(product_fail)
);
