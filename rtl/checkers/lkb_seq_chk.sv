// Protocol assertions of lkb_seq

`include "lkb_defs.vh"

module lkb_seq_chk (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   job_valid,
    input wire                   job_ready,
    input wire                   sweep_busy,
    input wire                   stop,
    input wire                   busy,
    input wire                   cpl_valid,
    input wire [`LKB_STAT_W-1:0] cpl_status,
    input wire                   job_end,
    input wire                   job_start,
    input wire                   tags_clear,
    input wire                   slot_open,
    input wire                   slot_close,
    input wire                   op_issue,
    input wire [ `LKB_OPC_W-1:0] op_code,
    input wire                   op_chain,
    input wire [`LKB_OPND_W-1:0] op_src_a,
    input wire [`LKB_OPND_W-1:0] op_src_b,
    input wire [`LKB_OPND_W-1:0] op_dst,
    input wire                   arr_ready,
    input wire                   fadd_ready,
    input wire                   op_commit,
    input wire                   op_retry,
    input wire                   retry_one,
    input wire                   op_abort,
    input wire                   rd_req,
    input wire                   clr_req,
    input wire                   alarm_valid
);

  // Operations in flight, from issue to commit, retry or abort. After a retry of one
  // chain the next issue is that operation again and stays in its place.
  reg [1:0] inflight_reg;
  reg alarmed_reg;
  reg again_reg;
  wire again = op_issue && again_reg;
  wire fresh = op_issue && !again_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      inflight_reg <= 2'd0;
      alarmed_reg  <= 1'b0;
      again_reg    <= 1'b0;
    end else begin
      if ((op_retry && !retry_one) || op_abort || alarm_valid || stop || !busy) again_reg <= 1'b0;
      else if (op_retry && retry_one) again_reg <= 1'b1;
      else if (op_issue) again_reg <= 1'b0;
      if ((op_retry && !retry_one) || op_abort || alarm_valid || stop || !busy)
        inflight_reg <= 2'd0;
      else inflight_reg <= inflight_reg + {1'b0, fresh} - {1'b0, op_commit};
      if (job_start) alarmed_reg <= 1'b0;
      else if (alarm_valid) alarmed_reg <= 1'b1;
    end
  end

  wire [3:0] code = op_code;
  wire [`LKB_BANK_W-1:0] op_bank_a = op_src_a[`LKB_OPND_BANK];
  wire [`LKB_BANK_W-1:0] op_bank_b = op_src_b[`LKB_OPND_BANK];
  wire [`LKB_BANK_W-1:0] op_bank_d = op_dst[`LKB_OPND_BANK];
  wire is_array = (code == `LKB_OP_MM) || (code == `LKB_OP_PROD) || (code == `LKB_OP_PRODNT);

  // Previous cycle out of reset
  logic past_valid;
  always_ff @(posedge clk) begin
    if (!rst_n) past_valid <= 1'b0;
    else past_valid <= 1'b1;
  end

  // Opcode and chain of the operations in flight, oldest first
  reg first_mm_reg;
  reg first_chain_reg;
  reg second_mm_reg;
  reg second_chain_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      first_mm_reg     <= 1'b0;
      first_chain_reg  <= 1'b0;
      second_mm_reg    <= 1'b0;
      second_chain_reg <= 1'b0;
    end else begin
      if (op_commit) begin
        first_mm_reg    <= second_mm_reg;
        first_chain_reg <= second_chain_reg;
      end
      if (fresh && ((inflight_reg == 2'd0) || op_commit)) begin
        first_mm_reg    <= (code == `LKB_OP_MM);
        first_chain_reg <= op_chain;
      end else if (fresh) begin
        second_mm_reg    <= (code == `LKB_OP_MM);
        second_chain_reg <= op_chain;
      end
    end
  end

  // Output region write, read-back and compare, followed in commit order
  wire reads_a = (code != `LKB_OP_CLEAR) && (code != `LKB_OP_POW2);
  wire reads_b = is_array || (code == `LKB_OP_ADD) || (code == `LKB_OP_SUB) ||
      (code == `LKB_OP_CMP) || (code == `LKB_OP_MSUB);
  wire [2:0] issue_kind = {
    code == `LKB_OP_CMP,
    (reads_a && (op_bank_a == `LKB_BANK_HB)) || (reads_b && (op_bank_b == `LKB_BANK_HB)),
    (code != `LKB_OP_CMP) && (op_bank_d == `LKB_BANK_HB)
  };
  reg [2:0] kind_first_reg;
  reg [2:0] kind_second_reg;
  reg out_written_reg;
  reg out_read_reg;
  reg out_checked_reg;
  wire [2:0] commit_kind = kind_first_reg;
  wire read_now = out_read_reg || (commit_kind[1] && out_written_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      kind_first_reg  <= 3'd0;
      kind_second_reg <= 3'd0;
      out_written_reg <= 1'b0;
      out_read_reg    <= 1'b0;
      out_checked_reg <= 1'b0;
    end else begin
      if (op_commit) kind_first_reg <= kind_second_reg;
      if (fresh && ((inflight_reg == 2'd0) || op_commit)) kind_first_reg <= issue_kind;
      else if (fresh) kind_second_reg <= issue_kind;

      if (job_start) begin
        out_written_reg <= 1'b0;
        out_read_reg    <= 1'b0;
        out_checked_reg <= 1'b0;
      end else if (op_commit && !op_retry && !op_abort) begin
        if (commit_kind[0]) begin
          out_written_reg <= 1'b1;
          out_read_reg    <= 1'b0;
          out_checked_reg <= 1'b0;
        end else begin
          out_read_reg <= read_now;
          if (commit_kind[2] && read_now) out_checked_reg <= 1'b1;
        end
      end
    end
  end

  // Job handshake
  a_take_hold :
  assert property (@(posedge clk) disable iff (!rst_n) job_ready |-> job_valid && !sweep_busy && !busy);
  a_take_pulses :
  assert property (@(posedge clk) disable iff (!rst_n) job_ready |-> job_start && tags_clear && slot_close);
  a_take_busy :
  assert property (@(posedge clk) disable iff (!rst_n) job_ready |=> busy);
  a_cpl_end :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> job_end && busy);
  a_cpl_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |=> !busy);

  // Release only just before an OK completion
  a_open_then_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_open |=> cpl_valid && (cpl_status == `LKB_STAT_OK));
  a_ok_after_open :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      cpl_valid && (cpl_status == `LKB_STAT_OK) |-> $past(
      slot_open
  ));
  a_open_read_back :
  assert property (@(posedge clk) disable iff (!rst_n) slot_open |-> out_checked_reg);
  a_no_open_on_stop :
  assert property (@(posedge clk) disable iff (!rst_n) stop |-> !slot_open && !op_issue);

  // Issue rules
  a_issue_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_issue |-> (is_array ? arr_ready : fadd_ready));
  a_two_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) fresh |-> inflight_reg < 2'd2);
  a_again_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) again |-> inflight_reg != 2'd0);
  a_pair_second :
  assert property (@(posedge clk) disable iff (!rst_n)
      fresh && (inflight_reg != 2'd0) && !op_commit |->
      (code == `LKB_OP_MM) && first_mm_reg && (op_chain != first_chain_reg));
  a_issue_busy :
  assert property (@(posedge clk) disable iff (!rst_n) op_issue |-> busy);
  a_no_nop :
  assert property (@(posedge clk) disable iff (!rst_n) op_issue |-> code != `LKB_OP_NOP);

  // Exponent reads never meet an operation on HB
  wire first_hb = (inflight_reg != 2'd0) && (kind_first_reg[1] || kind_first_reg[0]);
  wire second_hb = (inflight_reg == 2'd2) && (kind_second_reg[1] || kind_second_reg[0]);
  a_eread_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req |-> !first_hb && !second_hb && !(op_issue && (issue_kind[1] || issue_kind[0])));

  // The output is cleared only on a failed ending
  a_clear_not_ok :
  assert property (@(posedge clk) disable iff (!rst_n) clr_req |-> busy && !slot_open);

  // Only the bank of each operand is needed here
  wire unused_bits = &{
    1'b0,
    op_src_a[`LKB_OPND_ADDR],
    op_src_a[`LKB_OPND_SLOT],
    op_src_b[`LKB_OPND_ADDR],
    op_src_b[`LKB_OPND_SLOT],
    op_dst[`LKB_OPND_ADDR],
    op_dst[`LKB_OPND_SLOT]
  };

  // Reachability
  c_ok :
  cover property (@(posedge clk) cpl_valid && (cpl_status == `LKB_STAT_OK));
  c_verify :
  cover property (@(posedge clk) cpl_valid && (cpl_status == `LKB_STAT_VERIFY));
  c_cancel :
  cover property (@(posedge clk) cpl_valid && (cpl_status == `LKB_STAT_CANCEL));
  c_retry :
  cover property (@(posedge clk) op_retry && alarmed_reg);

endmodule

bind lkb_seq lkb_seq_chk u_seq_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .job_valid  (job_valid),
    .job_ready  (job_ready),
    .sweep_busy (sweep_busy),
    .stop       (stop),
    .busy       (busy),
    .cpl_valid  (cpl_valid),
    .cpl_status (cpl_status),
    .job_end    (job_end),
    .job_start  (job_start),
    .tags_clear (tags_clear),
    .slot_open  (slot_open),
    .slot_close (slot_close),
    .op_issue   (op_issue),
    .op_code    (op_desc[`LKB_OP_CODE]),
    .op_chain   (op_desc[`LKB_OP_CHAIN]),
    .op_src_a   (op_desc[`LKB_OP_SRC_A]),
    .op_src_b   (op_desc[`LKB_OP_SRC_B]),
    .op_dst     (op_desc[`LKB_OP_DST]),
    .arr_ready  (arr_ready),
    .fadd_ready (fadd_ready),
    .op_commit  (op_commit),
    .op_retry   (op_retry),
    .retry_one  (retry_one),
    .op_abort   (op_abort),
    .rd_req     (rd_req),
    .clr_req    (clr_req),
    .alarm_valid(alarm_valid)
);
