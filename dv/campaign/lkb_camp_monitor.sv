// Commit digests, snapshots and flips of the recovery campaign, bound into the testbench top

`include "lkb_defs.vh"

module lkb_camp_monitor (
    input logic clk
);
  import lkb_tb_pkg::*;

  lkb_camp_state state ();

  wire job_start = lkb_tb_top.dut.job_start;
  wire op_issue = lkb_tb_top.dut.op_issue;
  wire op_commit = lkb_tb_top.dut.op_commit;
  wire op_retry = lkb_tb_top.dut.op_retry;
  wire op_abort = lkb_tb_top.dut.op_abort;
  wire cpl_valid = lkb_tb_top.dut.cpl_valid;

  wire [4:0] alarm_valid = {
    lkb_tb_top.dut.arr_alarm_valid,
    lkb_tb_top.dut.fadd_alarm_valid,
    lkb_tb_top.dut.resid_alarm_valid,
    lkb_tb_top.dut.seq_alarm_valid,
    lkb_tb_top.dut.mem_alarm_valid
  };
  wire [`LKB_ALARM_W-1:0] alarm_record[5];
  assign alarm_record[4] = lkb_tb_top.dut.arr_alarm;
  assign alarm_record[3] = lkb_tb_top.dut.fadd_alarm;
  assign alarm_record[2] = lkb_tb_top.dut.resid_alarm;
  assign alarm_record[1] = lkb_tb_top.dut.seq_alarm;
  assign alarm_record[0] = lkb_tb_top.dut.mem_alarm;

  function automatic longint unsigned digest();
    longint unsigned h = state.memory_hash();
    for (int id = 0; id < state.NUM_VARS; id++)
    if (state.var_kept(id) && state.kept_now(id)) h = state.mix(h, state.var_hash(id));
    return h;
  endfunction

  // Hash of every variable, for finding what keeps a run from converging
  task automatic dump(string path);
    int fd = $fopen(path, "w");
    if (fd == 0) return;
    $fdisplay(fd, "memory %016x", state.memory_hash());
    for (int id = 0; id < state.NUM_VARS; id++) begin
      bit kept = state.var_kept(id) && state.kept_now(id);
      $fdisplay(fd, "%0d %0d %016x %s", id, kept, state.var_hash(id), state.var_name(id));
    end
    $fclose(fd);
  endtask

  int dump_at = -1;
  string dump_dir = ".";
  string trace_path = "";
  int trace_fd;
  bit trace_child;
  initial begin
    void'($value$plusargs("CAMP_DUMP_AT=%d", dump_at));
    void'($value$plusargs("CAMP_DUMP_DIR=%s", dump_dir));
    void'($value$plusargs("CAMP_TRACE=%s", trace_path));
  end

  // Commit and issue trace of one run, for finding how its schedule differs
  task automatic trace(string text);
    if (trace_path == "") return;
    if (trace_fd == 0 || trace_child != lkb_camp_ctl::child) begin
      string path = trace_path;
      if (lkb_camp_ctl::child) path = $sformatf("%s.flip%0d", trace_path, lkb_camp_ctl::mine.flip);
      trace_child = lkb_camp_ctl::child;
      trace_fd = $fopen(path, "w");
    end
    $fdisplay(trace_fd, "%s", text);
    $fflush(trace_fd);
  endtask

  // A fault-free run records the digest at every commit, and the parent of
  // the forked runs checks that it repeats them
  task automatic on_commit(longint unsigned cycle);
    int index = lkb_camp_ctl::commits++;
    longint unsigned value = digest();
    int golden;
    longint shift;
    if (index == dump_at)
      dump($sformatf(
           "%s/%s_%0d.txt",
           dump_dir,
           lkb_camp_ctl::child ? $sformatf(
               "flip%0d", lkb_camp_ctl::mine.flip
           ) : "golden",
           index
           ));
    trace($sformatf(
          "commit %0d %0d chain %0d %016x", index, cycle, lkb_tb_top.dut.commit_chain, value));
    if (lkb_camp_ctl::mode == CAMP_GOLDEN) begin
      lkb_camp_ctl::commit_cycle.push_back(cycle);
      lkb_camp_ctl::commit_digest.push_back(value);
      return;
    end
    if (!lkb_camp_ctl::child) begin
      if (index >= lkb_camp_ctl::commit_digest.size() ||
          value != lkb_camp_ctl::commit_digest[index] || cycle != lkb_camp_ctl::commit_cycle[index])
        lkb_camp_ctl::mismatches++;
      return;
    end
    if (cycle <= lkb_camp_ctl::mine.cycle) return;
    if (++lkb_camp_ctl::since_flip % 100 == 0) lkb_camp_yield();

    // The digest holds lkb_seq's count of committed operations, so it names the
    // fault-free commit it equals. A commit pulse that a rollback takes back
    // leaves our own count one ahead, which is why we look the digest up.
    golden = lkb_camp_ctl::golden_index.exists(value) ? lkb_camp_ctl::golden_index[value] : -1;
    shift  = golden < 0 ? 0 : longint'(cycle) - longint'(lkb_camp_ctl::commit_cycle[golden]);

    // A run carried on after converging must repeat every later fault-free
    // commit, with the same shift in time
    if (lkb_camp_ctl::converged) begin
      lkb_camp_ctl::follow++;
      if (golden != lkb_camp_ctl::follow || shift != lkb_camp_ctl::shift) begin
        if (lkb_camp_ctl::diverged_at < 0) lkb_camp_ctl::diverged_at = index;
        lkb_camp_ctl::follow = golden;
      end
      return;
    end

    // Converged: two successive commits equal two successive fault-free ones,
    // with the same shift, and every operation issued before the flip had
    // committed at the first of them. The second commit is that of the
    // operation in flight beside the first.
    if (golden < 0 || golden + 1 < lkb_camp_ctl::issued_at_flip) begin
      lkb_camp_ctl::matched_at = -1;
      return;
    end
    if (lkb_camp_ctl::matched_at < 0 || golden != lkb_camp_ctl::matched_at + 1 ||
        shift != lkb_camp_ctl::shift) begin
      lkb_camp_ctl::matched_at = golden;
      lkb_camp_ctl::shift = shift;
      return;
    end
    lkb_camp_ctl::converged = 1;
    lkb_camp_ctl::converged_at = golden;
    lkb_camp_ctl::follow = golden - lkb_camp_ctl::skew;
    if (!lkb_camp_ctl::mine.confirm)
      lkb_camp_child_exit(lkb_camp_ctl::result(
                          lkb_camp_ctl::alarms != 0 ? "recovered" : "no_effect", "-"));
  endtask

  task automatic start_flips(longint unsigned cycle);
    while (lkb_camp_ctl::next_flip < lkb_camp_ctl::plan.size() &&
           lkb_camp_ctl::plan[lkb_camp_ctl::next_flip].cycle <= cycle) begin
      lkb_camp_flip entry = lkb_camp_ctl::plan[lkb_camp_ctl::next_flip++];
      string log = "";
      int forked;
      if (lkb_camp_ctl::child_log_dir != "")
        log = $sformatf("%s/flip%0d.log", lkb_camp_ctl::child_log_dir, entry.flip);
      forked = lkb_camp_fork(entry.flip, lkb_camp_ctl::max_alive, log);
      if (forked < 0) begin
        lkb_report::check(0, $sformatf("campaign: fork failed at flip %0d", entry.flip));
        continue;
      end
      if (forked == 0) continue;
      lkb_camp_ctl::child = 1;
      lkb_camp_ctl::mine  = entry;
      lkb_camp_ctl::plan.delete();
      lkb_camp_ctl::next_flip = 0;
      lkb_camp_ctl::issued_at_flip = lkb_camp_ctl::issues;
      lkb_camp_ctl::fork_cpu = lkb_camp_cpu();
      lkb_camp_ctl::hang_limit = lkb_camp_ctl::job_end + (lkb_camp_ctl::job_end - lkb_camp_ctl::job_start) / 2;
      // The bound checkers state fault-free invariants, which a flip may break
      // on its way to an alarm, so a run is judged by its outcome alone
      $assertoff;
      state.flip(entry.var_id, entry.position);
      return;
    end
  endtask

  bit retry_seen;

  // Everything is looked at after the clock edge
  always @(negedge clk) begin
    longint unsigned cycle;
    cycle = lkb_tb_top.ctl.cycle;
    if (lkb_camp_ctl::mode != CAMP_OFF) begin
      if (job_start) begin
        lkb_camp_ctl::commits = 0;
        lkb_camp_ctl::issues = 0;
        lkb_camp_ctl::job_running = 1;
        if (lkb_camp_ctl::mode == CAMP_GOLDEN) lkb_camp_ctl::job_start = cycle;
      end
      if (lkb_camp_ctl::child) begin
        for (int source = 0; source < 5; source++) begin
          if (alarm_valid[source]) begin
            lkb_camp_ctl::alarms++;
            lkb_camp_ctl::last_alarm = alarm_record[source];
          end
        end
        if (op_retry && !retry_seen) lkb_camp_ctl::retries++;
        if (op_abort) lkb_camp_ctl::aborts++;
        if (cycle > lkb_camp_ctl::hang_limit)
          lkb_camp_child_exit(lkb_camp_ctl::result("hang", "-"));
      end
      retry_seen = op_retry;
      if (op_issue && lkb_camp_ctl::job_running) begin
        lkb_camp_ctl::issues++;
        trace($sformatf(
              "issue %0d chain %0d code %0d",
              cycle,
              lkb_tb_top.dut.op_desc[`LKB_OP_CHAIN],
              lkb_tb_top.dut.op_desc[`LKB_OP_CODE]
              ));
      end
      if (op_retry) trace($sformatf("retry %0d one %0d", cycle, lkb_tb_top.dut.retry_one));
      if (op_commit && lkb_camp_ctl::job_running) on_commit(cycle);
      if (cpl_valid && lkb_camp_ctl::job_running) begin
        lkb_camp_ctl::job_running = 0;
        if (lkb_camp_ctl::mode == CAMP_GOLDEN) lkb_camp_ctl::job_end = cycle;
      end
      if (lkb_camp_ctl::mode == CAMP_FORK && !lkb_camp_ctl::child) start_flips(cycle);
    end
  end
endmodule

bind lkb_tb_top lkb_camp_monitor u_camp_monitor (.clk(clk));
