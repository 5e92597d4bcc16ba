// Retirement bypass of one PE slot
//
// A retired PE may hold a permanent fault in its own registers, so its slot forwards the link and
// operand words through these registers instead. Both lanes are delayed by two stages, one start
// spacing, so to the ring a retired slot looks like a PE that starts no pass. The words keep their
// parity, which is checked at the output stage. The registers hold zero while the slot is active.

`include "lkb_defs.vh"

module lkb_mmbypass (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire retired,

    // Upstream link and operand words
    input wire                   s_link_valid,
    input wire                   s_link_first,
    input wire [`LKB_WORD_W-1:0] s_link_sum,
    input wire [  `LKB_WORD_W:0] s_link_carry,
    input wire                   s_link_sum_par,
    input wire                   s_link_carry_par,
    input wire                   s_op_valid,
    input wire [`LKB_WORD_W-1:0] s_op_b,
    input wire                   s_op_b_par,
    input wire [`LKB_WORD_W-1:0] s_op_nt,
    input wire                   s_op_nt_par,
    input wire                   s_op_chain,

    // Downstream link and operand words
    output wire                   m_link_valid,
    output wire                   m_link_first,
    output wire [`LKB_WORD_W-1:0] m_link_sum,
    output wire [  `LKB_WORD_W:0] m_link_carry,
    output wire                   m_link_sum_par,
    output wire                   m_link_carry_par,
    output wire                   m_op_valid,
    output wire [`LKB_WORD_W-1:0] m_op_b,
    output wire                   m_op_b_par,
    output wire [`LKB_WORD_W-1:0] m_op_nt,
    output wire                   m_op_nt_par,
    output wire                   m_op_chain,

    // Parity failures at the output stage
    output wire err_link,
    output wire err_op,
    output wire err_op_chain
);

  localparam WW = `LKB_WORD_W;
  localparam LINK_W = 2 + WW + WW + 1 + 2;
  localparam OP_W = 1 + 1 + WW + 1 + WW + 1;

  reg [LINK_W-1:0] link1_reg;
  reg [LINK_W-1:0] link2_reg;
  reg [OP_W-1:0] op1_reg;
  reg [OP_W-1:0] op2_reg;
  reg err_link_reg;
  reg err_op_reg;
  reg err_op_chain_reg;

  wire [LINK_W-1:0] link_in = {
    s_link_valid, s_link_first, s_link_carry_par, s_link_sum_par, s_link_carry, s_link_sum
  };
  wire [OP_W-1:0] op_in = {s_op_chain, s_op_valid, s_op_nt_par, s_op_nt, s_op_b_par, s_op_b};

  // Output stage fields
  wire link_valid = link2_reg[LINK_W-1];
  wire [WW-1:0] link_sum = link2_reg[WW-1:0];
  wire [WW:0] link_carry = link2_reg[2*WW:WW];
  wire link_sum_par = link2_reg[2*WW+1];
  wire link_carry_par = link2_reg[2*WW+2];
  wire op_chain = op2_reg[OP_W-1];
  wire op_valid = op2_reg[OP_W-2];
  wire [WW-1:0] op_b = op2_reg[WW-1:0];
  wire op_b_par = op2_reg[WW];
  wire [WW-1:0] op_nt = op2_reg[2*WW:WW+1];
  wire op_nt_par = op2_reg[2*WW+1];

  // Two stages per lane
  always @(posedge clk) begin
    if (!rst_n || flush || !retired) begin
      link1_reg <= {LINK_W{1'b0}};
      link2_reg <= {LINK_W{1'b0}};
      op1_reg   <= {OP_W{1'b0}};
      op2_reg   <= {OP_W{1'b0}};
    end else begin
      link1_reg <= link_in;
      link2_reg <= link1_reg;
      op1_reg   <= op_in;
      op2_reg   <= op1_reg;
    end
  end

  // Parity of the words leaving the slot
  wire link_bad = link_valid && (((^link_sum) ^ link_sum_par) || ((^link_carry) ^ link_carry_par));
  wire op_bad = op_valid && (((^op_b) ^ op_b_par) || ((^op_nt) ^ op_nt_par));

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      err_link_reg     <= 1'b0;
      err_op_reg       <= 1'b0;
      err_op_chain_reg <= 1'b0;
    end else begin
      err_link_reg     <= retired && link_bad;
      err_op_reg       <= retired && op_bad;
      err_op_chain_reg <= op_chain;
    end
  end

  assign m_link_valid = link_valid;
  assign m_link_first = link2_reg[LINK_W-2];
  assign m_link_sum = link_sum;
  assign m_link_carry = link_carry;
  assign m_link_sum_par = link_sum_par;
  assign m_link_carry_par = link_carry_par;
  assign m_op_valid = op_valid;
  assign m_op_b = op_b;
  assign m_op_b_par = op_b_par;
  assign m_op_nt = op_nt;
  assign m_op_nt_par = op_nt_par;
  assign m_op_chain = op_chain;
  assign err_link = err_link_reg;
  assign err_op = err_op_reg;
  assign err_op_chain = err_op_chain_reg;

endmodule
