// Bound assertions for lkb_mmarray

`include "lkb_defs.vh"

module lkb_mmarray_chk #(
    parameter NUM_PE     = `LKB_NUM_PE,
    parameter MAX_WORDS  = `LKB_MAX_WORDS,
    parameter RING_DEPTH = 2,
    parameter RING_AW    = 1
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     op_issue,
    input wire [   `LKB_OPC_W-1:0] op_code,
    input wire                     op_chain,
    input wire [   `LKB_LEN_W-1:0] len_a,
    input wire [   `LKB_LEN_W-1:0] len_b,
    input wire [   `LKB_LEN_W-1:0] len_n,
    input wire                     ready,
    input wire                     flush,
    input wire                     idle,
    input wire [              3:0] rd_req,
    input wire [4*`LKB_BANK_W-1:0] rd_bank,
    input wire [4*`LKB_SIDE_W-1:0] rd_side,
    input wire                     res_valid,
    input wire                     res_chain,
    input wire                     res_first,
    input wire                     res_last,
    input wire                     q_valid,
    input wire                     q_chain,
    input wire                     qf_valid,
    input wire                     qf_chain,
    input wire                     alarm_valid,
    input wire                     phase,
    input wire [              1:0] sched_idle,
    input wire [              1:0] sched_waiting,
    input wire [              1:0] sched_running,
    input wire [              1:0] accept,
    input wire [       NUM_PE-1:0] fire0_slot,
    input wire [       NUM_PE-1:0] fire1_slot,
    input wire [       NUM_PE-1:0] pe_busy,
    input wire [       NUM_PE-1:0] slot_chain,
    input wire [       NUM_PE-1:0] mask,
    input wire [        RING_AW:0] ring_count,

    // Slot lanes and bypass checks
    input wire [                  NUM_PE:0] link_valid,
    input wire [(NUM_PE+1)*`LKB_WORD_W-1:0] link_sum,
    input wire [                  NUM_PE:0] link_sum_par,
    input wire [                  NUM_PE:0] op_valid,
    input wire [(NUM_PE+1)*`LKB_WORD_W-1:0] op_b,
    input wire [                  NUM_PE:0] op_b_par,
    input wire [                  NUM_PE:0] lane_chain,
    input wire [                NUM_PE-1:0] by_err_link,
    input wire [                NUM_PE-1:0] by_err_op
);

  wire [`LKB_OPC_W-1:0] opc = op_code;
  localparam [RING_AW:0] RING_FULL = RING_DEPTH[RING_AW:0];
  wire array_op = (opc == `LKB_OP_MM) || (opc == `LKB_OP_PROD) || (opc == `LKB_OP_PRODNT);
  wire run_any = |sched_running;
  wire busy_any = run_any || (|sched_waiting);

  // Previous cycle out of reset
  reg  past_valid;
  always @(posedge clk) begin
    if (!rst_n) past_valid <= 1'b0;
    else past_valid <= 1'b1;
  end

  // Issue only while ready and only for a chain with no operation in flight. With no active PE
  // the array starts no pass and sends no result word.
  a_issue_ready :
  assert property (@(posedge clk) disable iff (!rst_n) op_issue && array_op |-> ready);
  a_issue_free_chain :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_issue && array_op && ready |-> (op_chain ? sched_idle[1] : sched_idle[0]));
  a_none_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      &mask |-> !(|fire0_slot) && !(|fire1_slot) && !res_valid);

  // One operation per chain: a schedule takes an operation only while it has none
  a_accept_idle0 :
  assert property (@(posedge clk) disable iff (!rst_n) accept[0] |-> sched_idle[0]);
  a_accept_idle1 :
  assert property (@(posedge clk) disable iff (!rst_n) accept[1] |-> sched_idle[1]);

  // Two in flight: the schedules never start passes in one cycle, and no PE starts a pass while
  // it is still busy with a pass of the other chain
  a_one_fire :
  assert property (@(posedge clk) disable iff (!rst_n) !(|fire0_slot && |fire1_slot));
  a_pe_exclusive0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fire0_slot & pe_busy & slot_chain) == {NUM_PE{1'b0}});
  a_pe_exclusive1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fire1_slot & pe_busy & ~slot_chain) == {NUM_PE{1'b0}});
  a_no_retired_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((fire0_slot | fire1_slot) & mask) == {NUM_PE{1'b0}});

  // A retired slot forwards its link and operand words two cycles late and unchanged (parity is
  // left out, so that a fault probe on a parity bit can show the alarm below), its bypass
  // raises a parity alarm for every valid word whose parity fails, and an active slot's bypass
  // stays silent
  reg [1:0] calm_reg;
  always @(posedge clk) begin
    if (!rst_n || flush) calm_reg <= 2'd0;
    else if (calm_reg != 2'd3) calm_reg <= calm_reg + 2'd1;
  end
  genvar s;
  generate
    for (s = 0; s < NUM_PE; s = s + 1) begin : g_slot
      wire [`LKB_WORD_W-1:0] in_sum = link_sum[s*`LKB_WORD_W+:`LKB_WORD_W];
      wire [`LKB_WORD_W-1:0] out_sum = link_sum[(s+1)*`LKB_WORD_W+:`LKB_WORD_W];
      wire [`LKB_WORD_W-1:0] in_b = op_b[s*`LKB_WORD_W+:`LKB_WORD_W];
      wire [`LKB_WORD_W-1:0] out_b = op_b[(s+1)*`LKB_WORD_W+:`LKB_WORD_W];
      reg [`LKB_WORD_W+1:0] in_d1_reg;
      reg [`LKB_WORD_W+1:0] in_d2_reg;
      reg [`LKB_WORD_W+1:0] op_d1_reg;
      reg [`LKB_WORD_W+1:0] op_d2_reg;
      reg [1:0] held_reg;
      reg [1:0] chain_d_reg;
      always @(posedge clk) chain_d_reg <= {chain_d_reg[0], lane_chain[s]};
      always @(posedge clk) begin
        in_d1_reg <= {link_valid[s], link_sum_par[s], in_sum};
        in_d2_reg <= in_d1_reg;
        op_d1_reg <= {op_valid[s], op_b_par[s], in_b};
        op_d2_reg <= op_d1_reg;
        if (!rst_n || flush || !mask[s]) held_reg <= 2'd0;
        else if (held_reg != 2'd3) held_reg <= held_reg + 2'd1;
      end
      a_bypass_delay :
      assert property (@(posedge clk) disable iff (!rst_n || flush)
          mask[s] && held_reg == 2'd3 |->
              {link_valid[s+1], out_sum} == {in_d2_reg[`LKB_WORD_W+1], in_d2_reg[`LKB_WORD_W-1:0]} &&
              {op_valid[s+1], out_b} == {op_d2_reg[`LKB_WORD_W+1], op_d2_reg[`LKB_WORD_W-1:0]});
      // Every operand word leaves a slot with the chain bit it came in with, PE or bypass
      a_op_chain_follows :
      assert property (@(posedge clk) disable iff (!rst_n || flush)
          calm_reg == 2'd3 && op_valid[s+1] |-> lane_chain[s+1] == chain_d_reg[1]);
      a_bypass_link_par :
      assert property (@(posedge clk) disable iff (!rst_n || flush) calm_reg == 2'd3 && $past(
          mask[s] && link_valid[s+1] && ((^out_sum) != link_sum_par[s+1])
      ) |-> by_err_link[s]);
      a_bypass_op_par :
      assert property (@(posedge clk) disable iff (!rst_n || flush) calm_reg == 2'd3 && $past(
          mask[s] && op_valid[s+1] && ((^out_b) != op_b_par[s+1])
      ) |-> by_err_op[s]);
      a_bypass_quiet :
      assert property (@(posedge clk) disable iff (!rst_n || !past_valid) $past(
          !mask[s]
      ) |-> !by_err_link[s] && !by_err_op[s]);
    end
  endgenerate

  // Result stream flags
  a_first_valid :
  assert property (@(posedge clk) disable iff (!rst_n) res_first |-> res_valid);
  a_last_valid :
  assert property (@(posedge clk) disable iff (!rst_n) res_last |-> res_valid);
  a_stream_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !busy_any |-> !res_valid);

  // The result streams of the two chains never interleave
  reg res_open_reg;
  reg res_open_chain_reg;
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      res_open_reg       <= 1'b0;
      res_open_chain_reg <= 1'b0;
    end else if (res_valid) begin
      res_open_reg       <= !res_last;
      res_open_chain_reg <= res_chain;
    end
  end
  a_stream_chain :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res_open_reg |-> res_chain == res_open_chain_reg && !res_first);
  a_stream_opens :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid && !res_open_reg |-> res_first);
  a_q_running :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) q_valid |-> (q_chain ? $past(
      sched_running[1]
  ) : $past(
      sched_running[0]
  )));
  a_qf_running :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) qf_valid |-> (qf_chain ? $past(
      sched_running[1]
  ) : $past(
      sched_running[0]
  )));

  // Nothing leaves after a flush
  a_flush_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush |=> !res_valid && !q_valid && !qf_valid && !alarm_valid);

  // Lengths outside the contract raise ARR_CTL once the operation runs
  wire product_op = (opc == `LKB_OP_PROD) || (opc == `LKB_OP_PRODNT);
  wire len_bad = (len_a == 0) || (int'(len_a) > MAX_WORDS + 2) || (len_b == 0) ||
      (int'(len_b) > MAX_WORDS + 1) || (!product_op && ((len_n == 0) || (int'(len_n) > MAX_WORDS)));
  reg bad_pending_reg;
  always @(posedge clk) begin
    if (!rst_n || flush) bad_pending_reg <= 1'b0;
    else if (op_issue && array_op && ready && len_bad) bad_pending_reg <= 1'b1;
    else if (alarm_valid) bad_pending_reg <= 1'b0;
  end
  reg [9:0] bad_wait_reg;
  always @(posedge clk) begin
    if (!rst_n || !bad_pending_reg) bad_wait_reg <= 10'd0;
    else bad_wait_reg <= bad_wait_reg + 10'd1;
  end
  a_len_alarm :
  assert property (@(posedge clk) disable iff (!rst_n) bad_wait_reg < 10'd1000);

  // Stream phases follow the chain in the sideband, and one row per bank per cycle
  a_phase_b :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req[`LKB_RD_ARR_B] |-> phase == rd_side[`LKB_RD_ARR_B*`LKB_SIDE_W+`LKB_SIDE_CHAIN]);
  a_phase_nt :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req[`LKB_RD_ARR_NT] |-> phase == rd_side[`LKB_RD_ARR_NT*`LKB_SIDE_W+`LKB_SIDE_CHAIN]);
  a_phase_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req[`LKB_RD_ARR_A] |-> phase != rd_side[`LKB_RD_ARR_A*`LKB_SIDE_W+`LKB_SIDE_CHAIN]);
  a_phase_n :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req[`LKB_RD_ARR_N] |-> phase != rd_side[`LKB_RD_ARR_N*`LKB_SIDE_W+`LKB_SIDE_CHAIN]);

  genvar p;
  genvar o;
  generate
    for (p = 0; p < 4; p = p + 1) begin : g_port
      for (o = p + 1; o < 4; o = o + 1) begin : g_other
        a_bank_once :
        assert property (@(posedge clk) disable iff (!rst_n)
            rd_req[p] && rd_req[o] |-> rd_bank[p*`LKB_BANK_W+:`LKB_BANK_W] !=
                                       rd_bank[o*`LKB_BANK_W+:`LKB_BANK_W]);
      end
    end
  endgenerate

  // The ring buffer stays within its depth for every accepted mask
  a_ring_depth :
  assert property (@(posedge clk) disable iff (!rst_n) ring_count <= RING_FULL);

  // Idle within 40 cycles of a flush
  reg [5:0] since_flush;
  always @(posedge clk) begin
    if (!rst_n) since_flush <= 6'd0;
    else if (flush) since_flush <= 6'd1;
    else if (since_flush != 6'd0 && !idle) since_flush <= since_flush + 6'd1;
    else since_flush <= 6'd0;
  end
  a_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n) since_flush <= 6'd40);

  // Idle means no operation in flight or draining
  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> &sched_idle);

  // Every alarm belongs to an operation in flight
  a_alarm_run :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) alarm_valid |-> $past(
      busy_any
  ) || $past(
      op_issue
  ));

  c_result_last :
  cover property (@(posedge clk) disable iff (!rst_n) res_last);
  c_two_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) &sched_running);

endmodule

bind lkb_mmarray lkb_mmarray_chk #(
    .NUM_PE    (NUM_PE),
    .MAX_WORDS (MAX_WORDS),
    .RING_DEPTH(RING_DEPTH),
    .RING_AW   (RING_AW)
) u_mmarray_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .op_issue     (op_issue),
    .op_code      (op_desc[`LKB_OP_CODE]),
    .op_chain     (op_desc[`LKB_OP_CHAIN]),
    .len_a        (op_desc[`LKB_OP_LEN_A]),
    .len_b        (op_desc[`LKB_OP_LEN_B]),
    .len_n        (op_desc[`LKB_OP_LEN_N]),
    .ready        (ready),
    .flush        (flush),
    .idle         (idle),
    .rd_req       (rd_req),
    .rd_bank      (rd_bank),
    .rd_side      (rd_side),
    .res_valid    (res_valid),
    .res_chain    (res_chain),
    .res_first    (res_first),
    .res_last     (res_last),
    .q_valid      (q_valid),
    .q_chain      (q_chain),
    .qf_valid     (qf_valid),
    .qf_chain     (qf_chain),
    .alarm_valid  (alarm_valid),
    .phase        (phase_reg),
    .sched_idle   (sched_idle),
    .sched_waiting(sched_waiting),
    .sched_running(sched_running),
    .accept       (accept),
    .fire0_slot   (fire0_slot),
    .fire1_slot   (fire1_slot),
    .pe_busy      (pe_busy),
    .slot_chain   (slot_chain_reg),
    .mask         (mask_reg),
    .ring_count   (ring_count),
    .link_valid   (link_valid),
    .link_sum     (link_sum),
    .link_sum_par (link_sum_par),
    .op_valid     (op_valid),
    .op_b         (op_b),
    .op_b_par     (op_b_par),
    .lane_chain   (op_chain),
    .by_err_link  (by_err_link),
    .by_err_op    (by_err_op)
);
