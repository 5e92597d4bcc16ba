// Recovery campaign: one RSA_CRT job, snapshots at planned flips, outcome of each run

import "DPI-C" function int lkb_camp_open(input string path);
import "DPI-C" function int lkb_camp_fork(
  input int flip,
  input int max_alive,
  input string child_log
);
import "DPI-C" function void lkb_camp_wait_all();
import "DPI-C" function void lkb_camp_yield();
import "DPI-C" function real lkb_camp_cpu();
import "DPI-C" function void lkb_camp_slots(
  input string dir,
  input int count
);
import "DPI-C" function void lkb_camp_result(input string text);
import "DPI-C" function void lkb_camp_child_exit(input string text);

typedef enum int {
  CAMP_OFF,
  CAMP_GOLDEN,
  CAMP_FORK
} lkb_camp_mode;

// One planned flip
typedef struct {
  int flip;
  int var_id;
  int position;
  longint unsigned cycle;
  bit confirm;
} lkb_camp_flip;

// Shared with the bound monitor
class lkb_camp_ctl;
  static lkb_camp_mode mode;
  static string golden_path;
  static int max_alive = 5;
  static string child_log_dir;

  // Off by this many commits after converging, so that a test of the carried
  // runs can show that they report a departure
  static int skew;

  // Fault-free run: commit times and digests of the job
  static longint unsigned job_start;
  static longint unsigned job_end;
  static longint unsigned commit_cycle[$];
  static longint unsigned commit_digest[$];
  static int golden_index[longint unsigned];
  static bit job_running;
  static int commits;
  static int issues;
  static int mismatches;

  static lkb_camp_flip plan[$];
  static int next_flip;

  // The run of this process, once it is a child
  static bit child;
  static lkb_camp_flip mine;
  static int alarms;
  static int retries;
  static int aborts;
  static bit [`LKB_ALARM_W-1:0] last_alarm;
  static int issued_at_flip;
  static int since_flip;
  static real fork_cpu;
  static int matched_at = -1;
  static bit converged;
  static int converged_at = -1;
  static int follow;
  static int diverged_at = -1;
  static longint shift;
  static longint unsigned hang_limit;

  static function string alarm_text();
    if (alarms == 0) return "none";
    return $sformatf(
        "src%0d/pe%0d/word%0d/detail%04x",
        last_alarm[`LKB_AL_SRC],
        last_alarm[`LKB_AL_PE],
        last_alarm[`LKB_AL_WORD],
        last_alarm[`LKB_AL_DETAIL]
    );
  endfunction

  // One line per run, parsed by dv/campaign/campaign.py
  static function string result(string outcome, string status);
    return $sformatf(
        "result %0d %s converged_at=%0d shift=%0d confirm=%0d diverged_at=%0d alarms=%0d retries=%0d aborts=%0d status=%s last_alarm=%s cpu=%0.1f",
        mine.flip,
        outcome,
        converged_at,
        converged ? shift : 0,
        mine.confirm,
        diverged_at,
        alarms,
        retries,
        aborts,
        status,
        alarm_text(),
        lkb_camp_cpu() - fork_cpu
    );
  endfunction

  static function void load_golden(string path);
    int fd = $fopen(path, "r");
    string line;
    lkb_report::check(fd != 0, {"golden file missing: ", path});
    if (fd == 0) return;
    while ($fgets(
        line, fd
    ) > 0) begin
      int index;
      longint unsigned cycle;
      longint unsigned digest;
      if ($sscanf(line, "job %d %d", job_start, job_end) == 2) continue;
      if ($sscanf(line, "commit %d %d %h", index, cycle, digest) == 3) begin
        lkb_report::check(index == commit_cycle.size(), {"golden file out of order: ", line});
        lkb_report::check(!golden_index.exists(digest), {"golden digest repeats: ", line});
        golden_index[digest] = index;
        commit_cycle.push_back(cycle);
        commit_digest.push_back(digest);
      end
    end
    $fclose(fd);
    lkb_report::check(job_end > job_start && commit_cycle.size() != 0, {
                      "golden file without a job: ", path});
  endfunction

  static function void load_plan(string path);
    int fd = $fopen(path, "r");
    string line;
    lkb_report::check(fd != 0, {"plan file missing: ", path});
    if (fd == 0) return;
    while ($fgets(
        line, fd
    ) > 0) begin
      lkb_camp_flip entry;
      string group;
      string name;
      int confirm;
      if ($sscanf(
              line,
              "flip %d %d %d %d %s %s %d",
              entry.flip,
              entry.var_id,
              entry.position,
              entry.cycle,
              group,
              name,
              confirm
          ) != 7)
        continue;
      entry.confirm = confirm != 0;
      if (plan.size() != 0)
        lkb_report::check(entry.cycle >= plan[$].cycle, {"plan not sorted by cycle: ", line});
      plan.push_back(entry);
    end
    $fclose(fd);
  endfunction
endclass

class lkb_camp_tests extends lkb_perf_tests;

  function new(lkb_env env, string cases_dir);
    super.new(env, cases_dir);
  endfunction

  // The job runs with the completion interrupt and no bus traffic, so that
  // the host side of a run that retried is the same as that of the
  // fault-free run, only later
  task run_job(lkb_job signing, output bit [31:0] head0, output bit [31:0] head1);
    env.model.predict(signing);
    env.load_inputs(signing);
    env.set_int_en(1);
    env.submit_ok(signing);
    while (!env.ctl.cb.irq) @(env.ctl.cb);
    env.read_reg(`LKB_REG_CQ_HEAD0, head0);
    env.read_reg(`LKB_REG_CQ_HEAD1, head1);
    env.write_reg(`LKB_REG_CQ_POP, 32'd1);
    env.set_int_en(0);
  endtask

  // Outcome of a run that did not end by convergence
  task classify(lkb_job signing, bit [31:0] head0);
    word_q_t words;
    bit [1:0] resp[$];
    bit [7:0] status = head0[23:16];
    bit readable = 0;
    bit correct = 1;
    bit zero = 1;
    string outcome;
    env.window_read(lkb_env::io_base(int'(signing.io_slot)) + int'(`LKB_IO_OFF_OUT),
                    lkb_env::output_words(signing.nbits), words, resp);
    foreach (words[i]) begin
      if (resp[i] == RESP_OKAY) readable = 1;
      if (words[i] != 0) zero = 0;
      if (resp[i] != RESP_OKAY || words[i] != lkb_bn_word(signing.exp_result, i)) correct = 0;
    end
    if (!head0[31] || head0[15:0] != signing.tag) outcome = "unclassified";
    else if (status == `LKB_STAT_OK && correct)
      outcome = lkb_camp_ctl::alarms != 0 ? "recovered" : "no_effect";
    else if (status != `LKB_STAT_OK && !readable && zero) outcome = "fault";
    else if (readable) outcome = "wrong_release";
    else outcome = "unclassified";
    if (lkb_camp_ctl::converged &&
        ((outcome != "recovered" && outcome != "no_effect") || lkb_camp_ctl::diverged_at >= 0))
      outcome = "disagree";
    lkb_camp_child_exit(lkb_camp_ctl::result(outcome, $sformatf("%02x", status)));
  endtask

  task test_campaign();
    string key_name = "2048_a";
    string path;
    string slot_dir = "";
    int slots = 0;
    int blind_bits = 64;
    lkb_key signer;
    lkb_job signing;
    bit [31:0] head0;
    bit [31:0] head1;
    void'($value$plusargs("CAMP_KEY=%s", key_name));
    void'($value$plusargs("CAMP_BLIND=%d", blind_bits));
    void'($value$plusargs("CAMP_MAX=%d", lkb_camp_ctl::max_alive));
    void'($value$plusargs("CAMP_SLOTS=%s", slot_dir));
    void'($value$plusargs("CAMP_PARALLEL=%d", slots));
    void'($value$plusargs("CAMP_CHILD_LOGS=%s", lkb_camp_ctl::child_log_dir));
    void'($value$plusargs("CAMP_SKEW=%d", lkb_camp_ctl::skew));
    if (!$value$plusargs("CAMP_GOLDEN=%s", lkb_camp_ctl::golden_path)) begin
      lkb_report::check(0, "campaign: +CAMP_GOLDEN is required");
      return;
    end
    if ($value$plusargs("CAMP_PLAN=%s", path)) begin
      lkb_camp_ctl::load_golden(lkb_camp_ctl::golden_path);
      lkb_camp_ctl::load_plan(path);
      if (!$value$plusargs("CAMP_RESULTS=%s", path) || lkb_camp_open(path) == 0) begin
        lkb_report::check(0, "campaign: cannot open the results file (+CAMP_RESULTS)");
        return;
      end
      lkb_camp_ctl::mode = CAMP_FORK;
    end else lkb_camp_ctl::mode = CAMP_GOLDEN;

    lkb_camp_slots(slot_dir, slots);
    env.start();
    env.probe_percent = 0;
    signer = key(key_name);
    if (blind_bits > 0) signer.blind(blind_bits);
    env.load_key(signer, 0);
    signing = crt_job(signer, 0, 0, rand_below(signer.n));
    $display("campaign: key %s, dp and dq blinded by %0d bits, %s", key_name, blind_bits,
             lkb_camp_ctl::mode == CAMP_FORK ? $sformatf
             ("%0d planned flips", lkb_camp_ctl::plan.size()) : "fault-free run");
    run_job(signing, head0, head1);

    // A child gets here when it did not converge, or converged and is carried to the end
    if (lkb_camp_ctl::child) classify(signing, head0);

    env.board.shape_cycles.delete();
    env.board.completed(head0, head1);
    env.read_output(int'(signing.io_slot), lkb_env::output_words(signing.nbits), "campaign job");
    lkb_report::check(signing.status == `LKB_STAT_OK,
                      "campaign: the fault-free job did not end OK");
    $display("measured %s campaign job: %0d cycles, %0d commits, %0.1f s of processor time",
             lkb_report::target_name, head1, lkb_camp_ctl::commits, lkb_camp_cpu());
    if (lkb_camp_ctl::mode == CAMP_GOLDEN) write_golden(lkb_camp_ctl::golden_path);
    else begin
      lkb_camp_wait_all();
      lkb_report::check(lkb_camp_ctl::next_flip == lkb_camp_ctl::plan.size(), $sformatf(
                        "campaign: %0d of %0d planned flips were started",
                        lkb_camp_ctl::next_flip,
                        lkb_camp_ctl::plan.size()
                        ));
      lkb_report::check(lkb_camp_ctl::mismatches == 0, $sformatf(
                        "campaign: the fault-free run left the golden digests at %0d commits",
                        lkb_camp_ctl::mismatches
                        ));
    end
    env.check_clean("campaign job");
  endtask

  task write_golden(string path);
    int fd = $fopen(path, "w");
    lkb_report::check(fd != 0, {"cannot write ", path});
    if (fd == 0) return;
    $fdisplay(fd, "job %0d %0d", lkb_camp_ctl::job_start, lkb_camp_ctl::job_end);
    foreach (lkb_camp_ctl::commit_cycle[i])
      $fdisplay(
          fd,
          "commit %0d %0d %016x",
          i,
          lkb_camp_ctl::commit_cycle[i],
          lkb_camp_ctl::commit_digest[i]
      );
    $fclose(fd);
  endtask

  task run(string name);
    if (name == "campaign") test_campaign();
    else super.run(name);
  endtask
endclass
