// Invariants that make the release-gating properties of lkb_seq inductive
//
// Each line is proved together with the property of its task. Together they say that
// the held and mirrored words of lkb_seq stay consistent, that the fault manager's view
// of the operations in flight (kept by lkb_formal_mirror_chk) matches lkb_seq's own, and
// that the program can only reach its final step through the committed compare.

`include "lkb_defs.vh"

module lkb_seq_inv (
    input logic                   clk,
    input logic                   rst_n,
    input logic [            6:0] state,
    input logic                   running,
    input logic                   alarm_valid,
    input logic                   clr_busy,
    input logic                   clr_seen,
    // Held and mirrored words
    input logic                   job_bad,
    input logic                   job_corrected,
    input logic                   job_same,
    input logic                   opcnt_bad,
    input logic                   opcnt_corrected,
    input logic                   len_bad,
    input logic                   len_corrected,
    input logic                   flight_same,
    input logic                   vfail,
    input logic [`LKB_STAT_W-1:0] status,
    input logic [           15:0] opcnt,
    input logic [           15:0] expected,
    input logic [            1:0] len_step,
    // Operations in flight
    input logic [            1:0] inflight,
    input logic [            1:0] inflight_b,
    input logic [            1:0] veri,
    input logic [            1:0] veri_b,
    input logic                   eq,
    input logic                   eq_b,
    input logic                   again,
    input logic                   dpar_ok,
    input logic [            3:0] desc_code,
    input logic [            3:0] step_code,
    // Step engine
    input logic [            6:0] pc,
    input logic [            6:0] ret,
    input logic [            6:0] ck0_pc,
    input logic [            6:0] ck0_ret,
    input logic [            6:0] ck1_pc,
    input logic [            6:0] ck1_ret,
    // The fault manager's view
    input logic [            1:0] obs_flight,
    input logic [            1:0] obs_compare,
    input logic                   obs_again,
    input logic                   obs_halt,
    input logic                   obs_eq,
    input logic [           15:0] obs_commits,
    input logic                   obs_last_ok,
    input logic                   obs_failed,
    input logic                   obs_opened,
    input logic                   obs_clear_req,
    input logic                   obs_cleared,
    input logic                   obs_stopped
);

  // State codes of lkb_seq
  localparam logic [6:0] S_IDLE = 7'b1101001;
  localparam logic [6:0] S_CHK = 7'b0101010;
  localparam logic [6:0] S_PREP = 7'b1000011;
  localparam logic [6:0] S_ISSUE = 7'b1001100;
  localparam logic [6:0] S_EREAD = 7'b1100110;
  localparam logic [6:0] S_HALT = 7'b0001111;
  localparam logic [6:0] S_CLEAR = 7'b1110000;
  localparam logic [6:0] S_CLRW = 7'b0011001;
  localparam logic [6:0] S_OPEN = 7'b1011010;
  localparam logic [6:0] S_DONE = 7'b0110011;

  // The two final steps of the programs, after the release compare at 79 and 112
  function automatic logic final_step(input logic [6:0] p);
    final_step = (p == 7'd80) || (p == 7'd113);
  endfunction

  wire state_ok = (state == S_IDLE) || (state == S_CHK) || (state == S_PREP) ||
      (state == S_ISSUE) || (state == S_EREAD) || (state == S_HALT) || (state == S_CLEAR) ||
      (state == S_CLRW) || (state == S_OPEN) || (state == S_DONE);
  wire job_on = running || (state == S_HALT);
  wire ending = (state == S_CLEAR) || (state == S_CLRW) || (state == S_DONE);
  wire quiet = (state == S_IDLE) || (state == S_CHK) || (state == S_OPEN) || ending;

  // Held words
  wire i_words = state_ok && !job_bad && !job_corrected && job_same && !opcnt_bad &&
      !opcnt_corrected && !len_bad && !len_corrected && flight_same && dpar_ok &&
      (inflight_b == ~inflight) && (inflight != 2'd3) && (veri_b == ~veri) && (eq_b == !eq);

  // Operations in flight as both sides count them
  wire i_flight = (obs_eq == eq) && (obs_halt == 1'b0 || state == S_HALT) && (!alarm_valid || (state == S_HALT)) &&
      (!running || (!obs_halt && (obs_flight == inflight) && (obs_again == again) &&
      ((inflight == 2'd0) || (obs_compare[0] == veri[0])) &&
      ((inflight != 2'd2) || (obs_compare[1] == veri[1])))) &&
      (!quiet || (obs_flight == 2'd0)) &&
      ((state != S_HALT) || obs_halt || alarm_valid || (obs_flight == 2'd0)) &&
      ((state != S_ISSUE) || ((desc_code == step_code) && (step_code != `LKB_OP_NOP)));

  // Job history and the state of lkb_seq
  wire i_job = (!vfail || !job_on || (state == S_HALT)) && (!obs_failed || vfail) &&
      (!(job_on || (state == S_CHK) || (state == S_OPEN)) || (status == `LKB_STAT_OK)) &&
      (!((state == S_CLEAR) || (state == S_CLRW)) || (status != `LKB_STAT_OK)) &&
      (!(obs_failed && ending) || (status == `LKB_STAT_VERIFY) || obs_stopped) &&
      (!(job_on || (state == S_CHK)) || (!obs_opened && !obs_clear_req && !obs_cleared &&
      !obs_stopped)) &&
      ((state != S_OPEN) || (!obs_opened && !obs_clear_req && !obs_failed && !obs_stopped &&
      obs_last_ok)) &&
      ((state != S_CLEAR) || (!obs_opened && !obs_stopped)) &&
      ((state != S_CLRW) || (!obs_opened && obs_clear_req && !obs_stopped &&
      (clr_seen ? obs_cleared : clr_busy))) &&
      (!((state == S_DONE) && (status != `LKB_STAT_OK) && !obs_stopped) ||
      (obs_cleared && !obs_opened && !clr_busy)) &&
      (!((state == S_DONE) && (status == `LKB_STAT_OK)) ||
      (obs_opened && !obs_clear_req && !obs_failed)) &&
      (!(job_on || (state == S_OPEN)) || (obs_commits == opcnt)) &&
      ((state != S_OPEN) || (opcnt == expected)) && (!(job_on || (state == S_OPEN)) || (len_step == 2'd3)) &&
      ((state != S_CHK) || ((obs_commits == 16'd0) && !obs_failed && !vfail && !obs_again));

  // The final step follows the committed compare and nothing else
  wire i_program = (pc < 7'd114) && (ret < 7'd114) && (ck0_pc < 7'd114) &&
      (ck0_ret < 7'd114) && (ck1_pc < 7'd114) && (ck1_ret < 7'd114) && !final_step(
      ret
  ) && !final_step(
      ck0_ret
  ) && !final_step(
      ck1_ret
  ) && !final_step(
      ck1_pc
  ) && (!(running && final_step(
      pc
  )) || ((obs_flight == 2'd1) && obs_compare[0]) || ((obs_flight == 2'd0) && obs_last_ok)) &&
      (!(job_on && final_step(
      ck0_pc
  )) || ((obs_last_ok || obs_failed) && (obs_flight == 2'd0)));

  always_comb begin
    if (rst_n) begin
      f_inv_words : assert (i_words);
      f_inv_flight : assert (i_flight);
      f_inv_job : assert (i_job);
      f_inv_program : assert (i_program);
    end
  end

endmodule

bind lkb_seq lkb_seq_inv u_seq_inv (
    .clk            (clk),
    .rst_n          (rst_n),
    .state          (state_reg),
    .running        (running),
    .alarm_valid    (alarm_valid),
    .clr_busy       (clr_busy),
    .clr_seen       (clr_seen_reg),
    .job_bad        (job_bad),
    .job_corrected  (job_corrected),
    .job_same       (job_word_copy == job_word_held),
    .opcnt_bad      (opcnt_bad),
    .opcnt_corrected(opcnt_corrected),
    .len_bad        (len_bad),
    .len_corrected  (len_corrected),
    .flight_same    (flight_copy == flight_live),
    .vfail          (vfail_held),
    .status         (status_held),
    .opcnt          (opcnt),
    .expected       (len_expc),
    .len_step       (u_len.step_reg),
    .inflight       (inflight_reg),
    .inflight_b     (inflight_b_reg),
    .veri           (fl_veri_reg),
    .veri_b         (fl_veri_b_reg),
    .eq             (eq_reg),
    .eq_b           (eq_b_reg),
    .again          (again_reg),
    .dpar_ok        ((fl_dpar_reg[0] == ^fl_desc0_reg) && (fl_dpar_reg[1] == ^fl_desc1_reg)),
    .desc_code      (desc_reg[3:0]),
    .step_code      (step_desc[3:0]),
    .pc             (u_step.pc_reg),
    .ret            (u_step.ret_reg),
    .ck0_pc         (u_step.ck0_reg[54:48]),
    .ck0_ret        (u_step.ck0_reg[47:41]),
    .ck1_pc         (u_step.ck1_reg[54:48]),
    .ck1_ret        (u_step.ck1_reg[47:41]),
    .obs_flight     (u_formal_mirror_chk.flight_reg),
    .obs_compare    (u_formal_mirror_chk.compare_reg),
    .obs_again      (u_formal_mirror_chk.again_reg),
    .obs_halt       (u_formal_mirror_chk.halt_reg),
    .obs_eq         (u_formal_mirror_chk.eq_reg),
    .obs_commits    (u_formal_mirror_chk.commits_reg),
    .obs_last_ok    (u_formal_mirror_chk.last_ok_reg),
    .obs_failed     (u_formal_mirror_chk.failed_reg),
    .obs_opened     (u_formal_mirror_chk.opened_reg),
    .obs_clear_req  (u_formal_mirror_chk.clear_req_reg),
    .obs_cleared    (u_formal_mirror_chk.cleared_reg),
    .obs_stopped    (u_formal_mirror_chk.stopped_reg)
);
