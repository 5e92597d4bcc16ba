// Release-gating properties of lkb_seq, with the datapath handshake it relies on

`include "lkb_defs.vh"

module lkb_seq_props (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   job_ready,
    input logic                   cpl_valid,
    input logic [`LKB_STAT_W-1:0] cpl_status,
    input logic                   slot_open,
    input logic                   op_issue,
    input logic [  `LKB_OP_W-1:0] op_desc,
    input logic                   arr_ready,
    input logic                   fadd_ready,
    input logic                   fadd_done,
    input logic                   flag_eq,
    input logic                   op_commit,
    input logic                   op_retry,
    input logic                   op_abort,
    input logic                   stop,
    input logic                   alarm_valid,
    input logic                   clr_req,
    input logic                   clr_busy,
    input logic [           15:0] expected_ops
);

  // One property per proof task, all of them in simulation
`ifdef FV_SEL
  localparam int Sel = `FV_SEL;
`else
  localparam int Sel = 0;
`endif

  // Operations in flight as the fault manager sees them, oldest first
  logic [ 1:0] flight_reg;
  logic [ 1:0] vector_reg;
  logic [ 1:0] compare_reg;
  logic        done0_reg;
  logic        eq0_reg;
  logic        halt_reg;
  logic        flush;
  logic        commit;
  logic        issue_vector;
  logic        issue_compare;

  // History of the running job
  logic [15:0] commits_reg;
  logic        compare_ok_reg;
  logic        opened_reg;
  logic        clear_req_reg;
  logic        clear_busy_reg;
  logic        stopped_reg;

  assign flush = job_ready || op_retry || op_abort || stop;
  assign commit = op_commit && (flight_reg != 2'd0) && !flush;
  assign issue_vector = (op_desc[`LKB_OP_CODE] != `LKB_OP_MM) &&
      (op_desc[`LKB_OP_CODE] != `LKB_OP_PROD) && (op_desc[`LKB_OP_CODE] != `LKB_OP_PRODNT);
  assign issue_compare = (op_desc[`LKB_OP_CODE] == `LKB_OP_CMP);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_reg     <= 2'd0;
      vector_reg     <= 2'd0;
      compare_reg    <= 2'd0;
      done0_reg      <= 1'b0;
      eq0_reg        <= 1'b0;
      halt_reg       <= 1'b0;
      commits_reg    <= 16'd0;
      compare_ok_reg <= 1'b0;
      opened_reg     <= 1'b0;
      clear_req_reg  <= 1'b0;
      clear_busy_reg <= 1'b0;
      stopped_reg    <= 1'b0;
    end else begin
      if (alarm_valid) halt_reg <= 1'b1;
      else if (op_retry || op_abort || stop) halt_reg <= 1'b0;

      // In-flight queue
      if (flush) begin
        flight_reg <= 2'd0;
        done0_reg  <= 1'b0;
      end else begin
        flight_reg <= flight_reg - {1'b0, commit} + {1'b0, op_issue};
        if (commit) begin
          vector_reg[0]  <= vector_reg[1];
          compare_reg[0] <= compare_reg[1];
          done0_reg      <= 1'b0;
        end else if (fadd_done) begin
          done0_reg <= 1'b1;
          eq0_reg   <= flag_eq;
        end
        if (op_issue && ((flight_reg == 2'd0) || commit)) begin
          vector_reg[0]  <= issue_vector;
          compare_reg[0] <= issue_compare;
        end else if (op_issue) begin
          vector_reg[1]  <= issue_vector;
          compare_reg[1] <= issue_compare;
        end
      end

      // Job history
      if (job_ready) begin
        commits_reg    <= 16'd0;
        compare_ok_reg <= 1'b0;
        opened_reg     <= 1'b0;
        clear_req_reg  <= 1'b0;
        clear_busy_reg <= 1'b0;
        stopped_reg    <= 1'b0;
      end else begin
        if (commit) begin
          commits_reg    <= commits_reg + 16'd1;
          compare_ok_reg <= compare_reg[0] && done0_reg && eq0_reg;
        end
        if (slot_open) opened_reg <= 1'b1;
        if (clr_req) clear_req_reg <= 1'b1;
        if (clear_req_reg && clr_busy) clear_busy_reg <= 1'b1;
        if (stop) stopped_reg <= 1'b1;
      end
    end
  end

  // Datapath handshake: one result per vector operation before its commit, and no
  // commit of a flushed operation or after an alarm until the retry or abort
  logic h_done;
  logic h_commit;
  assign h_done = !fadd_done || ((flight_reg != 2'd0) && vector_reg[0] && !done0_reg && !flush);
  assign h_commit = !op_commit ||
      ((flight_reg != 2'd0) && !flush && !halt_reg && !alarm_valid && (!vector_reg[0] || done0_reg));

  // Property bodies
  logic p_open_gated;
  logic p_fail_cleared;
  logic p_ok_opened;

  assign p_open_gated = !slot_open || (compare_ok_reg && (commits_reg == expected_ops));
  assign p_fail_cleared = !(cpl_valid && (cpl_status != `LKB_STAT_OK)) ||
      (clear_busy_reg && !clr_busy && !opened_reg) || stopped_reg;
  assign p_ok_opened = !(cpl_valid && (cpl_status == `LKB_STAT_OK)) || (opened_reg && !clear_req_reg);

`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      assume (h_done);
      assume (h_commit);
      if (Sel == 0 || Sel == 1) f_open_gated : assert (p_open_gated);
      if (Sel == 0 || Sel == 2) f_fail_cleared : assert (p_fail_cleared);
      if (Sel == 0 || Sel == 3) f_ok_opened : assert (p_ok_opened);
      // Reachability, written as assertions that are expected to fail. The search
      // for an opening runs without retries, aborts, stops or stalls to keep it short.
      if (Sel == 4) assume (!op_retry && !op_abort && !stop && arr_ready && fadd_ready);
      if (Sel == 4) f_reach_open : assert (!slot_open);
      if (Sel == 5)
        f_reach_fail : assert (!(cpl_valid && (cpl_status != `LKB_STAT_OK) && !stopped_reg));
    end
  end
`else
  // The same properties as concurrent assertions for Verilator
  a_open_gated :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_open |-> compare_ok_reg && (commits_reg == expected_ops));
  a_fail_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && (cpl_status != `LKB_STAT_OK) && !stopped_reg |->
      clear_busy_reg && !clr_busy && !opened_reg);
  a_ok_opened :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && (cpl_status == `LKB_STAT_OK) |-> opened_reg && !clear_req_reg);

  c_open :
  cover property (@(posedge clk) disable iff (!rst_n) slot_open);
  c_fail :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && (cpl_status != `LKB_STAT_OK) && !stopped_reg);
`endif

endmodule

bind lkb_seq lkb_seq_props u_seq_props (
    .clk         (clk),
    .rst_n       (rst_n),
    .job_ready   (job_ready),
    .cpl_valid   (cpl_valid),
    .cpl_status  (cpl_status),
    .slot_open   (slot_open),
    .op_issue    (op_issue),
    .op_desc     (op_desc),
    .arr_ready   (arr_ready),
    .fadd_ready  (fadd_ready),
    .fadd_done   (fadd_done),
    .flag_eq     (flag_eq),
    .op_commit   (op_commit),
    .op_retry    (op_retry),
    .op_abort    (op_abort),
    .stop        (stop),
    .alarm_valid (alarm_valid),
    .clr_req     (clr_req),
    .clr_busy    (clr_busy),
    .expected_ops(len_expc)
);
