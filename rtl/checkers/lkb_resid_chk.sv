// Assertions for lkb_resid

`include "lkb_defs.vh"

module lkb_resid_chk (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      op_issue,
    input logic [     `LKB_OP_W-1:0] op_desc,
    input logic                      flush,
    input logic                      idle,
    input logic                      tags_clear,
    input logic                      sweep_busy,
    input logic [  2*`LKB_RES_W-1:0] ctx_res_b,
    input logic [  2*`LKB_RES_W-1:0] ctx_res_nt,
    input logic                      fadd_done,
    input logic                      fadd_chain,
    input logic                      op_end,
    input logic                      op_end_chain,
    input logic                      op_end_ok,
    input logic                      alarm_valid,
    input logic [  `LKB_ALARM_W-1:0] alarm,
    input logic [`LKB_NUM_SLOTS-1:0] tag_valid,
    input logic                      commit_en,
    input logic [   `LKB_SLOT_W-1:0] commit_slot,
    input logic                      fix_en,
    input logic [   `LKB_SLOT_W-1:0] fix_slot,
    input logic                      end_check,
    input logic                      end_chain,
    input logic [               2:0] settle0,
    input logic [               2:0] settle1,
    input logic                      array0,
    input logic                      array1
);

  int flush_wait;

  // Cycles out of reset, one bit per cycle back
  logic [1:0] past_valid;
  always_ff @(posedge clk) begin
    if (!rst_n) past_valid <= '0;
    else past_valid <= {past_valid[0], 1'b1};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) flush_wait <= 0;
    else if (flush) flush_wait <= 1;
    else if (flush_wait != 0 && !idle) flush_wait <= flush_wait + 1;
    else flush_wait <= 0;
  end

  // op_end follows fadd_done by exactly two cycles
  a_end_after_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      fadd_done && !flush ##1 !flush ##1 !flush |-> op_end && op_end_chain == $past(
      fadd_chain, 2
  ));
  a_end_has_done :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid[0])
      op_end |-> past_valid[1] && $past(
      fadd_done, 2
  ));

  // An end check is never taken on a left side that is still settling
  a_end_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_check && (end_chain ? array1 : array0) |-> (end_chain ? settle1 : settle0) == 3'd0);

  // A failed end check is reported with its op_end
  a_mul_alarm_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      alarm_valid && alarm[`LKB_AL_SRC] == `LKB_ASRC_RES_MUL |-> op_end && !op_end_ok);
  a_mul_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      alarm_valid && alarm[`LKB_AL_SRC] == `LKB_ASRC_RES_MUL |->
      alarm[15:12] >= 4'd1 && alarm[15:12] <= 4'd3);
  a_alarm_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      alarm_valid |-> alarm[`LKB_AL_SRC] == `LKB_ASRC_RES_MUL ||
                      alarm[`LKB_AL_SRC] == `LKB_ASRC_RES_TAG);

  // Tags are invalid after a clear and during the sweep
  a_tags_cleared :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid[0]) $past(
      tags_clear || sweep_busy
  ) |-> tag_valid == '0);

  // A corrected write-back never races a commit to the same slot
  a_fix_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      fix_en && commit_en |-> fix_slot != commit_slot);

  // Context residues change only two cycles after an issue
  a_ctx_timing :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid[0]) !$stable(
      {ctx_res_b, ctx_res_nt}
  ) |-> past_valid[1] && $past(
      op_issue, 2
  ));

  a_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n) flush_wait <= 40);

  c_end_fail :
  cover property (@(posedge clk) disable iff (!rst_n) op_end && !op_end_ok);

endmodule

bind lkb_resid lkb_resid_chk u_resid_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .op_issue    (op_issue),
    .op_desc     (op_desc),
    .flush       (flush),
    .idle        (idle),
    .tags_clear  (tags_clear),
    .sweep_busy  (sweep_busy),
    .ctx_res_b   (ctx_res_b),
    .ctx_res_nt  (ctx_res_nt),
    .fadd_done   (fadd_done),
    .fadd_chain  (fadd_chain),
    .op_end      (op_end),
    .op_end_chain(op_end_chain),
    .op_end_ok   (op_end_ok),
    .alarm_valid (alarm_valid),
    .alarm       (alarm),
    .tag_valid   (tag_valid),
    .commit_en   (commit_en),
    .commit_slot (commit_slot),
    .fix_en      (fix_en),
    .fix_slot    (fix_slot),
    .end_check   (end1_valid_reg),
    .end_chain   (end1_chain_reg),
    .settle0     (g_chain[0].u_check.settle_reg),
    .settle1     (g_chain[1].u_check.settle_reg),
    .array0      (g_chain[0].u_check.array_op),
    .array1      (g_chain[1].u_check.array_op)
);
