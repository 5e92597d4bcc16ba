// Commit margin behind the compare of lkb_fadd's writes

`include "lkb_defs.vh"

module lkb_fadd_commit_chk (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   main_wr_req,
    input logic [`LKB_SIDE_W-1:0] main_wr_side,
    input logic                   check_wr_req,
    input logic [`LKB_SIDE_W-1:0] check_wr_side,
    input logic                   op_commit,
    input logic                   commit_chain
);

  // The fault manager takes an alarm one cycle after the compare that raised
  // it and decides a commit one cycle after op_end, so the compare of a write
  // must come at least two cycles before the commit of its operation.
  localparam int COMMIT_MARGIN = 2;
  localparam int SINCE_MAX = 1000;

  logic [1:0] core_write;
  int         since_write[2];

  // Cycles since either copy last wrote a word of each chain
  always_comb begin
    core_write = 2'b00;
    if (main_wr_req) core_write[main_wr_side[`LKB_SIDE_CHAIN]] = 1'b1;
    if (check_wr_req) core_write[check_wr_side[`LKB_SIDE_CHAIN]] = 1'b1;
  end

  always_ff @(posedge clk) begin
    for (int chain = 0; chain < 2; chain++) begin
      if (!rst_n) since_write[chain] <= SINCE_MAX;
      else if (core_write[chain]) since_write[chain] <= 0;
      else if (since_write[chain] < SINCE_MAX) since_write[chain] <= since_write[chain] + 1;
    end
  end

  a_commit_after_compare :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_commit |-> since_write[commit_chain] >= COMMIT_MARGIN);

endmodule

bind lkb_top lkb_fadd_commit_chk u_fadd_commit_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .main_wr_req  (u_fadd.main_wr_req),
    .main_wr_side (u_fadd.main_wr_side),
    .check_wr_req (u_fadd.check_wr_req),
    .check_wr_side(u_fadd.check_wr_side),
    .op_commit    (op_commit),
    .commit_chain (commit_chain)
);
