// Bound assertions for lkb_fmgr

`include "lkb_defs.vh"

module lkb_fmgr_chk #(
    parameter NUM_PE = `LKB_NUM_PE
) (
    input wire              clk,
    input wire              rst_n,
    input wire              arr_alarm_valid,
    input wire              arr_alarm_chain,
    input wire              arr_alarm2_valid,
    input wire              arr_alarm2_chain,
    input wire              fadd_alarm_valid,
    input wire              fadd_alarm_chain,
    input wire              resid_alarm_valid,
    input wire              resid_alarm_chain,
    input wire              seq_alarm_valid,
    input wire              seq_alarm_chain,
    input wire              mem_alarm_valid,
    input wire              mem_alarm_chain,
    input wire              op_issue,
    input wire              issue_chain,
    input wire              op_end,
    input wire              op_end_chain,
    input wire              op_end_ok,
    input wire              arr_idle,
    input wire              fadd_idle,
    input wire              resid_idle,
    input wire              op_commit,
    input wire              op_retry,
    input wire              op_abort,
    input wire              commit_chain,
    input wire              retry_one,
    input wire              dp_flush,
    input wire [NUM_PE-1:0] retired_mask,
    input wire              zeroize_cmd,
    input wire              sweep_req,
    input wire              seq_stop,
    input wire              cancel,
    input wire              locked,
    input wire [       7:0] abort_count,
    input wire [       4:0] elog_count,
    input wire [      12:0] stall_count
);

  localparam int RetireLimit = (NUM_PE - 1 < 4) ? NUM_PE - 1 : 4;
  localparam int FlushLimit = 40;
  localparam int StallLimit = 8191;

  // Alarms of each chain since its last issue
  logic [1:0] alarm_chain;
  logic [1:0] alarm_since_issue;
  logic [5:0] flush_age;
  logic       all_idle;
  logic [1:0] ended_ok;

  assign all_idle = arr_idle && fadd_idle && resid_idle;

  // Previous cycle out of reset
  logic past_valid;
  always_ff @(posedge clk) begin
    if (!rst_n) past_valid <= 1'b0;
    else past_valid <= 1'b1;
  end

  always_comb begin
    alarm_chain = 2'b00;
    if (arr_alarm_valid) alarm_chain[arr_alarm_chain] = 1'b1;
    if (fadd_alarm_valid) alarm_chain[fadd_alarm_chain] = 1'b1;
    if (resid_alarm_valid) alarm_chain[resid_alarm_chain] = 1'b1;
    if (seq_alarm_valid) alarm_chain[seq_alarm_chain] = 1'b1;
    if (mem_alarm_valid) alarm_chain[mem_alarm_chain] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alarm_since_issue <= 2'b00;
    end else begin
      for (int c = 0; c < 2; c++) begin
        if (op_issue && issue_chain == c[0]) alarm_since_issue[c] <= alarm_chain[c];
        else alarm_since_issue[c] <= alarm_since_issue[c] || alarm_chain[c];
      end
    end
  end

  // Chains whose operation ended clean since its issue and has not committed yet
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ended_ok <= 2'b00;
    end else begin
      for (int c = 0; c < 2; c++) begin
        if (op_issue && issue_chain == c[0]) ended_ok[c] <= 1'b0;
        else if (op_end && op_end_ok && op_end_chain == c[0]) ended_ok[c] <= 1'b1;
        else if ((op_commit && commit_chain == c[0]) || dp_flush) ended_ok[c] <= 1'b0;
      end
    end
  end

  // Cycles since the last flush without the datapath idle
  always_ff @(posedge clk) begin
    if (!rst_n) flush_age <= 6'd0;
    else if (dp_flush) flush_age <= 6'd1;
    else if (flush_age != 6'd0 && all_idle) flush_age <= 6'd0;
    else if (flush_age != 6'd0 && flush_age != 6'd63) flush_age <= flush_age + 6'd1;
  end

  // The array's record of the other chain comes only with its first record
  a_alarm2_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      arr_alarm2_valid |-> arr_alarm_valid && (arr_alarm2_chain != arr_alarm_chain));

  // Commit
  a_commit_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(op_commit && (op_retry || op_abort)));

  a_commit_clean :
  assert property (@(posedge clk) disable iff (!rst_n) op_commit |-> !alarm_since_issue[commit_chain]);

  a_commit_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) op_commit |-> ended_ok[commit_chain]);

  a_retry_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(op_retry && op_abort));

  // A retry of one chain goes without a flush and retires no PE
  a_retry_one :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      retry_one |-> op_retry && !dp_flush && !$changed(
      retired_mask
  ));

  // Retirement
  a_retire_limit :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(retired_mask) <= RetireLimit);

  a_retire_not_all :
  assert property (@(posedge clk) disable iff (!rst_n) retired_mask != {NUM_PE{1'b1}});

  a_retire_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) $changed(
      retired_mask
  ) |-> $past(
      all_idle
  ));

  a_retire_with_retry :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) $changed(
      retired_mask
  ) |-> op_retry);

  // Flush
  a_flush_time :
  assert property (@(posedge clk) disable iff (!rst_n) flush_age <= FlushLimit[5:0]);

  // Escalation
  a_lock_sticky :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) $past(locked) |-> locked);

  a_lock_pulses :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) $rose(
      locked
  ) |-> op_abort && sweep_req && seq_stop && cancel);

  a_locked_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) $past(
      locked
  ) |-> !op_commit && !op_retry && !op_abort);

  a_zeroize_pulses :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) $past(
      zeroize_cmd
  ) |-> dp_flush && sweep_req && seq_stop && cancel && !op_retry);

  a_abort_count_rise :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) abort_count >= $past(
      abort_count
  ));

  a_abort_counted :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      op_abort |-> abort_count == 8'hFF || abort_count == $past(
      abort_count
  ) + 8'd1);

  a_elog_count :
  assert property (@(posedge clk) disable iff (!rst_n) elog_count <= 5'd16);

  // Progress limit: a run without a fault keeps a margin of four
  a_progress_margin :
  assert property (@(posedge clk) disable iff (!rst_n) stall_count <= 13'(StallLimit / 4));

endmodule

bind lkb_fmgr lkb_fmgr_chk #(
    .NUM_PE(NUM_PE)
) u_fmgr_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .arr_alarm_valid  (arr_alarm_valid),
    .arr_alarm_chain  (arr_alarm[`LKB_AL_CHAIN]),
    .arr_alarm2_valid (arr_alarm2_valid),
    .arr_alarm2_chain (arr_alarm2[`LKB_AL_CHAIN]),
    .fadd_alarm_valid (fadd_alarm_valid),
    .fadd_alarm_chain (fadd_alarm[`LKB_AL_CHAIN]),
    .resid_alarm_valid(resid_alarm_valid),
    .resid_alarm_chain(resid_alarm[`LKB_AL_CHAIN]),
    .seq_alarm_valid  (seq_alarm_valid),
    .seq_alarm_chain  (seq_alarm[`LKB_AL_CHAIN]),
    .mem_alarm_valid  (mem_alarm_valid),
    .mem_alarm_chain  (mem_alarm[`LKB_AL_CHAIN]),
    .op_issue         (op_issue),
    .issue_chain      (op_desc[`LKB_OP_CHAIN]),
    .op_end           (op_end),
    .op_end_chain     (op_end_chain),
    .op_end_ok        (op_end_ok),
    .arr_idle         (arr_idle),
    .fadd_idle        (fadd_idle),
    .resid_idle       (resid_idle),
    .op_commit        (op_commit),
    .op_retry         (op_retry),
    .op_abort         (op_abort),
    .commit_chain     (commit_chain),
    .retry_one        (retry_one),
    .dp_flush         (dp_flush),
    .retired_mask     (retired_mask),
    .zeroize_cmd      (zeroize_cmd),
    .sweep_req        (sweep_req),
    .seq_stop         (seq_stop),
    .cancel           (cancel),
    .locked           (locked),
    .abort_count      (abort_count),
    .elog_count       (elog_count),
    .stall_count      (stall_reg)
);
