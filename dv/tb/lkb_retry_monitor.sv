// Alarm and decision recorder of the retry tests, with flips timed to PE passes

`include "lkb_defs.vh"

module lkb_retry_monitor (
    input logic clk
);
  import lkb_tb_pkg::*;

  // Engine events
  wire tags_clear = lkb_tb_top.dut.tags_clear;
  wire op_issue = lkb_tb_top.dut.op_issue;
  wire [`LKB_OP_W-1:0] op_desc = lkb_tb_top.dut.op_desc;
  wire op_commit = lkb_tb_top.dut.op_commit;
  wire op_retry = lkb_tb_top.dut.op_retry;
  wire op_abort = lkb_tb_top.dut.op_abort;
  wire dp_flush = lkb_tb_top.dut.dp_flush;
  wire commit_chain = lkb_tb_top.dut.commit_chain;
  wire retry_one = lkb_tb_top.dut.u_fmgr.retry_one;

  // Alarm inputs of lkb_fmgr
  wire [4:0] alarm_valid = {
    lkb_tb_top.dut.u_fmgr.mem_alarm_valid,
    lkb_tb_top.dut.u_fmgr.seq_alarm_valid,
    lkb_tb_top.dut.u_fmgr.resid_alarm_valid,
    lkb_tb_top.dut.u_fmgr.fadd_alarm_valid,
    lkb_tb_top.dut.u_fmgr.arr_alarm_valid
  };
  wire [2:0] alarm_one = {
    lkb_tb_top.dut.u_fmgr.resid_alarm_one,
    lkb_tb_top.dut.u_fmgr.fadd_alarm_one,
    lkb_tb_top.dut.u_fmgr.arr_alarm_one
  };
  wire [`LKB_ALARM_W-1:0] alarm_record[5];
  assign alarm_record[0] = lkb_tb_top.dut.u_fmgr.arr_alarm;
  assign alarm_record[1] = lkb_tb_top.dut.u_fmgr.fadd_alarm;
  assign alarm_record[2] = lkb_tb_top.dut.u_fmgr.resid_alarm;
  assign alarm_record[3] = lkb_tb_top.dut.u_fmgr.seq_alarm;
  assign alarm_record[4] = lkb_tb_top.dut.u_fmgr.mem_alarm;

  // Pass starts of each chain's schedule, and what every PE runs
  wire [`LKB_NUM_PE-1:0] fire[2];
  assign fire[0] = lkb_tb_top.dut.u_mmarray.fire0_slot;
  assign fire[1] = lkb_tb_top.dut.u_mmarray.fire1_slot;
  wire [`LKB_NUM_PE-1:0] pe_busy = lkb_tb_top.dut.u_mmarray.pe_busy;
  wire [`LKB_NUM_PE-1:0] slot_chain = lkb_tb_top.dut.u_mmarray.slot_chain_reg;

  int issues;
  int arms_seen;
  int pass_age[`LKB_NUM_PE];
  bit checkers_off;
  int passes;
  int countdown;
  int pending_wait;
  int pair_wait;
  int pair_skipped;

  // Multiplication issued and not yet committed, per chain. A retry of one
  // chain keeps its operation, which is issued again.
  bit mm_open[2];

  function automatic int mm_in_flight();
    return int'(mm_open[0]) + int'(mm_open[1]);
  endfunction

  // Signals are sampled at the falling edge, where the cycle's values are
  // settled, and a flip lands there as well
  always @(negedge clk) begin
    if (tags_clear) begin
      lkb_retry_ctl::clear_record();
      issues = 0;
    end
    if (tags_clear || dp_flush || op_abort) mm_open = '{0, 0};
    if (arms_seen != lkb_retry_ctl::arm_count) begin
      arms_seen = lkb_retry_ctl::arm_count;
      pending_wait = -1;
      pair_wait = -1;
    end
    if (lkb_retry_ctl::clear_check_request) check_cleared();

    // The bound checkers state fault-free invariants, which a soak fault may
    // break on its way to an alarm. They are off from the arming of a soak
    // fault until the next reset, and a soak run is judged by its outcome.
    if (lkb_retry_ctl::checkers_off_at_flip && (lkb_fault_ctl::armed || lkb_fault_ctl::fired) &&
        !checkers_off) begin
      $assertoff(0, lkb_tb_top.dut);
      checkers_off = 1;
    end
    if (lkb_retry_ctl::checkers_on_request) begin
      if (checkers_off) $asserton(0, lkb_tb_top.dut);
      checkers_off = 0;
      lkb_retry_ctl::checkers_on_request = 0;
    end

    // Alarms and decisions of the running job
    for (int unit = 0; unit < 5; unit++) begin
      if (!alarm_valid[unit]) continue;
      lkb_retry_ctl::alarm_cycle.push_back(lkb_tb_top.ctl.cycle);
      lkb_retry_ctl::alarm_unit.push_back(unit);
      lkb_retry_ctl::alarm_record.push_back(alarm_record[unit]);
      lkb_retry_ctl::alarm_one.push_back(unit < 3 ? alarm_one[unit] : 1'b0);
      lkb_retry_ctl::alarm_mm.push_back(mm_in_flight());
    end
    if (op_retry) begin
      lkb_retry_ctl::retry_cycle.push_back(lkb_tb_top.ctl.cycle);
      lkb_retry_ctl::retry_single.push_back(retry_one);
      lkb_retry_ctl::retry_chain.push_back(commit_chain);
    end
    if (dp_flush) lkb_retry_ctl::flush_cycle.push_back(lkb_tb_top.ctl.cycle);
    if (op_abort) lkb_retry_ctl::abort_cycle.push_back(lkb_tb_top.ctl.cycle);

    if (lkb_retry_ctl::plan_armed) pass_plan();
    if (lkb_retry_ctl::pending_armed) pending_plan();
    else pending_wait = -1;
    if (lkb_retry_ctl::pair_armed) pair_plan();
    else pair_wait = -1;

    for (int pe = 0; pe < `LKB_NUM_PE; pe++)
    if (fire[0][pe] || fire[1][pe]) pass_age[pe] = 0;
    else if (pass_age[pe] < 1000) pass_age[pe]++;
    if (op_commit) mm_open[commit_chain] = 0;
    if (op_issue) begin
      mm_open[op_desc[`LKB_OP_CHAIN]] = op_desc[`LKB_OP_CODE] == `LKB_OP_MM;
      issues++;
    end
  end

  // Flips at one PE in a pass of the planned operation: the original issue,
  // then each issue again of the same descriptor
  task automatic pass_plan();
    int stage = lkb_retry_ctl::stage_now;
    if (op_issue) begin
      if (stage < 0 && issues == lkb_retry_ctl::plan_at_issue) begin
        lkb_retry_ctl::plan_desc = op_desc;
        lkb_retry_ctl::plan_chain = op_desc[`LKB_OP_CHAIN];
        lkb_retry_ctl::stage_now = 0;
        lkb_retry_ctl::stage_issue[0] = lkb_tb_top.ctl.cycle;
        passes = 0;
        countdown = -1;
        return;
      end
      if (stage >= 0 && op_desc == lkb_retry_ctl::plan_desc && stage + 1 < 3) begin
        lkb_retry_ctl::stage_now = stage + 1;
        lkb_retry_ctl::stage_issue[stage+1] = lkb_tb_top.ctl.cycle;
        passes = 0;
        countdown = -1;
        return;
      end
    end
    if (stage < 0 || stage >= lkb_retry_ctl::plan_stages || lkb_retry_ctl::stage_fired[stage])
      return;

    // With no PE named, the first PE found busy with the chain and a live link
    if (lkb_retry_ctl::stage_pe[stage] < 0) begin
      if (lkb_tb_top.ctl.cycle < lkb_retry_ctl::stage_issue[stage] + 64'(lkb_retry_ctl::stage_after[stage]))
        return;
      for (int pe = 0; pe < `LKB_NUM_PE; pe++) begin
        lkb_fault_target flipped;
        flipped.kind  = FI_PE_LINK;
        flipped.pe    = pe;
        flipped.index = lkb_retry_ctl::stage_bit[stage];
        if (!pe_busy[pe] || slot_chain[pe] != lkb_retry_ctl::plan_chain) continue;
        if (!lkb_tb_top.u_fault_inject.live(flipped)) continue;
        lkb_tb_top.u_fault_inject.poke(flipped, !lkb_tb_top.u_fault_inject.peek(flipped));
        lkb_retry_ctl::stage_fired[stage]  = 1;
        lkb_retry_ctl::stage_cycle[stage]  = lkb_tb_top.ctl.cycle;
        lkb_retry_ctl::stage_hit_pe[stage] = pe;
        return;
      end
      return;
    end

    if (countdown < 0) begin
      if (!fire[lkb_retry_ctl::plan_chain][lkb_retry_ctl::stage_pe[stage]]) return;
      if (lkb_tb_top.ctl.cycle < lkb_retry_ctl::stage_issue[stage] + 64'(lkb_retry_ctl::stage_after[stage]))
        return;
      if (passes++ != lkb_retry_ctl::stage_pass[stage]) return;
      countdown = lkb_retry_ctl::stage_offset[stage];
    end
    if (countdown > 0) begin
      countdown--;
      return;
    end
    begin
      lkb_fault_target flipped;
      flipped.kind  = FI_PE_LINK;
      flipped.pe    = lkb_retry_ctl::stage_pe[stage];
      flipped.index = lkb_retry_ctl::stage_bit[stage];
      if (!lkb_tb_top.u_fault_inject.live(flipped)) return;
      lkb_tb_top.u_fault_inject.poke(flipped, !lkb_tb_top.u_fault_inject.peek(flipped));
      lkb_retry_ctl::stage_fired[stage]  = 1;
      lkb_retry_ctl::stage_cycle[stage]  = lkb_tb_top.ctl.cycle;
      lkb_retry_ctl::stage_hit_pe[stage] = flipped.pe;
    end
  endtask

  // A flip of sequencer state a set number of cycles after the planned issue,
  // timed from a run without it so that it lands next to a retry of one chain
  task automatic pending_plan();
    if (lkb_retry_ctl::pending_fired) return;
    if (pending_wait < 0) begin
      if (op_issue && issues == lkb_retry_ctl::plan_at_issue)
        pending_wait = lkb_retry_ctl::pending_delay;
      return;
    end
    if (pending_wait > 0) begin
      pending_wait--;
      return;
    end
    lkb_tb_top.u_fault_inject.poke(lkb_retry_ctl::pending_target, !lkb_tb_top.u_fault_inject.peek(
                                   lkb_retry_ctl::pending_target));
    lkb_retry_ctl::pending_fired = 1;
    lkb_retry_ctl::pending_cycle = lkb_tb_top.ctl.cycle;
  endtask

  // Flips in two PEs that run passes of different chains in the same cycle,
  // each pass at least pair_min_age cycles old.
  // Candidates are taken in time order from pair_after cycles after the
  // planned issue, and pair_skip of them are passed over. Only the flips that
  // pair_mask selects are made, so that each single flip lands where the
  // double one does.
  function automatic lkb_fault_target pair_target(int pe);
    lkb_fault_target made;
    made.kind  = lkb_retry_ctl::pair_kind;
    made.pe    = pe;
    made.index = lkb_retry_ctl::pair_bit;
    return made;
  endfunction

  task automatic pair_plan();
    int first_pe = -1;
    int second_pe = -1;
    if (lkb_retry_ctl::pair_fired) return;
    if (pair_wait < 0) begin
      if (op_issue && issues == lkb_retry_ctl::plan_at_issue) begin
        pair_wait = lkb_retry_ctl::pair_after;
        pair_skipped = 0;
      end
      return;
    end
    if (pair_wait > 0) begin
      pair_wait--;
      return;
    end
    if ($test$plusargs("PAIR_TRACE"))
      $display(
          "pair search %0d: busy %b chain %b fire0 %b fire1 %b link %b%b%b%b",
          lkb_tb_top.ctl.cycle,
          pe_busy,
          slot_chain,
          fire[0],
          fire[1],
          lkb_tb_top.dut.u_mmarray.g_pe[3].u_pe.link_valid_reg,
          lkb_tb_top.dut.u_mmarray.g_pe[2].u_pe.link_valid_reg,
          lkb_tb_top.dut.u_mmarray.g_pe[1].u_pe.link_valid_reg,
          lkb_tb_top.dut.u_mmarray.g_pe[0].u_pe.link_valid_reg
      );
    for (int a = 0; a < `LKB_NUM_PE && first_pe < 0; a++) begin
      if (!pe_busy[a] || pass_age[a] < lkb_retry_ctl::pair_min_age) continue;
      if (!lkb_tb_top.u_fault_inject.live(pair_target(a))) continue;
      for (int b = a + 1; b < `LKB_NUM_PE && first_pe < 0; b++) begin
        if (!pe_busy[b] || slot_chain[b] == slot_chain[a]) continue;
        if (pass_age[b] < lkb_retry_ctl::pair_min_age) continue;
        if (!lkb_tb_top.u_fault_inject.live(pair_target(b))) continue;
        first_pe  = a;
        second_pe = b;
      end
    end
    if (first_pe < 0) return;
    if (pair_skipped < lkb_retry_ctl::pair_skip) begin
      pair_skipped++;
      return;
    end
    lkb_retry_ctl::pair_pe[0] = first_pe;
    lkb_retry_ctl::pair_pe[1] = second_pe;
    lkb_retry_ctl::pair_chain[0] = slot_chain[first_pe];
    lkb_retry_ctl::pair_chain[1] = slot_chain[second_pe];
    for (int k = 0; k < 2; k++) begin
      lkb_fault_target flipped = pair_target(lkb_retry_ctl::pair_pe[k]);
      if (lkb_retry_ctl::pair_mask[k])
        lkb_tb_top.u_fault_inject.poke(flipped, !lkb_tb_top.u_fault_inject.peek(flipped));
    end
    lkb_retry_ctl::pair_fired = 1;
    lkb_retry_ctl::pair_cycle = lkb_tb_top.ctl.cycle;
  endtask

  // Words of an output region that do not hold the code of zero, read through the macro models
  task automatic check_cleared();
    int base = int'(`LKB_HB_IO_BASE) + int'(`LKB_HB_IO_STRIDE) * lkb_retry_ctl::clear_check_slot +
        int'(`LKB_IO_OFF_OUT);
    int dirty = 0;
    for (int i = 0; i < lkb_retry_ctl::clear_check_words; i++) begin
      int word = base + i;
      if (lkb_tb_top.u_fault_inject.bank_peek(
              int'(`LKB_BANK_HB), word % 2, word / 2
          ) != lkb_fault_ctl::zero_code)
        dirty++;
    end
    lkb_retry_ctl::clear_check_dirty   = dirty;
    lkb_retry_ctl::clear_check_request = 0;
  endtask
endmodule

bind lkb_tb_top lkb_retry_monitor u_retry_monitor (.clk(clk));
