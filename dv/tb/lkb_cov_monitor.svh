// Coverage monitor, included in lkb_tb_top by coverage builds. It watches the
// bus ports and the engine's unit interfaces and samples lkb_coverage.

// Engine events
wire cov_job_start = dut.job_start;
wire cov_job_end = dut.job_end;
wire cov_sweep = dut.sweep_busy;
wire cov_locked = dut.locked;
wire cov_zeroize = dut.zeroize_cmd;
wire [`LKB_NUM_PE-1:0] cov_retired_mask = dut.retired_mask;
wire cov_erow = dut.rd_valid[`LKB_RD_SEQ_E];
wire cov_issue = dut.op_issue;
wire [`LKB_OP_W-1:0] cov_desc = dut.op_desc;
wire cov_commit = dut.op_commit;
wire cov_retry = dut.op_retry;
wire cov_abort = dut.op_abort;
wire cov_flush = dut.dp_flush;
wire cov_commit_chain = dut.commit_chain;
wire cov_retry_one = dut.u_fmgr.retry_one;

// Alarm inputs of lkb_fmgr
wire [4:0] cov_alarm_valid = {
  dut.u_fmgr.mem_alarm_valid,
  dut.u_fmgr.seq_alarm_valid,
  dut.u_fmgr.resid_alarm_valid,
  dut.u_fmgr.fadd_alarm_valid,
  dut.u_fmgr.arr_alarm_valid
};
wire [`LKB_ALARM_W-1:0] cov_alarm_record[5];
assign cov_alarm_record[0] = dut.u_fmgr.arr_alarm;
assign cov_alarm_record[1] = dut.u_fmgr.fadd_alarm;
assign cov_alarm_record[2] = dut.u_fmgr.resid_alarm;
assign cov_alarm_record[3] = dut.u_fmgr.seq_alarm;
assign cov_alarm_record[4] = dut.u_fmgr.mem_alarm;

lkb_coverage cov_model;
bit cov_trace;
initial begin
  cov_model = lkb_coverage::get();
  cov_trace = $test$plusargs("COV_TRACE");
end

// Job and phase of the running job
bit cov_in_job;
bit [3:0] cov_start_op[$];
bit [3:0] cov_job_op;
bit cov_start_waiting;
bit [3:0] cov_desc0_op;
int cov_phase;
int cov_erows;
bit cov_setup_mm;
bit cov_exp_seen_prod;
bit cov_retry_open;
bit cov_retry_chain;
bit cov_retry_single;
bit cov_mm_open[2];
int cov_queue_level;

// AXI4-Lite writes of the host
bit [7:0] cov_aw_addr;
bit cov_aw_taken;
bit cov_w_taken;
bit [31:0] cov_w_data;

// Events whose first cycle after is this cycle, and the next
int cov_first_now[$];
int cov_first_pending[$];
bit cov_prev_rst_n;
bit cov_prev_sweep;
bit cov_prev_locked;
bit cov_prev_zeroize;
int cov_sweep_cause;

