// Assertions for lkb_fadd

`include "lkb_defs.vh"

module lkb_fadd_chk (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     op_issue,
    input logic [    `LKB_OP_W-1:0] op_desc,
    input logic                     ready,
    input logic                     flush,
    input logic                     idle,
    input logic [              2:0] rd_req,
    input logic [3*`LKB_BANK_W-1:0] rd_bank,
    input logic                     wr_req,
    input logic [  `LKB_BANK_W-1:0] wr_bank,
    input logic [  `LKB_SIDE_W-1:0] wr_side,
    input logic                     res_valid,
    input logic                     res_chain,
    input logic                     res_first,
    input logic                     res_last,
    input logic                     done,
    input logic                     flag_lt,
    input logic                     flag_eq,
    input logic                     flag_neg,
    input logic [   `LKB_RES_W-1:0] vec_high,
    input logic                     vec_branch,
    input logic                     alarm_valid,
    input logic [ `LKB_ALARM_W-1:0] alarm,
    input logic                     phase,
    input logic [              2:0] state,
    input logic [              1:0] pend_valid
);

  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_RUN = 3'd3;

  logic [`LKB_OPC_W-1:0] issue_opc;
  logic                  issue_vector;
  logic                  stream_open;
  logic                  stream_chain;
  int                    flush_wait;

  assign issue_opc = op_desc[`LKB_OP_CODE];
  assign issue_vector = (issue_opc >= `LKB_OP_ADD) && (issue_opc <= `LKB_OP_POW2);

  // Previous cycle out of reset
  logic past_valid;
  always_ff @(posedge clk) begin
    if (!rst_n) past_valid <= 1'b0;
    else past_valid <= 1'b1;
  end

  // Open result stream and cycles since a flush while not idle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_open  <= 1'b0;
      stream_chain <= 1'b0;
      flush_wait   <= 0;
    end else begin
      if (flush) stream_open <= 1'b0;
      else if (res_valid && res_first && !res_last) begin
        stream_open  <= 1'b1;
        stream_chain <= res_chain;
      end else if (res_valid && res_last) stream_open <= 1'b0;
      if (flush) flush_wait <= 1;
      else if (flush_wait != 0 && !idle) flush_wait <= flush_wait + 1;
      else flush_wait <= 0;
    end
  end

  // Read phases
  a_phase_a :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req[0] |-> !phase);
  a_phase_bn :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_req[1] || rd_req[2]) |-> phase);
  a_n_from_md :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req[2] |-> rd_bank[2*`LKB_BANK_W+:`LKB_BANK_W] == `LKB_BANK_MD);

  // An operation never writes a bank it reads in the same cycle
  a_write_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req |-> !(rd_req[0] && rd_bank[0+:`LKB_BANK_W] == wr_bank) &&
                 !(rd_req[1] && rd_bank[`LKB_BANK_W+:`LKB_BANK_W] == wr_bank) &&
                 !(rd_req[2] && rd_bank[2*`LKB_BANK_W+:`LKB_BANK_W] == wr_bank));
  a_write_mask :
  assert property (@(posedge clk) disable iff (!rst_n) wr_req |-> wr_side[`LKB_SIDE_WMASK] != 2'b00);

  // Issue and ready
  a_vector_issue_ready :
  assert property (@(posedge clk) disable iff (!rst_n) op_issue && issue_vector |-> ready);
  a_ready_pending :
  assert property (@(posedge clk) disable iff (!rst_n) pend_valid != 2'b00 |-> !ready);

  // The array result stream never meets a running vector operation, starts
  // only for a pending result and keeps its chain to the last word
  a_res_no_clash :
  assert property (@(posedge clk) disable iff (!rst_n || flush) res_valid |-> state == ST_IDLE);
  a_res_pending :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      res_valid && res_first |-> pend_valid[res_chain]);
  a_res_one_chain :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      res_valid && stream_open |-> !res_first && res_chain == stream_chain);

  // Flags hold from done until the next operation runs
  a_flags_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) state == ST_IDLE && $past(
      state
  ) == ST_IDLE |-> $stable(
      {flag_lt, flag_eq, flag_neg}
  ));

  // The prediction inputs of lkb_resid hold from done until the next operation
  a_high_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) state == ST_IDLE && $past(
      state
  ) == ST_IDLE |-> $stable(
      {vec_high, vec_branch}
  ));

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);
  a_alarm_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      alarm_valid |-> alarm[`LKB_AL_SRC] == `LKB_ASRC_FADD);
  a_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n) flush_wait <= 40);

  // Every vector operation reaches its word pass
  c_run :
  cover property (@(posedge clk) disable iff (!rst_n) state == ST_RUN);

endmodule

bind lkb_fadd_core lkb_fadd_chk u_fadd_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .op_issue   (op_issue),
    .op_desc    (op_desc),
    .ready      (ready),
    .flush      (flush),
    .idle       (idle),
    .rd_req     (rd_req),
    .rd_bank    (rd_bank),
    .wr_req     (wr_req),
    .wr_bank    (wr_bank),
    .wr_side    (wr_side),
    .res_valid  (res_valid),
    .res_chain  (res_chain),
    .res_first  (res_first),
    .res_last   (res_last),
    .done       (done),
    .flag_lt    (flag_lt),
    .flag_eq    (flag_eq),
    .flag_neg   (flag_neg),
    .vec_high   (vec_high),
    .vec_branch (vec_branch),
    .alarm_valid(alarm_valid),
    .alarm      (alarm),
    .phase      (phase_reg),
    .state      (state_reg),
    .pend_valid (u_pend.pend_valid_reg)
);
