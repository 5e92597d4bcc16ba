// Release gating of lkb_seq, as proved by SymbiYosys and as concurrent SVA

`include "lkb_defs.vh"

module lkb_formal_mirror_chk (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   job_ready,
    input wire                   cpl_valid,
    input wire [`LKB_STAT_W-1:0] cpl_status,
    input wire                   slot_open,
    input wire                   op_issue,
    input wire [  `LKB_OP_W-1:0] op_desc,
    input wire                   fadd_done,
    input wire                   flag_eq,
    input wire                   op_commit,
    input wire                   op_retry,
    input wire                   retry_one,
    input wire                   op_abort,
    input wire                   stop,
    input wire                   alarm_valid,
    input wire                   clr_req,
    input wire                   clr_busy,
    input wire                   sweep_busy,
    input wire [           15:0] expected_ops
);

  // One property per proof task, every one of them in simulation
`ifdef FV_SEL
  localparam int Sel = `FV_SEL;
`else
  localparam int Sel = 0;
`endif

  // What the fault manager sees of the job. A full retry, an abort, a stop or the
  // next job flushes everything in flight. A commit counts only while no alarm is
  // pending, because lkb_seq drops a commit that meets its own alarm and issues that
  // operation again after the rollback.
  reg  [ 1:0] flight_reg;
  reg  [ 1:0] compare_reg;
  reg         again_reg;
  reg         halt_reg;
  reg         eq_reg;

  reg  [15:0] commits_reg;
  reg         last_ok_reg;
  reg         failed_reg;
  reg         opened_reg;
  reg         clear_req_reg;
  reg         cleared_reg;  // the clear has run
  reg         stopped_reg;

  wire        flush = job_ready || (op_retry && !retry_one) || op_abort || stop;
  wire        commit = op_commit && (flight_reg != 2'd0) && !halt_reg && !alarm_valid && !flush;
  wire        fresh = op_issue && !again_reg;
  wire        issue_compare = (op_desc[`LKB_OP_CODE] == `LKB_OP_CMP);
  wire        commit_pass = commit && compare_reg[0] && eq_reg;
  wire        commit_fail = commit && compare_reg[0] && !eq_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      flight_reg    <= 2'd0;
      compare_reg   <= 2'd0;
      again_reg     <= 1'b0;
      halt_reg      <= 1'b0;
      eq_reg        <= 1'b0;
      commits_reg   <= 16'd0;
      last_ok_reg   <= 1'b0;
      failed_reg    <= 1'b0;
      opened_reg    <= 1'b0;
      clear_req_reg <= 1'b0;
      cleared_reg   <= 1'b0;
      stopped_reg   <= 1'b0;
    end else begin
      // Alarm pending
      if (flush) halt_reg <= 1'b0;
      else if (alarm_valid) halt_reg <= 1'b1;

      // Operations in flight, oldest first. After a retry of one chain the next issue
      // is that operation again and keeps its place.
      if (flush) begin
        flight_reg <= 2'd0;
        again_reg  <= 1'b0;
      end else begin
        flight_reg <= flight_reg - {1'b0, commit} + {1'b0, fresh};
        if (op_retry && retry_one && (flight_reg != 2'd0)) again_reg <= 1'b1;
        else if (op_issue) again_reg <= 1'b0;
        if (commit) compare_reg[0] <= compare_reg[1];
        if (fresh && ((flight_reg == 2'd0) || (commit && (flight_reg == 2'd1))))
          compare_reg[0] <= issue_compare;
        else if (fresh) compare_reg[1] <= issue_compare;
      end

      // The flag of the last result reported since the last issue
      if (op_issue) eq_reg <= 1'b0;
      else if (fadd_done) eq_reg <= flag_eq;

      // Job history
      if (job_ready) begin
        commits_reg   <= 16'd0;
        last_ok_reg   <= 1'b0;
        failed_reg    <= 1'b0;
        opened_reg    <= 1'b0;
        clear_req_reg <= 1'b0;
        cleared_reg   <= 1'b0;
        stopped_reg   <= 1'b0;
      end else begin
        if (commit) begin
          commits_reg <= commits_reg + 16'd1;
          last_ok_reg <= commit_pass;
        end
        if (commit_fail) failed_reg <= 1'b1;
        if (slot_open) opened_reg <= 1'b1;
        if (clr_req) clear_req_reg <= 1'b1;
        if (clear_req_reg && clr_busy) cleared_reg <= 1'b1;
        if (stop) stopped_reg <= 1'b1;
      end
    end
  end

  // Property bodies
  wire p_open_verified = !slot_open || last_ok_reg;
  wire p_open_no_fail = !slot_open || !failed_reg;
  wire p_open_count = !slot_open || (commits_reg == expected_ops);
  wire p_fail_status = !(cpl_valid && failed_reg) || (cpl_status == `LKB_STAT_VERIFY) ||
      (stopped_reg && (cpl_status == `LKB_STAT_CANCEL));
  wire p_fail_cleared = !(cpl_valid && (cpl_status != `LKB_STAT_OK)) ||
      (cleared_reg && !clr_busy && !opened_reg) || stopped_reg;
  wire p_ok_opened = !(cpl_valid && (cpl_status == `LKB_STAT_OK)) ||
      (opened_reg && !clear_req_reg && !failed_reg);

`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      if (Sel == 0 || Sel == 1) f_open_verified : assert (p_open_verified);
      if (Sel == 0 || Sel == 2) f_open_no_fail : assert (p_open_no_fail);
      if (Sel == 0 || Sel == 3) f_open_count : assert (p_open_count);
      if (Sel == 0 || Sel == 4) f_fail_status : assert (p_fail_status);
      if (Sel == 0 || Sel == 5) f_fail_cleared : assert (p_fail_cleared);
      if (Sel == 0 || Sel == 6) f_ok_opened : assert (p_ok_opened);
    end
  end
`else
  a_open_verified :
  assert property (@(posedge clk) disable iff (!rst_n) p_open_verified);
  a_open_no_fail :
  assert property (@(posedge clk) disable iff (!rst_n) p_open_no_fail);
  a_open_count :
  assert property (@(posedge clk) disable iff (!rst_n) p_open_count);
  a_fail_status :
  assert property (@(posedge clk) disable iff (!rst_n) p_fail_status);
  a_fail_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) p_fail_cleared);
  a_ok_opened :
  assert property (@(posedge clk) disable iff (!rst_n) p_ok_opened);

  // The one assumption of the proof about lkb_fmgr: a commit never shares its cycle
  // with a retry or an abort
  a_one_decision :
  assert property (@(posedge clk) disable iff (!rst_n) op_commit |-> !op_retry && !op_abort);

  // The harness's slot clear is busy from the cycle after the request. In lkb_top a sweep
  // takes the clear over instead.
  a_clear_starts :
  assert property (@(posedge clk) disable iff (!rst_n) clr_req |=> clr_busy || sweep_busy);

  c_open :
  cover property (@(posedge clk) disable iff (!rst_n) slot_open);
  c_verify_fail :
  cover property (@(posedge clk) disable iff (!rst_n) commit_fail);
  c_retry_one :
  cover property (@(posedge clk) disable iff (!rst_n) op_retry && retry_one);
`endif

endmodule

bind lkb_seq lkb_formal_mirror_chk u_formal_mirror_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .job_ready   (job_ready),
    .cpl_valid   (cpl_valid),
    .cpl_status  (cpl_status),
    .slot_open   (slot_open),
    .op_issue    (op_issue),
    .op_desc     (op_desc),
    .fadd_done   (fadd_done),
    .flag_eq     (flag_eq),
    .op_commit   (op_commit),
    .op_retry    (op_retry),
    .retry_one   (retry_one),
    .op_abort    (op_abort),
    .stop        (stop),
    .alarm_valid (alarm_valid),
    .clr_req     (clr_req),
    .clr_busy    (clr_busy),
    .sweep_busy  (sweep_busy),
    .expected_ops(len_expc)
);