function automatic bit [3:0] cov_op_code(bit [`LKB_OP_W-1:0] desc);
  return desc[`LKB_OP_CODE];
endfunction

task automatic cov_set_phase(int phase, string why);
  if (cov_trace) $display("cov: cycle %0d phase %0d -> %0d (%s)", ctl.cycle, cov_phase, phase, why);
  cov_phase = phase;
endtask

always @(negedge clk) begin
  bit access_axil;
  bit access_axi;
  access_axil = axil.awvalid || axil.arvalid || axil.wvalid;
  access_axi = axi.awvalid || axi.arvalid || axi.wvalid;

  cov_first_now = cov_first_pending;
  cov_first_pending.delete();

  if (!ctl.rst_n) begin
    if (cov_prev_rst_n) cov_model.sample_event(2, cov_in_job);
    cov_in_job = 0;
    cov_start_op.delete();
    cov_start_waiting = 0;
    cov_queue_level = 0;
    cov_aw_taken = 0;
    cov_w_taken = 0;
    cov_mm_open = '{0, 0};
    cov_retry_open = 0;
    cov_sweep_cause = 2;
  end else begin
    if (!cov_prev_rst_n) cov_first_now.push_back(0);

    // Zeroize, lock and the sweeps they start
    if (cov_zeroize && !cov_prev_zeroize && !cov_sweep && !cov_locked) begin
      cov_model.sample_event(0, cov_in_job && !cov_job_end);
      cov_first_pending.push_back(2);
      cov_sweep_cause = 0;
    end
    // A lock in the cycle that ends the aborted job follows that job
    if (cov_locked && !cov_prev_locked) begin
      if (cov_trace)
        $display(
            "cov: cycle %0d lock, job running %0d, job end %0d", ctl.cycle, cov_in_job, cov_job_end
        );
      cov_model.sample_event(1, cov_in_job && !cov_job_end);
      cov_first_now.push_back(4);
      cov_sweep_cause = 1;
    end
    if (cov_prev_sweep && !cov_sweep) begin
      cov_first_now.push_back(cov_sweep_cause == 2 ? 1 : cov_sweep_cause == 0 ? 3 : 5);
    end
    if (cov_sweep) begin
      cov_start_op.delete();
      cov_queue_level = 0;
    end

    // Descriptor and submissions on the AXI4-Lite port. The response of one
    // write may come in the cycle that takes the address of the next, so the
    // response goes first.
    if (axil.bvalid && axil.bready) begin
      if (cov_aw_taken && cov_w_taken) begin
        if (cov_aw_addr == `LKB_REG_JOB_DESC0 && axil.bresp == RESP_OKAY)
          cov_desc0_op = cov_w_data[3:0];
        if (cov_aw_addr == `LKB_REG_JOB_SUBMIT) begin
          if (axil.bresp == RESP_OKAY) begin
            cov_model.sample_submit(cov_queue_level == 0 ? 0 : cov_queue_level == 7 ? 2 : 1);
            if (cov_start_waiting) begin
              cov_job_op = cov_desc0_op;
              cov_start_waiting = 0;
            end else begin
              cov_queue_level++;
              cov_start_op.push_back(cov_desc0_op);
            end
          end else begin
            cov_model.sample_submit(cov_sweep ? 4 : cov_locked ? 5 : 3);
          end
        end
      end
      cov_aw_taken = 0;
      cov_w_taken  = 0;
    end
    if (axil.awvalid && axil.awready) begin
      cov_aw_addr  = axil.awaddr;
      cov_aw_taken = 1;
    end
    if (axil.wvalid && axil.wready) begin
      cov_w_data  = axil.wdata;
      cov_w_taken = 1;
    end

    // Job start and end
    if (cov_job_start) begin
      cov_in_job = 1;
      // A job may start before the response of its own submission
      cov_start_waiting = cov_start_op.size() == 0;
      cov_job_op = cov_start_waiting ? 4'd0 : cov_start_op.pop_front();
      if (cov_queue_level > 0) cov_queue_level--;
      cov_erows = 0;
      cov_setup_mm = 0;
      cov_exp_seen_prod = 0;
      cov_retry_open = 0;
      cov_mm_open = '{0, 0};
      cov_set_phase(PHASE_PRE, "job start");
    end
    if (cov_job_end) begin
      cov_in_job = 0;
      cov_model.sample_retired($countones(cov_retired_mask));
    end

    // Phase of the running job from its exponent rows and its operations.
    // RSA_CRT reads the row of e at its start, before any MM, and the window
    // loop of MODEXP and RSA_CRT starts with the first row read after setup.
    if (cov_erow && cov_in_job) begin
      cov_erows++;
      if (cov_phase == PHASE_PRE && cov_setup_mm &&
          (cov_job_op == `LKB_JOB_MODEXP || cov_job_op == `LKB_JOB_RSA_CRT))
        cov_set_phase(PHASE_EXP, "exponent row after the first MM");
      if (cov_trace) $display("cov: cycle %0d exponent row %0d", ctl.cycle, cov_erows);
    end
    if (cov_issue && cov_op_code(cov_desc) == `LKB_OP_MM) cov_setup_mm = 1;
    if (cov_issue && cov_trace)
      $display(
          "cov: cycle %0d issue op %0d chain %0d context %0d",
          ctl.cycle,
          cov_op_code(
              cov_desc
          ),
          cov_desc[`LKB_OP_CHAIN],
          cov_desc[`LKB_OP_CTX]
      );
    if (cov_issue && cov_job_op == `LKB_JOB_RSA_CRT) begin
      if (cov_phase == PHASE_EXP && cov_op_code(cov_desc) != `LKB_OP_MM)
        cov_set_phase(PHASE_GARNER, "first vector operation after the loop");
      else if (cov_phase == PHASE_GARNER && cov_op_code(cov_desc) == `LKB_OP_PROD)
        cov_exp_seen_prod = 1;
      else if (cov_phase == PHASE_GARNER && cov_exp_seen_prod && cov_op_code(
              cov_desc
          ) == `LKB_OP_MM)
        cov_set_phase(PHASE_VERIFY, "first MM after the PROD of S");
    end

    // Alarms, by source, phase and multiplications in flight
    for (int unit = 0; unit < 5; unit++) begin
      if (!cov_alarm_valid[unit]) continue;
      cov_model.sample_alarm(int'(cov_alarm_record[unit][`LKB_AL_SRC]),
                             cov_retry_open ? PHASE_RETRY : cov_phase,
                             int'(cov_mm_open[0]) + int'(cov_mm_open[1]));
      if (cov_trace)
        $display(
            "cov: cycle %0d alarm unit %0d source %0d phase %0d retry %0d in flight %0d",
            ctl.cycle,
            unit,
            cov_alarm_record[unit][`LKB_AL_SRC],
            cov_phase,
            cov_retry_open,
            int'(cov_mm_open[0]) + int'(cov_mm_open[1])
        );
    end

    // Retries and multiplications in flight. A retry stays open until the
    // retried operation commits.
    if (cov_retry) begin
      cov_retry_open   = 1;
      cov_retry_single = cov_retry_one;
      cov_retry_chain  = cov_commit_chain;
    end
    if (cov_commit && cov_retry_open && (!cov_retry_single || cov_commit_chain == cov_retry_chain))
      cov_retry_open = 0;
    if (cov_flush || cov_abort) cov_mm_open = '{0, 0};
    if (cov_commit) cov_mm_open[cov_commit_chain] = 0;
    if (cov_issue) cov_mm_open[cov_desc[`LKB_OP_CHAIN]] = cov_op_code(cov_desc) == `LKB_OP_MM;
    if (cov_job_end) cov_retry_open = 0;
  end

  // An access in the first cycle after each event: the cycle in which reset
  // has ended, a sweep has ended or the engine has locked, and the cycle after
  // a zeroize command
  foreach (cov_first_now[i]) begin
    if (access_axil) cov_model.sample_first(cov_first_now[i], 0);
    if (access_axi) cov_model.sample_first(cov_first_now[i], 1);
  end

  cov_prev_rst_n   = ctl.rst_n;
  cov_prev_sweep   = cov_sweep;
  cov_prev_locked  = cov_locked;
  cov_prev_zeroize = cov_zeroize;
end
