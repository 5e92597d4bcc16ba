// lkb_fmgr unit testbench top

`include "lkb_defs.vh"

module lkb_fmgr_tb;
  import lkb_fmgr_pkg::*;

  parameter int NUM_PE = `LKB_NUM_PE;
  parameter int SEED = 1;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  lkb_fmgr_if #(.NUM_PE(NUM_PE)) vif (.clk(clk));

  lkb_fmgr #(
      .NUM_PE(NUM_PE)
  ) u_dut (
      .clk              (clk),
      .rst_n            (vif.rst_n),
      .arr_alarm_valid  (vif.alarm_valid[BUS_ARR]),
      .arr_alarm        (vif.alarm[BUS_ARR]),
      .arr_alarm_one    (vif.alarm_one[BUS_ARR]),
      .arr_alarm2_valid (vif.alarm2_valid),
      .arr_alarm2       (vif.alarm2),
      .fadd_alarm_valid (vif.alarm_valid[BUS_FADD]),
      .fadd_alarm       (vif.alarm[BUS_FADD]),
      .fadd_alarm_one   (vif.alarm_one[BUS_FADD]),
      .resid_alarm_valid(vif.alarm_valid[BUS_RESID]),
      .resid_alarm      (vif.alarm[BUS_RESID]),
      .resid_alarm_one  (vif.alarm_one[BUS_RESID]),
      .seq_alarm_valid  (vif.alarm_valid[BUS_SEQ]),
      .seq_alarm        (vif.alarm[BUS_SEQ]),
      .mem_alarm_valid  (vif.alarm_valid[BUS_MEM]),
      .mem_alarm        (vif.alarm[BUS_MEM]),
      .mem_alarm_one    (vif.alarm_one[BUS_MEM]),
      .op_issue         (vif.op_issue),
      .op_desc          (vif.op_desc),
      .op_end           (vif.op_end),
      .op_end_chain     (vif.op_end_chain),
      .op_end_ok        (vif.op_end_ok),
      .job_start        (vif.job_start),
      .job_end          (vif.job_end),
      .job_tag          (vif.job_tag),
      .arr_idle         (vif.arr_idle),
      .fadd_idle        (vif.fadd_idle),
      .resid_idle       (vif.resid_idle),
      .op_commit        (vif.op_commit),
      .op_retry         (vif.op_retry),
      .op_abort         (vif.op_abort),
      .commit_chain     (vif.commit_chain),
      .retry_one        (vif.retry_one),
      .dp_flush         (vif.dp_flush),
      .retired_mask     (vif.retired_mask),
      .zeroize_cmd      (vif.zeroize_cmd),
      .abort_thresh     (vif.abort_thresh),
      .sweep_busy       (vif.sweep_busy),
      .sweep_req        (vif.sweep_req),
      .seq_stop         (vif.seq_stop),
      .cancel           (vif.cancel),
      .locked           (vif.locked),
      .abort_count      (vif.abort_count),
      .elog_sel         (vif.elog_sel),
      .elog_data        (vif.elog_data),
      .elog_count       (vif.elog_count)
  );

  always @(vif.flush_check_off) begin
    if (vif.flush_check_off) $assertoff(0, u_dut.u_fmgr_chk.a_flush_time);
    else $asserton(0, u_dut.u_fmgr_chk.a_flush_time);
  end

  always @(vif.progress_check_off) begin
    if (vif.progress_check_off) $assertoff(0, u_dut.u_fmgr_chk.a_progress_margin);
    else $asserton(0, u_dut.u_fmgr_chk.a_progress_margin);
  end

  initial begin
    fmgr_test #(NUM_PE) test;
    test = new(vif, SEED);
    test.run();
  end
endmodule
