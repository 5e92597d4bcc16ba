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
    input wire [   `LKB_LEN_W-1:0] len_a,
    input wire [   `LKB_LEN_W-1:0] len_b,
    input wire [   `LKB_LEN_W-1:0] len_n,
    input wire                     ready,
    input wire                     flush,
    input wire                     idle,
    input wire [              3:0] rd_req,
    input wire [4*`LKB_BANK_W-1:0] rd_bank,
    input wire                     res_valid,
    input wire                     res_first,
    input wire                     res_last,
    input wire                     q_valid,
    input wire                     qf_valid,
    input wire                     alarm_valid,
    input wire                     phase,
    input wire                     chain,
    input wire                     run,
    input wire [        RING_AW:0] ring_count,
    input wire [              2:0] a_count,
    input wire [              2:0] b_count,
    input wire [              2:0] nt_count,
    input wire [              2:0] n_count,
    input wire [       NUM_PE-1:0] retired_mask
);

  wire [`LKB_OPC_W-1:0] opc = op_code;
  localparam [RING_AW:0] RING_FULL = RING_DEPTH[RING_AW:0];
  wire array_op = (opc == `LKB_OP_MM) || (opc == `LKB_OP_PROD) || (opc == `LKB_OP_PRODNT);

  // Issue only while ready, and at least one PE stays in the ring
  a_issue_ready :
  assert property (@(posedge clk) disable iff (!rst_n) op_issue && array_op |-> ready);
  a_one_active :
  assert property (@(posedge clk) disable iff (!rst_n) run |-> !(&retired_mask));

  // Result stream flags
  a_first_valid :
  assert property (@(posedge clk) disable iff (!rst_n) res_first |-> res_valid);
  a_last_valid :
  assert property (@(posedge clk) disable iff (!rst_n) res_last |-> res_valid);
  a_stream_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !run |-> !res_valid);

  // Nothing leaves after a flush
  a_flush_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush |=> !res_valid && !q_valid && !qf_valid && !alarm_valid);

  // Lengths outside the contract raise ARR_CTL two cycles after the issue
  wire product_op = (opc == `LKB_OP_PROD) || (opc == `LKB_OP_PRODNT);
  wire len_bad = (len_a == 0) || (int'(len_a) > MAX_WORDS + 2) ||
      (product_op && ((len_b == 0) || (int'(len_b) > MAX_WORDS + 1))) ||
      (!product_op && ((len_n == 0) || (int'(len_n) > MAX_WORDS)));
  a_len_alarm :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_issue && array_op && ready && len_bad && !flush ##1 !flush |=> alarm_valid);

  // Stream phases and one row per bank per cycle
  a_phase_b :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req[`LKB_RD_ARR_B] |-> phase == chain);
  a_phase_nt :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req[`LKB_RD_ARR_NT] |-> phase == chain);
  a_phase_a :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req[`LKB_RD_ARR_A] |-> phase != chain);
  a_phase_n :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req[`LKB_RD_ARR_N] |-> phase != chain);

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

  // Buffers stay within their depth
  a_ring_depth :
  assert property (@(posedge clk) disable iff (!rst_n) ring_count <= RING_FULL);
  a_fifo_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      a_count <= 3'd4 && b_count <= 3'd4 && nt_count <= 3'd4 && n_count <= 3'd4);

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

  // Ready implies idle
  a_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ready |-> idle);

  // Every alarm belongs to a running operation
  a_alarm_run :
  assert property (@(posedge clk) disable iff (!rst_n) alarm_valid |-> $past(run));

  c_result_last :
  cover property (@(posedge clk) disable iff (!rst_n) res_last);

endmodule

bind lkb_mmarray lkb_mmarray_chk #(
    .NUM_PE    (NUM_PE),
    .MAX_WORDS (MAX_WORDS),
    .RING_DEPTH(RING_DEPTH),
    .RING_AW   (RING_AW)
) u_mmarray_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .op_issue    (op_issue),
    .op_code     (op_desc[`LKB_OP_CODE]),
    .len_a       (op_desc[`LKB_OP_LEN_A]),
    .len_b       (op_desc[`LKB_OP_LEN_B]),
    .len_n       (op_desc[`LKB_OP_LEN_N]),
    .ready       (ready),
    .flush       (flush),
    .idle        (idle),
    .rd_req      (rd_req),
    .rd_bank     (rd_bank),
    .res_valid   (res_valid),
    .res_first   (res_first),
    .res_last    (res_last),
    .q_valid     (q_valid),
    .qf_valid    (qf_valid),
    .alarm_valid (alarm_valid),
    .phase       (phase_reg),
    .chain       (chain_reg),
    .run         (run),
    .ring_count  (ring_count_reg),
    .a_count     (a_count_reg),
    .b_count     (fq_count_reg),
    .nt_count    (nq_count_reg),
    .n_count     (xq_count_reg),
    .retired_mask(retired_mask)
);
