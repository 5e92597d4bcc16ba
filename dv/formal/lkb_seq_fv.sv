// Proof harness of lkb_seq: free datapath, fault manager and slot clear

`include "lkb_defs.vh"

module lkb_seq_fv (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    job_valid,
    input logic [  `LKB_JOB_W-1:0] job_desc,
    input logic                    arr_ready,
    input logic                    fadd_ready,
    input logic                    fadd_done,
    input logic                    flag_lt,
    input logic                    flag_eq,
    input logic                    flag_neg,
    input logic                    op_commit,
    input logic                    op_retry,
    input logic                    op_abort,
    input logic                    commit_chain,
    input logic                    retry_one,
    input logic                    stop,
    input logic                    rd_valid,
    input logic [`LKB_DWORD_W-1:0] rd_data,
    input logic                    clr_finish,
    input logic                    sweep_busy
);

  logic [ `LKB_JOB_W-1:0] job_desc_used;
  logic                   clr_req;
  logic                   clr_busy_reg;
  logic                   slot_open;
  logic                   cpl_valid;
  logic [`LKB_STAT_W-1:0] cpl_status;

  // The slot clear is busy from the cycle after its request until it finishes
  always_ff @(posedge clk) begin
    if (!rst_n) clr_busy_reg <= 1'b0;
    else if (clr_req) clr_busy_reg <= 1'b1;
    else if (clr_finish) clr_busy_reg <= 1'b0;
  end

`ifdef FORMAL
  // Start in reset
  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;
  always_comb if (init_reg) assume (!rst_n);

  // lkb_fmgr sends one decision a cycle
  always_comb if (rst_n) assume (!(op_commit && (op_retry || op_abort)));

  // Reachability, written as assertions that are expected to fail. The search for an
  // opening runs without retries, aborts, stops or stalls to keep it short. The search
  // for a failed verification also holds reset, the job request and every input that a
  // MONTMUL does not need, and all compares come out unequal.
`ifdef FV_REACH
  always_comb begin
    if (rst_n) begin
      if (`FV_REACH == 1) begin
        assume (!op_retry && !op_abort && !stop && arr_ready && fadd_ready);
        f_reach_open : assert (!slot_open);
      end
      if (`FV_REACH == 2) begin
        assume (!op_abort && !stop && arr_ready && fadd_ready);
        assume (job_valid && !sweep_busy && !retry_one && !commit_chain && !rd_valid);
        assume (!flag_eq && !flag_lt && !flag_neg);
        f_reach_verify : assert (!(cpl_valid && (cpl_status == `LKB_STAT_VERIFY)));
      end
    end
    if (`FV_REACH == 2 && !init_reg) assume (rst_n);
  end
`endif
`endif

  // The search for a failed verification takes one legal MONTMUL of 64 bits, whose
  // program is the shortest with a compare
`ifdef FV_REACH
  logic [`LKB_JOB_W-1:0] reach_job;
  always_comb begin
    reach_job = '0;
    reach_job[`LKB_JOB_OPC] = `LKB_JOB_MONTMUL;
    reach_job[`LKB_JOB_NBITS] = 13'd64;
  end
  assign job_desc_used = (`FV_REACH == 2) ? reach_job : job_desc;
`else
  assign job_desc_used = job_desc;
`endif

  lkb_seq u_seq (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_valid    (job_valid),
      .job_desc     (job_desc_used),
      .job_ready    (),
      .cpl_valid    (cpl_valid),
      .cpl_tag      (),
      .cpl_status   (cpl_status),
      .cpl_cycles   (),
      .busy         (),
      .stop_cancels (),
      .cur_tag      (),
      .kslot        (),
      .ioslot       (),
      .slot_open    (slot_open),
      .slot_close   (),
      .slot_index   (),
      .mul_cyc_valid(),
      .mul_cyc      (),
      .op_issue     (),
      .op_desc      (),
      .arr_ready    (arr_ready),
      .fadd_ready   (fadd_ready),
      .fadd_done    (fadd_done),
      .flag_lt      (flag_lt),
      .flag_eq      (flag_eq),
      .flag_neg     (flag_neg),
      .op_commit    (op_commit),
      .op_retry     (op_retry),
      .op_abort     (op_abort),
      .commit_chain (commit_chain),
      .retry_one    (retry_one),
      .stop         (stop),
      .tags_clear   (),
      .job_start    (),
      .job_end      (),
      .rd_req       (),
      .rd_bank      (),
      .rd_row       (),
      .rd_side      (),
      .rd_valid     (rd_valid),
      .rd_data      (rd_data),
      .clr_req      (clr_req),
      .clr_bank     (),
      .clr_row      (),
      .clr_rows     (),
      .clr_busy     (clr_busy_reg),
      .sweep_busy   (sweep_busy),
      .alarm_valid  (),
      .alarm        ()
  );

endmodule
