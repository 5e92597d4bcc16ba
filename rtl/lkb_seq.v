// Job sequencer
//
// We check a job, run it as a short program and release or clear its output. The
// step engine in lkb_seq_step runs ahead of the datapath, so the next operation is
// ready when its predecessor commits and goes out in the cycle after. An MM may join
// an MM of the other chain in flight, and every commit, retry and abort is followed
// here in issue order. A retry of one chain alone issues that chain's operation again
// from its saved descriptor and leaves the step engine where it is.

`include "lkb_defs.vh"

module lkb_seq #(
    parameter MAX_WORDS = `LKB_MAX_WORDS
) (
    input wire clk,
    input wire rst_n,

    // Job in, completion out
    input  wire                     job_valid,
    input  wire [   `LKB_JOB_W-1:0] job_desc,
    output wire                     job_ready,
    output wire                     cpl_valid,
    output wire [   `LKB_TAG_W-1:0] cpl_tag,
    output wire [  `LKB_STAT_W-1:0] cpl_status,
    output wire [   `LKB_CYC_W-1:0] cpl_cycles,
    output wire                     busy,
    output wire                     stop_cancels,
    output wire [   `LKB_TAG_W-1:0] cur_tag,
    output wire [ `LKB_KSLOT_W-1:0] kslot,
    output wire [`LKB_IOSLOT_W-1:0] ioslot,
    output wire                     slot_open,
    output wire                     slot_close,
    output wire [`LKB_IOSLOT_W-1:0] slot_index,
    output wire                     mul_cyc_valid,
    output wire [   `LKB_CYC_W-1:0] mul_cyc,

    // Operation issue and end
    output wire                 op_issue,
    output wire [`LKB_OP_W-1:0] op_desc,
    input  wire                 arr_ready,
    input  wire                 fadd_ready,
    input  wire                 fadd_done,
    input  wire                 flag_lt,
    input  wire                 flag_eq,
    input  wire                 flag_neg,
    input  wire                 op_commit,
    input  wire                 op_retry,
    input  wire                 op_abort,
    input  wire                 commit_chain,
    input  wire                 retry_one,
    input  wire                 stop,
    output wire                 tags_clear,
    output wire                 job_start,
    output wire                 job_end,

    // SEQ_E read port
    output wire                    rd_req,
    output wire [ `LKB_BANK_W-1:0] rd_bank,
    output wire [  `LKB_ROW_W-1:0] rd_row,
    output wire [ `LKB_SIDE_W-1:0] rd_side,
    input  wire                    rd_valid,
    input  wire [`LKB_DWORD_W-1:0] rd_data,

    // Output slot clear
    output wire                   clr_req,
    output wire [`LKB_BANK_W-1:0] clr_bank,
    output wire [ `LKB_ROW_W-1:0] clr_row,
    output wire [ `LKB_LEN_W-1:0] clr_rows,
    input  wire                   clr_busy,
    input  wire                   sweep_busy,

    output wire                    alarm_valid,
    output wire [`LKB_ALARM_W-1:0] alarm
);

  // States, Hamming distance 3 or more between any two codes
  localparam [6:0] S_IDLE = 7'b1101001;
  localparam [6:0] S_CHK = 7'b0101010;
  localparam [6:0] S_PREP = 7'b1000011;
  localparam [6:0] S_ISSUE = 7'b1001100;
  localparam [6:0] S_EREAD = 7'b1100110;
  localparam [6:0] S_HALT = 7'b0001111;
  localparam [6:0] S_CLEAR = 7'b1110000;
  localparam [6:0] S_CLRW = 7'b0011001;
  localparam [6:0] S_OPEN = 7'b1011010;
  localparam [6:0] S_DONE = 7'b0110011;

  // Alarm reasons in the detail field
  localparam [3:0] AR_COUNT = 4'd1;
  localparam [3:0] AR_LEN = 4'd2;
  localparam [3:0] AR_WIN = 4'd3;
  localparam [3:0] AR_STATE = 4'd4;
  localparam [3:0] AR_OPS = 4'd5;
  localparam [3:0] AR_CKPT = 4'd6;
  localparam [3:0] AR_CHAIN = 4'd7;
  localparam [3:0] AR_UCODE = 4'd8;
  localparam [3:0] AR_FRAME = 4'd9;
  localparam [3:0] AR_DESC = 4'd10;
  localparam [3:0] AR_FLIGHT = 4'd11;

  // Output region
  localparam [`LKB_ROW_W-1:0] ROW_OFF_OUT = 11'd128;
  localparam [`LKB_LEN_W-1:0] OUT_ROWS = 8'd64;

  localparam BW = `LKB_BITS_W;
  localparam LW = `LKB_LEN_W;
  localparam NWW = 11;
  localparam DW = 9;
  localparam IW = `LKB_JOBOP_W + `LKB_IOSLOT_W + `LKB_KSLOT_W + `LKB_TAG_W;
  localparam JW = 1 + `LKB_STAT_W + IW;
  localparam ENTRY_W = 9;

  // Registers
  (* fsm_encoding = "none" *) reg [6:0] state_reg;
  reg [6:0] state_next;

  reg [15:0] opcnt_next;
  reg opcnt_load;

  // Prepared operation and the operations in flight, oldest first
  reg [`LKB_OP_W-1:0] desc_reg;
  reg [`LKB_OP_W-1:0] desc_next;
  reg [1:0] inflight_reg;
  reg [1:0] inflight_b_reg;
  reg [1:0] fl_chain_reg;
  reg [1:0] fl_mm_reg;
  reg [1:0] fl_veri_reg;
  reg [1:0] fl_veri_b_reg;
  reg [1:0] fl_hb_reg;
  reg [5:0] fl_dst0_reg;
  reg [5:0] fl_dst1_reg;
  reg [1:0] fl_chain_next;
  reg [1:0] fl_mm_next;
  reg [1:0] fl_hb_next;
  reg [5:0] fl_dst0_next;
  reg [5:0] fl_dst1_next;

  // Descriptors in flight with parity, for a retry of one chain
  reg [`LKB_OP_W-1:0] fl_desc0_reg;
  reg [`LKB_OP_W-1:0] fl_desc1_reg;
  reg [1:0] fl_dpar_reg;
  reg again_reg;
  reg again_sel_reg;

  // Counters, flags and outputs
  reg [`LKB_CYC_W-1:0] cyc_reg;
  reg [`LKB_CYC_W-1:0] mc0_reg;
  reg [`LKB_CYC_W-1:0] mc1_reg;
  reg mcv_reg;
  reg [`LKB_CYC_W-1:0] mcy_reg;
  reg [`LKB_STAT_W-1:0] status_next;
  reg vfail_next;
  reg eq_reg;
  reg eq_b_reg;
  reg desc_bad_reg;
  reg clr_seen_reg;
  reg al_valid_reg;
  reg [`LKB_ALARM_W-1:0] al_reg;
  reg al_fire;
  reg [`LKB_ASRC_W-1:0] al_src;
  reg [3:0] al_why;

  // Take, on phase 0 only. The datapath units place their streams on a cycle
  // phase, so a job that started on the other phase would run one cycle longer.
  reg phase_reg;
  always @(posedge clk) begin
    if (!rst_n) phase_reg <= 1'b0;
    else phase_reg <= !phase_reg;
  end

  wire take = (state_reg == S_IDLE) && job_valid && !sweep_busy && !stop && !phase_reg;

  // Job identity and completion status, one held word
  wire [JW-1:0] job_word_held;
  wire [JW-1:0] job_word_copy;
  wire job_corrected;
  wire job_bad;

  // After two flips in the held word every user takes the complemented copy instead.
  // The job still halts and ends with FAULT, but it ends under its own tag, clears its
  // own slot, and no operation issued before the halt names another job's slots.
  wire [JW-1:0] job_word = job_bad ? job_word_copy : job_word_held;
  wire [`LKB_TAG_W-1:0] tag_held = job_word[`LKB_TAG_W-1:0];
  wire [`LKB_KSLOT_W-1:0] kslot_held = job_word[`LKB_TAG_W+:`LKB_KSLOT_W];
  wire [`LKB_IOSLOT_W-1:0] ioslot_held = job_word[`LKB_TAG_W+`LKB_KSLOT_W+:`LKB_IOSLOT_W];
  wire [`LKB_JOBOP_W-1:0] jop = job_word[IW-1-:`LKB_JOBOP_W];
  wire [`LKB_STAT_W-1:0] status_held = job_word[IW+:`LKB_STAT_W];
  wire vfail_held = job_word[JW-1];

  wire job_load = take || (status_next != status_held) || (vfail_next != vfail_held);
  wire [JW-1:0] job_word_next = take ? {
    1'b0,
    `LKB_STAT_OK,
    job_desc[`LKB_JOB_OPC],
    job_desc[`LKB_JOB_IOSLOT],
    job_desc[`LKB_JOB_KSLOT],
    job_desc[`LKB_JOB_TAG]
  } : {vfail_next, status_next, job_word[IW-1:0]};

  lkb_seq_hold #(
      .WIDTH(JW)
  ) u_hold_job (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (job_load),
      .load_data    (job_word_next),
      .data         (job_word_held),
      .corrected    (job_corrected),
      .uncorrectable(job_bad)
  );

  // The copy follows every write of the word and stops while the word is bad
  lkb_seq_mirror #(
      .WIDTH(JW)
  ) u_job_mirror (
      .clk  (clk),
      .rst_n(rst_n),
      .write(job_load || !job_bad),
      .next (job_load ? job_word_next : job_word_held),
      .copy (job_word_copy)
  );

  // Job lengths
  wire len_ready;
  wire len_valid;
  wire [BW-1:0] len_nbits;
  wire [BW-1:0] len_pbits;
  wire [BW-1:0] len_ebits;
  wire [BW-1:0] len_dbits;
  wire [LW-1:0] len_s;
  wire [LW-1:0] len_sp;
  wire [NWW-1:0] len_nwe;
  wire [NWW-1:0] len_nwd;
  wire [DW-1:0] len_dn;
  wire [DW-1:0] len_dp;
  wire [15:0] len_expc;
  wire len_corrected;
  wire len_bad;

  lkb_seq_len #(
      .MAX_WORDS(MAX_WORDS)
  ) u_len (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (take),
      .job_desc     (job_desc),
      .ready        (len_ready),
      .valid        (len_valid),
      .nbits        (len_nbits),
      .pbits        (len_pbits),
      .ebits        (len_ebits),
      .dbits        (len_dbits),
      .s            (len_s),
      .sp           (len_sp),
      .nwe          (len_nwe),
      .nwd          (len_nwd),
      .dn           (len_dn),
      .dp           (len_dp),
      .expected_ops (len_expc),
      .corrected    (len_corrected),
      .uncorrectable(len_bad)
  );

  // Count of committed operations
  wire [15:0] opcnt;
  wire opcnt_corrected;
  wire opcnt_bad;

  lkb_seq_hold #(
      .WIDTH(16)
  ) u_hold_opcnt (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (opcnt_load),
      .load_data    (opcnt_next),
      .data         (opcnt),
      .corrected    (opcnt_corrected),
      .uncorrectable(opcnt_bad)
  );

  // Count of operations in flight as both copies give it. An issue needs both copies to
  // agree, so a flipped count can never let a third operation out or move a checkpoint
  // that still belongs to an operation in flight. The fault manager never commits with
  // nothing in flight, so at a commit one flipped bit is decoded: the count is two when
  // either copy says two, and one otherwise.
  wire flight_none = (inflight_reg == 2'd0) && (inflight_b_reg == 2'd3);
  wire flight_one = (inflight_reg == 2'd1) && (inflight_b_reg == 2'd2);
  wire flight_any = (inflight_reg != 2'd0) || (inflight_b_reg != 2'd3);
  wire flight_two = (inflight_reg == 2'd2) || (inflight_b_reg == 2'd1);
  wire flight_second = inflight_reg[1] || !inflight_b_reg[1];
  wire [1:0] flight_count = flight_two ? 2'd2 : (flight_none ? 2'd0 : 2'd1);

  // Step engine
  wire [`LKB_OP_W-1:0] step_desc;
  wire step_op;
  wire step_row_wait;
  wire step_finish;
  wire step_verify;
  wire [6:0] step_pc;
  wire ck_ok;
  wire step_reread;
  wire exp_busy;
  wire exp_allow;
  wire count_bad;
  wire ucode_bad;
  wire win_bad;
  wire frame_bad;
  wire issue_go;
  wire commit_go;
  wire rollback;
  wire again_go;
  wire again_bad;
  wire again_hit;
  wire step_load = (state_reg == S_CHK) && len_ready && len_valid;

  lkb_seq_step u_step (
      .clk      (clk),
      .rst_n    (rst_n),
      .load     (step_load),
      .jop      (jop),
      .kslot    (kslot_held),
      .ioslot   (ioslot_held),
      .nbits    (len_nbits),
      .pbits    (len_pbits),
      .ebits    (len_ebits),
      .dbits    (len_dbits),
      .s        (len_s),
      .sp       (len_sp),
      .nwe      (len_nwe),
      .nwd      (len_nwd),
      .dn       (len_dn),
      .dp       (len_dp),
      .prep     (state_reg == S_PREP),
      .issue    (issue_go),
      .commit   (commit_go),
      .inflight (flight_count),
      .rollback (rollback),
      .desc     (step_desc),
      .op_step  (step_op),
      .row_wait (step_row_wait),
      .finish   (step_finish),
      .verify   (step_verify),
      .pc       (step_pc),
      .ck_ok    (ck_ok),
      .reread   (step_reread),
      .exp_allow(exp_allow),
      .exp_busy (exp_busy),
      .rd_req   (rd_req),
      .rd_row   (rd_row),
      .rd_valid (rd_valid),
      .rd_data  (rd_data),
      .count_bad(count_bad),
      .ucode_bad(ucode_bad),
      .win_bad  (win_bad),
      .frame_bad(frame_bad)
  );

  // Prepared operation
  wire [3:0] nxt_code = desc_reg[`LKB_OP_CODE];
  wire nxt_chain = desc_reg[`LKB_OP_CHAIN];
  wire [`LKB_OPND_W-1:0] nxt_a = desc_reg[`LKB_OP_SRC_A];
  wire [`LKB_OPND_W-1:0] nxt_b = desc_reg[`LKB_OP_SRC_B];
  wire [`LKB_OPND_W-1:0] nxt_d = desc_reg[`LKB_OP_DST];
  wire nxt_mm = (nxt_code == `LKB_OP_MM);
  wire nxt_arr = nxt_mm || (nxt_code == `LKB_OP_PROD) || (nxt_code == `LKB_OP_PRODNT);
  wire nxt_hb = (nxt_a[`LKB_OPND_BANK] == `LKB_BANK_HB) ||
      (nxt_b[`LKB_OPND_BANK] == `LKB_BANK_HB) || (nxt_d[`LKB_OPND_BANK] == `LKB_BANK_HB);

  // Checks of the duplicated and held state, from registers only
  wire state_ok = (state_reg == S_IDLE) || (state_reg == S_CHK) || (state_reg == S_PREP) ||
      (state_reg == S_ISSUE) || (state_reg == S_EREAD) || (state_reg == S_HALT) ||
      (state_reg == S_CLEAR) || (state_reg == S_CLRW) || (state_reg == S_OPEN) ||
      (state_reg == S_DONE);
  wire running = (state_reg == S_PREP) || (state_reg == S_ISSUE) || (state_reg == S_EREAD);

  // One flipped bit of a state that has no operation in flight is put right from the
  // nearest code instead of raising SEQ, because lkb_fmgr answers an alarm there with a
  // flush alone and lkb_seq would stay halted. A code next to HALT also takes the retry
  // or abort of its cycle as HALT would. The running states still raise SEQ, because a
  // commit in that cycle would be lost.
  function one_off;
    input [6:0] code;
    input [6:0] state;
    reg [6:0] diff;
    begin
      diff = code ^ state;
      one_off = (diff != 7'd0) && ((diff & (diff - 7'd1)) == 7'd0);
    end
  endfunction

  wire halt_near = one_off(state_reg, S_HALT);
  wire [6:0] state_fixed = halt_near ? S_HALT : one_off(
      state_reg, S_IDLE
  ) ? S_IDLE : one_off(
      state_reg, S_CHK
  ) ? S_CHK : one_off(
      state_reg, S_CLEAR
  ) ? S_CLEAR : one_off(
      state_reg, S_CLRW
  ) ? S_CLRW : one_off(
      state_reg, S_OPEN
  ) ? S_OPEN : one_off(
      state_reg, S_DONE
  ) ? S_DONE : 7'd0;
  wire state_fixable = (state_fixed != 7'd0);

  // A stop ends every state but these two, and ends it with CANCEL unless an abort
  // was decided
  wire stop_ends = (state_reg != S_IDLE) && (state_reg != S_DONE);
  wire abort_held = (status_held == `LKB_STAT_FAULT) || (status_held == `LKB_STAT_VERIFY);

  // States that take a retry or an abort from lkb_fmgr
  wire job_live = running || (state_reg == S_HALT) || halt_near || (!state_ok && !state_fixable);

  wire flight_bad = (inflight_reg != ~inflight_b_reg) || (inflight_reg == 2'd3);

  // The verification flags are held a second time inverted. One flip of either would
  // otherwise end the job with VERIFY, which is never rolled back. Only the entries of
  // operations in flight are compared, because the next issue writes both copies again.
  wire flags_bad = (inflight_reg != 2'd0) && ((fl_veri_reg[0] != !fl_veri_b_reg[0]) ||
      ((inflight_reg == 2'd2) && (fl_veri_reg[1] != !fl_veri_b_reg[1])) || (eq_reg != !eq_b_reg));

  // The record of each operation in flight (chain, MM, HB access, destination slot) has
  // a complemented copy. A flipped record could let an MM join, or an exponent read
  // start, against the rules, so a record that differs from its copy blocks both in the
  // cycle of the flip, and the alarm follows.
  wire [2*ENTRY_W-1:0] flight_live = {
    fl_chain_reg[1],
    fl_mm_reg[1],
    fl_hb_reg[1],
    fl_dst1_reg,
    fl_chain_reg[0],
    fl_mm_reg[0],
    fl_hb_reg[0],
    fl_dst0_reg
  };
  wire [2*ENTRY_W-1:0] flight_copy;

  lkb_seq_mirror #(
      .WIDTH(2 * ENTRY_W)
  ) u_flight_mirror (
      .clk(clk),
      .rst_n(rst_n),
      .write(1'b1),
      .next({
        fl_chain_next[1],
        fl_mm_next[1],
        fl_hb_next[1],
        fl_dst1_next,
        fl_chain_next[0],
        fl_mm_next[0],
        fl_hb_next[0],
        fl_dst0_next
      }),
      .copy(flight_copy)
  );

  wire entry0_bad = (flight_live[ENTRY_W-1:0] != flight_copy[ENTRY_W-1:0]);
  wire entry1_bad = (flight_live[2*ENTRY_W-1:ENTRY_W] != flight_copy[2*ENTRY_W-1:ENTRY_W]);
  wire entries_bad = (flight_any && entry0_bad) || (flight_second && entry1_bad);

  // Issue of the prepared operation. An MM may join an MM of the other chain that
  // writes none of its sources. Of the duplicate checks only the count and the record
  // in flight gate the issue, because a flip there would move a checkpoint or break the
  // join rule before its alarm. An issue in the cycle of any other sequencer alarm is
  // flushed by the fault manager and issued again after the rollback.
  wire join_ok = flight_one && !entry0_bad && nxt_mm && fl_mm_reg[0] &&
      (nxt_chain != fl_chain_reg[0]) && (nxt_a[`LKB_OPND_SLOT] != fl_dst0_reg) &&
      (nxt_b[`LKB_OPND_SLOT] != fl_dst0_reg);
  assign issue_go = (state_reg == S_ISSUE) && !stop && !op_retry && !op_abort && !again_reg &&
      (nxt_arr ? arr_ready : fadd_ready) && (flight_none || join_ok);

  // The fault manager can still commit in the cycle our alarm reaches it. We are halted
  // then and drop that commit, and the rollback issues the operation again.
  assign commit_go = op_commit && flight_any && running;
  assign rollback = op_retry && !retry_one && job_live;
  wire abort_go = op_abort && job_live;

  // Retry of one chain: its operation goes again while the other one stays in flight
  wire [`LKB_OP_W-1:0] again_desc = again_sel_reg ? fl_desc1_reg : fl_desc0_reg;
  wire again_par = again_sel_reg ? fl_dpar_reg[1] : fl_dpar_reg[0];
  wire [3:0] again_code = again_desc[`LKB_OP_CODE];
  wire again_arr = (again_code == `LKB_OP_MM) || (again_code == `LKB_OP_PROD) ||
      (again_code == `LKB_OP_PRODNT);
  assign again_hit = ((inflight_reg != 2'd0) && (fl_chain_reg[0] == commit_chain)) ||
      ((inflight_reg == 2'd2) && (fl_chain_reg[1] == commit_chain));
  assign again_bad = again_reg && ((^again_desc) != again_par);
  assign again_go = again_reg && running && !stop && !op_retry && !op_abort && !again_bad &&
      (again_arr ? arr_ready : fadd_ready);

  // Exponent reads never meet an operation on HB
  assign exp_allow = !stop && !(issue_go && nxt_hb) && !again_reg &&
      !(flight_any && (fl_hb_reg[0] || entry0_bad)) &&
      !(flight_second && (fl_hb_reg[1] || entry1_bad));

  // Next state
  always @* begin
    state_next  = state_reg;
    opcnt_next  = opcnt + 1'b1;
    opcnt_load  = 1'b0;
    desc_next   = desc_reg;
    status_next = status_held;
    vfail_next  = vfail_held;
    al_fire     = 1'b0;
    al_src      = `LKB_ASRC_SEQ;
    al_why      = 4'd0;

    case (state_reg)
      S_IDLE: begin
        if (take) begin
          state_next  = S_CHK;
          status_next = `LKB_STAT_OK;
          vfail_next  = 1'b0;
        end
      end

      // Lengths and validity take three cycles in lkb_seq_len
      S_CHK: begin
        if (len_ready) begin
          opcnt_next = 16'd0;
          opcnt_load = 1'b1;
          if (len_valid) begin
            state_next = S_PREP;
          end else begin
            state_next  = S_CLEAR;
            status_next = `LKB_STAT_INVALID;
          end
        end
      end

      // Take the next descriptor while lkb_seq_step walks the control steps. A window
      // multiplication waits for its exponent row, and the end of the program for the
      // last commit.
      S_PREP: begin
        if (step_op) begin
          if (!step_row_wait) begin
            desc_next  = step_desc;
            state_next = S_ISSUE;
          end
        end else if (step_finish && flight_none) begin
          if (opcnt == len_expc) begin
            state_next = S_OPEN;
          end else begin
            al_fire = 1'b1;
            al_why  = AR_OPS;
          end
        end
      end

      S_ISSUE: begin
        if (issue_go) state_next = S_PREP;
      end

      S_EREAD: begin
        if (!exp_busy) state_next = S_PREP;
      end

      // Left by the retry or abort below
      S_HALT: state_next = S_HALT;

      S_CLEAR: state_next = S_CLRW;

      S_CLRW: begin
        if (clr_seen_reg && !clr_busy) state_next = S_DONE;
      end

      S_OPEN: state_next = S_DONE;

      S_DONE: state_next = S_IDLE;

      default: begin
        if (state_fixable) begin
          state_next = state_fixed;
        end else begin
          al_fire = 1'b1;
          al_why  = AR_STATE;
        end
      end
    endcase

    // Commit of the oldest operation in flight
    if (commit_go) begin
      opcnt_load = 1'b1;
      if (commit_chain != fl_chain_reg[0]) begin
        al_fire = 1'b1;
        al_why  = AR_CHAIN;
      end
      if (fl_veri_reg[0] && !eq_reg && !flags_bad) begin
        al_fire    = 1'b1;
        al_src     = `LKB_ASRC_VERIFY;
        vfail_next = 1'b1;
      end
    end

    // Rollback to the oldest operation in flight, or to the last commit. A failed
    // verification is never resumed, whatever the fault manager asks, because the
    // rollback would land after the failed compare and the job could still release.
    // An abort in the same cycle wins as well.
    if (rollback && !op_abort) begin
      if (vfail_held) begin
        state_next  = S_CLEAR;
        status_next = `LKB_STAT_VERIFY;
      end else if (!ck_ok) begin
        al_fire = 1'b1;
        al_why  = AR_CKPT;
      end else begin
        state_next = step_reread ? S_EREAD : S_PREP;
      end
    end

    // A retry of one chain must name an operation in flight, and its saved descriptor
    // must still hold its parity
    if (op_retry && retry_one && running && !op_abort && !again_hit) begin
      al_fire = 1'b1;
      al_why  = AR_CHAIN;
    end
    if (again_bad && running) begin
      al_fire = 1'b1;
      al_why  = AR_CKPT;
    end

    // Duplicate and state checks
    if (!state_ok) begin
      if (!state_fixable) begin
        al_fire = 1'b1;
        al_why  = AR_STATE;
      end
    end else if (running && (count_bad || flight_bad || flags_bad)) begin
      al_fire = 1'b1;
      al_why  = AR_COUNT;
    end else if (running && entries_bad) begin
      al_fire = 1'b1;
      al_why  = AR_FLIGHT;
    end else if (running && ucode_bad) begin
      al_fire = 1'b1;
      al_why  = AR_UCODE;
    end else if (running && frame_bad) begin
      al_fire = 1'b1;
      al_why  = AR_FRAME;
    end else if (running && desc_bad_reg) begin
      al_fire = 1'b1;
      al_why  = AR_DESC;
    end else if (running && (len_bad || job_bad || opcnt_bad)) begin
      al_fire = 1'b1;
      al_why  = AR_LEN;
    end else if (running && win_bad) begin
      al_fire = 1'b1;
      al_why  = AR_WIN;
    end
    if (al_fire) state_next = S_HALT;

    // The fault manager gives up on the job. Its abort wins over an alarm of the same
    // cycle and is taken in HALT and next to it, because lkb_fmgr sends nothing after
    // it and lkb_seq would stay halted.
    if (abort_go) begin
      state_next  = S_CLEAR;
      status_next = vfail_held ? `LKB_STAT_VERIFY : `LKB_STAT_FAULT;
    end

    // Stop wins over everything. An abort that reaches the lock threshold comes
    // with the stop, and a job whose abort was decided earlier is still clearing its
    // slot. Both keep their abort status, because lkb_fmgr has counted the abort, and
    // the sweep that follows clears the output slot.
    if (stop && stop_ends) begin
      state_next = S_DONE;
      if (op_abort) status_next = vfail_held ? `LKB_STAT_VERIFY : `LKB_STAT_FAULT;
      else if (!abort_held) status_next = `LKB_STAT_CANCEL;
    end
  end

  // Records of the operations in flight, oldest first
  always @* begin
    fl_chain_next = fl_chain_reg;
    fl_mm_next    = fl_mm_reg;
    fl_hb_next    = fl_hb_reg;
    fl_dst0_next  = fl_dst0_reg;
    fl_dst1_next  = fl_dst1_reg;
    if (running && !rollback) begin
      if (commit_go) begin
        fl_chain_next[0] = fl_chain_reg[1];
        fl_mm_next[0]    = fl_mm_reg[1];
        fl_hb_next[0]    = fl_hb_reg[1];
        fl_dst0_next     = fl_dst1_reg;
      end
      if (issue_go && (flight_none || commit_go)) begin
        fl_chain_next[0] = nxt_chain;
        fl_mm_next[0]    = nxt_mm;
        fl_hb_next[0]    = nxt_hb;
        fl_dst0_next     = nxt_d[`LKB_OPND_SLOT];
      end else if (issue_go) begin
        fl_chain_next[1] = nxt_chain;
        fl_mm_next[1]    = nxt_mm;
        fl_hb_next[1]    = nxt_hb;
        fl_dst1_next     = nxt_d[`LKB_OPND_SLOT];
      end
    end
  end

  // Registers
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= S_IDLE;
      desc_reg       <= {`LKB_OP_W{1'b0}};
      inflight_reg   <= 2'd0;
      inflight_b_reg <= 2'd3;
      fl_chain_reg   <= 2'd0;
      fl_mm_reg      <= 2'd0;
      fl_veri_reg    <= 2'd0;
      fl_hb_reg      <= 2'd0;
      fl_dst0_reg    <= 6'd0;
      fl_dst1_reg    <= 6'd0;
      fl_desc0_reg   <= {`LKB_OP_W{1'b0}};
      fl_desc1_reg   <= {`LKB_OP_W{1'b0}};
      fl_dpar_reg    <= 2'd0;
      again_reg      <= 1'b0;
      again_sel_reg  <= 1'b0;
      cyc_reg        <= {`LKB_CYC_W{1'b0}};
      mc0_reg        <= {`LKB_CYC_W{1'b0}};
      mc1_reg        <= {`LKB_CYC_W{1'b0}};
      mcv_reg        <= 1'b0;
      mcy_reg        <= {`LKB_CYC_W{1'b0}};
      eq_reg         <= 1'b0;
      clr_seen_reg   <= 1'b0;
      al_valid_reg   <= 1'b0;
      al_reg         <= {`LKB_ALARM_W{1'b0}};
    end else begin
      state_reg <= state_next;
      desc_reg  <= desc_next;

      // Operations in flight, oldest first, with the count kept a second time inverted
      if (rollback || !running) begin
        inflight_reg   <= 2'd0;
        inflight_b_reg <= 2'd3;
      end else begin
        inflight_reg   <= inflight_reg - {1'b0, commit_go} + {1'b0, issue_go};
        inflight_b_reg <= inflight_b_reg + {1'b0, commit_go} - {1'b0, issue_go};
        if (commit_go) begin
          fl_veri_reg[0] <= fl_veri_reg[1];
          fl_desc0_reg   <= fl_desc1_reg;
          fl_dpar_reg[0] <= fl_dpar_reg[1];
        end
        if (issue_go && (flight_none || commit_go)) begin
          fl_veri_reg[0] <= step_verify;
          fl_desc0_reg   <= desc_reg;
          fl_dpar_reg[0] <= ^desc_reg;
        end else if (issue_go) begin
          fl_veri_reg[1] <= step_verify;
          fl_desc1_reg   <= desc_reg;
          fl_dpar_reg[1] <= ^desc_reg;
        end
      end
      fl_chain_reg <= fl_chain_next;
      fl_mm_reg    <= fl_mm_next;
      fl_hb_reg    <= fl_hb_next;
      fl_dst0_reg  <= fl_dst0_next;
      fl_dst1_reg  <= fl_dst1_next;

      // Retry of one chain, held until the datapath takes it. A commit of the older
      // operation moves the saved one to the front.
      if (rollback || !running || stop || op_abort || again_go || again_bad) begin
        again_reg <= 1'b0;
      end else if (op_retry && retry_one && again_hit) begin
        again_reg <= 1'b1;
      end
      if (op_retry && retry_one) begin
        again_sel_reg <= !((inflight_reg != 2'd0) && (fl_chain_reg[0] == commit_chain));
      end else if (commit_go) begin
        again_sel_reg <= 1'b0;
      end

      // Job and multiplication cycle counters
      if (take) cyc_reg <= {{(`LKB_CYC_W - 1) {1'b0}}, 1'b1};
      else cyc_reg <= cyc_reg + 1'b1;
      if (op_issue && !op_desc[`LKB_OP_CHAIN]) mc0_reg <= {{(`LKB_CYC_W - 1) {1'b0}}, 1'b1};
      else mc0_reg <= mc0_reg + 1'b1;
      if (op_issue && op_desc[`LKB_OP_CHAIN]) mc1_reg <= {{(`LKB_CYC_W - 1) {1'b0}}, 1'b1};
      else mc1_reg <= mc1_reg + 1'b1;

      // The multiplication count takes the opcode from the saved descriptor and the chain
      // from the commit, so that a flight record flipped in the cycle of its commit
      // cannot drop the count or report the other chain's.
      mcv_reg <= commit_go && (fl_desc0_reg[`LKB_OP_CODE] == `LKB_OP_MM) && !op_abort &&
          !op_retry && !stop;
      mcy_reg <= commit_chain ? mc1_reg : mc0_reg;

      if (op_issue) eq_reg <= 1'b0;
      else if (fadd_done) eq_reg <= flag_eq;

      clr_seen_reg <= (state_reg == S_CLRW);

      al_valid_reg <= al_fire && !abort_go && (state_reg != S_HALT) && !stop;
      al_reg <= {
        al_fire ? al_src : `LKB_ASRC_NONE,
        1'b0,
        {`LKB_PE_W{1'b0}},
        {`LKB_WIDX_W{1'b0}},
        {`LKB_ITER_W{1'b0}},
        (al_src == `LKB_ASRC_VERIFY) ? {9'd0, step_pc} : {al_why, 5'd0, step_pc}
      };
    end
  end

  // Inverted copies of the verification flags, written with the flags. The prepared
  // descriptor holds still until its issue, and so does the step state it was built
  // from, so the two must agree while it waits. That compare is registered to keep it
  // off the issue path, and an operation issued in the cycle of a flip is flushed by
  // the alarm one cycle later.
  always @(posedge clk) begin
    if (!rst_n) begin
      fl_veri_b_reg <= 2'd3;
      eq_b_reg      <= 1'b1;
      desc_bad_reg  <= 1'b0;
    end else begin
      if (!rollback && running) begin
        if (commit_go) fl_veri_b_reg[0] <= fl_veri_b_reg[1];
        if (issue_go && (flight_none || commit_go)) fl_veri_b_reg[0] <= !step_verify;
        else if (issue_go) fl_veri_b_reg[1] <= !step_verify;
      end

      if (op_issue) eq_b_reg <= 1'b1;
      else if (fadd_done) eq_b_reg <= !flag_eq;

      desc_bad_reg <= (state_reg == S_ISSUE) && (desc_reg != step_desc);
    end
  end

  // Outputs
  assign job_ready = take;
  assign tags_clear = take;
  assign job_start = take;
  assign slot_close = take;
  assign slot_index = (state_reg == S_IDLE) ? job_desc[`LKB_JOB_IOSLOT] : ioslot_held;
  assign busy = (state_reg != S_IDLE);
  assign stop_cancels = stop_ends && !op_abort && !abort_held;
  assign cur_tag = tag_held;
  assign kslot = kslot_held;
  assign ioslot = ioslot_held;
  assign slot_open = (state_reg == S_OPEN) && !stop;
  assign cpl_valid = (state_reg == S_DONE);
  assign job_end = (state_reg == S_DONE);
  assign cpl_tag = tag_held;
  assign cpl_status = status_held;
  assign cpl_cycles = cyc_reg;
  assign mul_cyc_valid = mcv_reg;
  assign mul_cyc = mcy_reg;

  assign op_issue = issue_go || again_go;
  assign op_desc = again_go ? again_desc : desc_reg;

  assign rd_bank = `LKB_BANK_HB;
  assign rd_side = {1'b0, `LKB_SLOT_HB, 1'b1, 1'b1, 2'b11};

  assign clr_req = (state_reg == S_CLEAR) && !stop;
  assign clr_bank = `LKB_BANK_HB;
  assign clr_row = 11'd1024 + {1'b0, ioslot_held, 8'd0} + ROW_OFF_OUT;
  assign clr_rows = OUT_ROWS;

  assign alarm_valid = al_valid_reg;
  assign alarm = al_reg;

  // No step branches on flag_lt or flag_neg. A single flip in a held word is
  // corrected in place and needs no action here.
  wire unused_bits = &{
    1'b0,
    flag_lt,
    flag_neg,
    job_corrected,
    len_corrected,
    opcnt_corrected,
    nxt_d[`LKB_OPND_W-1:`LKB_SLOT_W],
    nxt_a[`LKB_OPND_W-1:`LKB_SLOT_W],
    nxt_b[`LKB_OPND_W-1:`LKB_SLOT_W]
  };

endmodule
