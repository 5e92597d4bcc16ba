// Retry of one chain at the top level: corner cases and a fault soak

// Shared with the bound monitor
class lkb_retry_ctl;
  // Alarms at the inputs of lkb_fmgr and its decisions, since the job started
  static longint unsigned alarm_cycle[$];
  static int alarm_unit[$];
  static bit [`LKB_ALARM_W-1:0] alarm_record[$];
  static bit alarm_one[$];
  static int alarm_mm[$];
  static longint unsigned retry_cycle[$];
  static bit retry_single[$];
  static bit retry_chain[$];
  static longint unsigned flush_cycle[$];
  static longint unsigned abort_cycle[$];

  // Link flips in passes of one operation: its issue, then each issue again
  static int arm_count;
  static bit plan_armed;
  static int plan_at_issue;
  static int plan_stages;
  static int stage_pe[3];
  static int stage_bit[3];
  static int stage_pass[3];
  static int stage_offset[3];
  static int stage_after[3];
  static bit [`LKB_OP_W-1:0] plan_desc;
  static bit plan_chain;
  static int stage_now;
  static longint unsigned stage_issue[3];
  static bit stage_fired[3];
  static longint unsigned stage_cycle[3];
  static int stage_hit_pe[3];

  // Sequencer flip at a set number of cycles after the planned issue
  static bit pending_armed;
  static int pending_delay;
  static lkb_fault_target pending_target;
  static bit pending_fired;
  static longint unsigned pending_cycle;

  // Flips in two PEs of different chains in one cycle
  static bit pair_armed;
  static int pair_after;
  static int pair_skip;
  static int pair_min_age;
  static lkb_fault_kind pair_kind;
  static int pair_bit;
  static bit pair_mask[2];
  static bit pair_fired;
  static int pair_pe[2];
  static bit pair_chain[2];
  static longint unsigned pair_cycle;

  // Bound checkers off from a soak fault until the next reset
  static bit checkers_off_at_flip;
  static bit checkers_on_request;

  // Backdoor look at one output region
  static bit clear_check_request;
  static int clear_check_slot;
  static int clear_check_words;
  static int clear_check_dirty;

  static function void clear_record();
    alarm_cycle.delete();
    alarm_unit.delete();
    alarm_record.delete();
    alarm_one.delete();
    alarm_mm.delete();
    retry_cycle.delete();
    retry_single.delete();
    retry_chain.delete();
    flush_cycle.delete();
    abort_cycle.delete();
  endfunction

  static function void clear_plans();
    arm_count++;
    plan_armed = 0;
    plan_at_issue = -1;
    plan_stages = 0;
    stage_now = -1;
    plan_desc = '0;
    plan_chain = 0;
    for (int i = 0; i < 3; i++) begin
      stage_pe[i] = 0;
      stage_bit[i] = 7;
      stage_pass[i] = 0;
      stage_offset[i] = 3;
      stage_after[i] = 0;
      stage_issue[i] = 0;
      stage_fired[i] = 0;
      stage_cycle[i] = 0;
      stage_hit_pe[i] = -1;
    end
    pending_armed = 0;
    pending_delay = 0;
    pending_fired = 0;
    pending_cycle = 0;
    pair_armed = 0;
    pair_after = 0;
    pair_skip = 0;
    pair_min_age = 3;
    pair_kind = FI_PE_LINK;
    pair_bit = 7;
    pair_mask = '{1, 1};
    pair_fired = 0;
    pair_cycle = 0;
  endfunction
endclass

// Outcome counts of the soak, per target
class lkb_soak_count;
  int runs;
  int single;
  int idle;
  int quiet;
  int recovered;
  int faulted;
  int verified;
  int broken;
endclass

class lkb_retry_tests extends lkb_perf_tests;
  lkb_key signer;
  bit [`LKB_OP_W-1:0] clean_trace[$];
  longint unsigned clean_issue[$];
  longint unsigned clean_commit[$];

  function new(lkb_env env, string cases_dir);
    super.new(env, cases_dir);
  endfunction

  // Clean job and its trace

  task start_signer(string name = "0256_a");
    signer = key(name);
    env.start();
    learn_zero_code();
    env.probe_percent = 10;
    env.load_key(signer, 1);
  endtask

  task clean_crt();
    run_clean(crt_job(signer, 1, 1, signer.m));
    clean_trace  = lkb_fault_ctl::trace;
    clean_issue  = lkb_fault_ctl::issue_cycle;
    clean_commit = lkb_fault_ctl::commit_cycle;
    clean_chains = lkb_fault_ctl::commit_chain;
  endtask

  function longint unsigned clean_commit_of(int at);
    int index = commit_of(at);
    return index >= 0 ? clean_commit[index] : 0;
  endfunction

  // The second multiplication of a pair of the two chains at or after an issue
  // index: issued while the other chain's multiplication is still in flight
  function int find_pair(int start);
    for (int i = (start < 1 ? 1 : start); i < ops.size(); i++) begin
      if (!ops[i].is_mm() || !ops[i-1].is_mm() || ops[i].chain == ops[i-1].chain) continue;
      if (clean_issue[i] < clean_commit_of(i - 1)) return i;
    end
    return -1;
  endfunction

  // Plans

  function void plan_stage(int stage, int pe, int pass = 0, int offset = 3, int after = 0);
    lkb_retry_ctl::stage_pe[stage] = pe;
    lkb_retry_ctl::stage_pass[stage] = pass;
    lkb_retry_ctl::stage_offset[stage] = offset;
    lkb_retry_ctl::stage_after[stage] = after;
    if (stage + 1 > lkb_retry_ctl::plan_stages) lkb_retry_ctl::plan_stages = stage + 1;
  endfunction

  function void arm_plan(int at_issue);
    lkb_retry_ctl::plan_at_issue = at_issue;
    lkb_retry_ctl::plan_armed = 1;
  endfunction

  task disarm_all();
    lkb_retry_ctl::clear_plans();
    disarm();
  endtask

  // First alarm record at or after a cycle, -1 if none
  function int alarm_after(longint unsigned cycle, int unit = -1);
    foreach (lkb_retry_ctl::alarm_cycle[i])
    if (lkb_retry_ctl::alarm_cycle[i] >= cycle && (unit < 0 || lkb_retry_ctl::alarm_unit[i] == unit))
      return i;
    return -1;
  endfunction

  function int retry_after(longint unsigned cycle);
    foreach (lkb_retry_ctl::retry_cycle[i]) if (lkb_retry_ctl::retry_cycle[i] >= cycle) return i;
    return -1;
  endfunction

  function bit flush_between(longint unsigned from, longint unsigned to);
    foreach (lkb_retry_ctl::flush_cycle[i])
    if (lkb_retry_ctl::flush_cycle[i] >= from && lkb_retry_ctl::flush_cycle[i] <= to) return 1;
    return 0;
  endfunction

  function int single_retries();
    int count = 0;
    foreach (lkb_retry_ctl::retry_single[i]) count += lkb_retry_ctl::retry_single[i];
    return count;
  endfunction

  function string alarm_text(int i);
    bit [`LKB_ALARM_W-1:0] record;
    if (i < 0) return "none";
    record = lkb_retry_ctl::alarm_record[i];
    return $sformatf(
        "unit %0d source %0d chain %0d PE %0d word %0d iter %0d one %0d, %0d MM in flight, cycle %0d",
        lkb_retry_ctl::alarm_unit[i],
        record[`LKB_AL_SRC],
        record[`LKB_AL_CHAIN],
        record[`LKB_AL_PE],
        record[`LKB_AL_WORD],
        record[`LKB_AL_ITER],
        lkb_retry_ctl::alarm_one[i],
        lkb_retry_ctl::alarm_mm[i],
        lkb_retry_ctl::alarm_cycle[i]
    );
  endfunction

  task show_decisions(string what);
    foreach (lkb_retry_ctl::retry_cycle[i])
      $display(
          "%s: retry at cycle %0d, %s",
          what,
          lkb_retry_ctl::retry_cycle[i],
          lkb_retry_ctl::retry_single[i] ? $sformatf(
              "of chain %0d alone", lkb_retry_ctl::retry_chain[i]
          ) : string'("after a flush")
      );
    foreach (lkb_retry_ctl::abort_cycle[i])
      $display("%s: abort at cycle %0d", what, lkb_retry_ctl::abort_cycle[i]);
  endtask

  // Error log

  static function bit is_pe_source(bit [3:0] source);
    return source >= `LKB_ASRC_PE_CSA && source <= `LKB_ASRC_PE_PASS;
  endfunction

  // Entries with an action, from a PE source when pe_only is set, of a chain
  // and naming a PE (-1 for any)
  function int count_entries(bit [63:0] entries[$], bit [2:0] action, bit pe_only = 0,
                             int chain = -1, int pe = -1);
    int count = 0;
    foreach (entries[i]) begin
      if (entries[i][`LKB_ELOG_ACT] != action) continue;
      if (pe_only && !is_pe_source(entries[i][`LKB_ELOG_SRC])) continue;
      if (chain >= 0 && int'(entries[i][`LKB_ELOG_CHAIN]) != chain) continue;
      if (pe >= 0 && int'(entries[i][`LKB_ELOG_PE]) != pe) continue;
      count++;
    end
    return count;
  endfunction

  // Status, output region and the backdoor view of the region after an ending other than OK
  task expect_closed(lkb_job faulted, string what);
    bit [31:0] status;
    int polls = 0;
    env.read_reg(`LKB_REG_STATUS, status);
    lkb_report::check(!status[12+int'(faulted.io_slot)], $sformatf(
                      "%s: STATUS 0x%08x shows I/O slot %0d open", what, status, faulted.io_slot));
    lkb_retry_ctl::clear_check_slot = int'(faulted.io_slot);
    lkb_retry_ctl::clear_check_words = lkb_env::output_words(faulted.nbits);
    lkb_retry_ctl::clear_check_request = 1;
    while (lkb_retry_ctl::clear_check_request && polls < 10) begin
      @(env.ctl.cb);
      polls++;
    end
    lkb_report::check(!lkb_retry_ctl::clear_check_request, {what, ": output region look did not run"
                      });
    lkb_report::check(
        lkb_retry_ctl::clear_check_dirty == 0, $sformatf(
        "%s: %0d words of the output region not cleared", what, lkb_retry_ctl::clear_check_dirty));
  endtask

  task expect_clean_log(bit [63:0] entries[$], string what);
    lkb_report::check(count_entries(entries, `LKB_ACT_RETIRE) == 0 && count_entries(
                      entries, `LKB_ACT_ABORT) == 0, {what, ": retire or abort entry"});
  endtask

  // 1. A sequencer alarm while the issue again of one chain is pending. A run
  // without it gives the cycle of the retry of one chain (R) and of the issue
  // again. A frame flip, which raises SEQ in the next cycle, then puts the
  // sequencer alarm in cycle R - 1 (the chain flush still open), R (the retry)
  // and R + 1 (the retry given, the operation not yet issued again).
  task test_rollback_pending();
    bit [7:0] none[$];
    int pair;
    int tried = 0;
    start_signer();
    clean_crt();
    pair = find_pair(nth_mm_after(last_table_write() + 1, 20));
    if (!found(pair, "a pair of the exponentiation")) return;

    for (int role = 0; role < 2; role++) begin
      int at = pair - 1 + role;
      int retry;
      longint unsigned issue;
      longint unsigned retry_at;
      longint unsigned again_at;
      lkb_job faulted;
      string what = $sformatf(
          "rollback pending, %s of the pair", role != 0 ? string'("second") : string'("first")
      );

      lkb_retry_ctl::clear_plans();
      plan_stage(0, 1);
      arm_plan(at);
      faulted = crt_job(signer, 1, 1, rand_below(signer.n));
      run_faulted(faulted, none, {what, ", without the sequencer flip"});
      lkb_report::check(lkb_retry_ctl::stage_fired[0], {what, ": the link flip was never made"});
      retry = retry_after(lkb_retry_ctl::stage_cycle[0]);
      issue = lkb_retry_ctl::stage_issue[0];
      if (retry < 0 || !lkb_retry_ctl::retry_single[retry]) begin
        $display("%s: the flip gave no retry of one chain", what);
        show_decisions(what);
        disarm_all();
        continue;
      end
      retry_at = lkb_retry_ctl::retry_cycle[retry];
      again_at = lkb_retry_ctl::stage_issue[1];
      $display(
          "%s: chain %0d retried alone %0d cycles after its issue and issued again %0d cycles after the retry",
          what, lkb_retry_ctl::plan_chain, retry_at - issue, again_at - retry_at);
      disarm_all();
      tried++;

      for (int shift = -1; shift <= 1; shift++) begin
        int seq_alarm;
        bit chain;
        bit [63:0] entries[$];
        string case_what = $sformatf(
            "%s, sequencer alarm at the retry %s%0d",
            what,
            shift < 0 ? string'("") : string'("+"),
            shift
        );
        lkb_retry_ctl::clear_plans();
        plan_stage(0, 1);
        lkb_retry_ctl::pending_target = target(FI_SEQ_FRAME, 0, 0);
        lkb_retry_ctl::pending_delay  = int'(retry_at - issue) + shift - 2;
        lkb_retry_ctl::pending_armed  = 1;
        arm_plan(at);
        faulted = crt_job(signer, 1, 1, rand_below(signer.n));
        run_faulted(faulted, none, case_what);
        lkb_report::check(lkb_retry_ctl::pending_fired, {
                          case_what, ": the frame flip was never made"});
        seq_alarm = alarm_after(lkb_retry_ctl::pending_cycle, 3);
        $display("%s: frame flip at %0d, sequencer alarm %s", case_what,
                 lkb_retry_ctl::pending_cycle, alarm_text(seq_alarm));
        show_decisions(case_what);
        if (seq_alarm >= 0) begin
          longint alarm_at = longint'(lkb_retry_ctl::alarm_cycle[seq_alarm]) -
              longint'(lkb_retry_ctl::stage_issue[0]);
          lkb_report::check(alarm_at == longint'(retry_at - issue) + longint'(shift), $sformatf(
                            "%s: the sequencer alarm came %0d cycles from the retry",
                            case_what,
                            alarm_at - longint'(retry_at - issue)
                            ));
          lkb_report::check(
              flush_between(
              lkb_retry_ctl::alarm_cycle[seq_alarm], lkb_retry_ctl::alarm_cycle[seq_alarm] + 64), {
              case_what, ": no flush after the sequencer alarm"});
        end else lkb_report::check(0, {case_what, ": the frame flip raised no sequencer alarm"});
        chain = lkb_retry_ctl::plan_chain;
        disarm_all();
        read_job_log(faulted, entries);
        lkb_report::check(seq_reason_logged(entries, 4'd9) && count_entries(
                          entries, `LKB_ACT_ROLLBACK) != 0, {
                          case_what, ": no ROLLBACK entry of a SEQ alarm with the frame reason"});
        lkb_report::check(count_entries(entries, `LKB_ACT_RETRY, 1, int'(chain)) != 0, {
                          case_what, ": no RETRY entry of the PE alarm"});
        expect_clean_log(entries, case_what);
        expect_regs_after(case_what, 0, 0);
        show_job_log(case_what, faulted);
      end
    end
    lkb_report::check(tried != 0, "rollback pending: no link flip gave a retry of one chain");
    env.run_one(crt_job(signer, 1, 2, rand_below(signer.n)));
  endtask

  // Both entries of the cycle in which PE errors of both chains arrived: each
  // with its chain, PE and word as its single flip gave them, the entry of the
  // lower PE logged first, so one index above the other (0 is the newest)
  task check_pair_entries(bit [63:0] entries[$], int pe[2], bit chain[2], int word[2], string what);
    int at[2] = '{-1, -1};
    int low = pe[0] < pe[1] ? 0 : 1;
    for (int k = 0; k < 2; k++) begin
      foreach (entries[i]) begin
        if (at[k] >= 0) break;
        if (entries[i][`LKB_ELOG_ACT] == `LKB_ACT_RETRY && is_pe_source(entries[i][`LKB_ELOG_SRC]) &&
            entries[i][`LKB_ELOG_CHAIN] == chain[k] && int'(entries[i][`LKB_ELOG_PE]) == pe[k] &&
            int'(entries[i][`LKB_ELOG_WORD]) == word[k])
          at[k] = i;
      end
      lkb_report::check(at[k] >= 0, $sformatf(
                        "%s: no RETRY entry of chain %0d naming PE %0d and word %0d", what, chain[k],
                        pe[k], word[k]));
    end
    if (at[0] >= 0 && at[1] >= 0)
      lkb_report::check(at[low] == at[1-low] + 1, $sformatf(
                        "%s: the entry of PE %0d is at index %0d and that of PE %0d at %0d",
                        what, pe[low], at[low], pe[1-low], at[1-low]));
  endtask

  // 2. PE errors of both chains in one cycle. Each flip alone is run first, at
  // the same point, so that the double run is known to raise both errors in
  // the same cycle.
  task test_two_chains();
    bit [7:0] none[$];
    int pair;
    bit done = 0;
    start_signer();
    clean_crt();
    pair = find_pair(nth_mm_after(last_table_write() + 1, 20));
    if (!found(pair, "a pair of the exponentiation")) return;

    for (int candidate = 0; candidate < 8 && !done; candidate++) begin
      lkb_fault_kind kind = candidate < 4 ? FI_PE_A : FI_PE_LINK;
      int skip = candidate % 4;
      longint unsigned offset[2];
      bit one_chain[2];
      int pe[2];
      int alarm_pe[2];
      int word[2];
      bit chain[2];
      bit usable = 1;
      string what;

      // Each flip alone
      for (int k = 0; k < 2; k++) begin
        lkb_job faulted = crt_job(signer, 1, 1, rand_below(signer.n));
        int first;
        what = $sformatf("two chains, %s candidate %0d, flip %0d alone", kind.name(), skip, k);
        lkb_retry_ctl::clear_plans();
        lkb_retry_ctl::pair_kind = kind;
        lkb_retry_ctl::pair_after = 2;
        lkb_retry_ctl::pair_skip = skip;
        lkb_retry_ctl::pair_mask = '{k == 0, k == 1};
        lkb_retry_ctl::plan_at_issue = pair;
        lkb_retry_ctl::pair_armed = 1;
        run_faulted(faulted, none, what);
        if (!lkb_retry_ctl::pair_fired) begin
          $display("%s: no two PEs of different chains found", what);
          usable = 0;
          disarm_all();
          break;
        end
        pe[k] = lkb_retry_ctl::pair_pe[k];
        chain[k] = lkb_retry_ctl::pair_chain[k];
        first = alarm_after(lkb_retry_ctl::pair_cycle);
        $display("%s: PE %0d of chain %0d flipped at cycle %0d, first alarm %s", what, pe[k],
                 chain[k], lkb_retry_ctl::pair_cycle, alarm_text(first));
        show_decisions(what);
        if (first < 0 || lkb_retry_ctl::alarm_unit[first] != 0) usable = 0;
        else begin
          bit [`LKB_ALARM_W-1:0] record = lkb_retry_ctl::alarm_record[first];
          offset[k] = lkb_retry_ctl::alarm_cycle[first] - lkb_retry_ctl::pair_cycle;
          one_chain[k] = lkb_retry_ctl::alarm_one[first];
          alarm_pe[k] = int'(record[`LKB_AL_PE]);
          word[k] = int'(record[`LKB_AL_WORD]);
          if (!is_pe_source(record[`LKB_AL_SRC])) usable = 0;
        end
        disarm_all();
      end
      if (!usable || offset[0] != offset[1] || !one_chain[0] || !one_chain[1]) begin
        $display(
            "two chains, %s candidate %0d: the single flips are not both tied to their chain in the same cycle",
            kind.name(), skip);
        continue;
      end

      // Both together
      begin
        lkb_job faulted = crt_job(signer, 1, 1, rand_below(signer.n));
        bit [63:0] entries[$];
        bit [`LKB_OP_W-1:0] victims[$];
        int first;
        what = $sformatf(
            "two chains, %s of PE %0d (chain %0d) and PE %0d (chain %0d) in one cycle",
            kind.name(),
            pe[0],
            chain[0],
            pe[1],
            chain[1]
        );
        lkb_retry_ctl::clear_plans();
        lkb_retry_ctl::pair_kind = kind;
        lkb_retry_ctl::pair_after = 2;
        lkb_retry_ctl::pair_skip = skip;
        lkb_retry_ctl::plan_at_issue = pair;
        lkb_retry_ctl::pair_armed = 1;
        run_faulted(faulted, none, what);
        lkb_report::check(
            lkb_retry_ctl::pair_fired && lkb_retry_ctl::pair_pe[0] == pe[0] &&
                          lkb_retry_ctl::pair_pe[1] == pe[1],
            {what, ": the double flip did not land where the single ones did"});
        first = alarm_after(lkb_retry_ctl::pair_cycle);
        $display("%s: first alarm %s", what, alarm_text(first));
        show_decisions(what);
        lkb_report::check(
            first >= 0 && lkb_retry_ctl::alarm_cycle[first] - lkb_retry_ctl::pair_cycle == offset[0],
            {what, ": no alarm in the cycle the single flips gave"});
        if (first >= 0)
          lkb_report::check(!lkb_retry_ctl::alarm_one[first], {
                            what, ": the alarm is tied to one chain although both chains erred"});
        lkb_report::check(single_retries() == 0, {what, ": a retry of one chain"});
        lkb_report::check(first >= 0 && flush_between(
                          lkb_retry_ctl::alarm_cycle[first], lkb_retry_ctl::alarm_cycle[first] + 64
                          ), {what, ": no flush after the alarm"});

        // The operation of each chain in flight at the flip is issued again
        for (int c = 0; c < 2; c++) begin
          int last = -1;
          foreach (lkb_fault_ctl::issue_cycle[i])
          if (lkb_fault_ctl::issue_cycle[i] <= lkb_retry_ctl::pair_cycle &&
                lkb_fault_ctl::trace[i][`LKB_OP_CHAIN] == c[0])
            last = i;
          if (last >= 0) victims.push_back(lkb_fault_ctl::trace[last]);
        end
        foreach (victims[v]) begin
          bit again = 0;
          foreach (lkb_fault_ctl::issue_cycle[i])
          if (lkb_fault_ctl::issue_cycle[i] > lkb_retry_ctl::pair_cycle &&
                lkb_fault_ctl::trace[i] == victims[v])
            again = 1;
          lkb_report::check(
              again, $sformatf(
              "%s: the operation of chain %0d was not issued again", what, victims[v][`LKB_OP_CHAIN]
              ));
        end

        disarm_all();
        read_job_log(faulted, entries);
        lkb_report::check(count_entries(entries, `LKB_ACT_RETRY, 1) != 0, {
                          what, ": no RETRY entry of a PE alarm"});
        check_pair_entries(entries, alarm_pe, chain, word, what);
        expect_clean_log(entries, what);
        expect_regs_after(what, 0, 0);
        show_job_log(what, faulted);
        done = 1;
      end
    end
    lkb_report::check(
        done,
        "two chains: no point where each single flip alone is tied to its chain in the same cycle");
    env.run_one(crt_job(signer, 1, 2, rand_below(signer.n)));
  endtask

  // 3. A second failure in the issue again of a retry of one chain: at another
  // PE, at the same PE and word, and a third failure
  task test_retry_again(string kind);
    int pair;
    int at;
    lkb_job faulted;
    bit [63:0] entries[$];
    bit [7:0] allowed[$];
    string what = {"second failure in the retry, ", kind};
    start_signer();
    clean_crt();
    pair = find_pair(nth_mm_after(last_table_write() + 1, 20));
    if (!found(pair, "a pair of the exponentiation")) return;
    at = pair - 1;

    lkb_retry_ctl::clear_plans();
    plan_stage(0, 1);
    case (kind)
      "other PE": plan_stage(1, 2);
      "same PE":  plan_stage(1, 1);
      default: begin
        plan_stage(1, 2);
        plan_stage(2, 0);
      end
    endcase
    arm_plan(at);
    faulted = crt_job(signer, 1, 1, rand_below(signer.n));
    prepare(faulted);
    if (kind == "third") faulted.exp_status = `LKB_STAT_FAULT;
    env.submit_ok(faulted);
    finish(faulted, allowed, what);
    for (int stage = 0; stage < lkb_retry_ctl::plan_stages; stage++) begin
      int first = alarm_after(lkb_retry_ctl::stage_cycle[stage]);
      lkb_report::check(lkb_retry_ctl::stage_fired[stage], $sformatf(
                        "%s: flip %0d was never made", what, stage));
      $display("%s: flip %0d at PE %0d, cycle %0d, issue at %0d, first alarm %s", what, stage,
               lkb_retry_ctl::stage_pe[stage], lkb_retry_ctl::stage_cycle[stage],
               lkb_retry_ctl::stage_issue[stage], alarm_text(first));
    end
    show_decisions(what);
    read_job_log(faulted, entries);
    show_job_log(what, faulted);

    case (kind)
      "other PE": begin
        lkb_report::check(lkb_retry_ctl::retry_cycle.size() == 2 && single_retries() == 2, {
                          what, ": not two retries of the chain alone"});
        lkb_report::check(count_entries(entries, `LKB_ACT_RETRY, 1, int'(lkb_retry_ctl::plan_chain)
                          ) >= 2, {what, ": fewer than two RETRY entries of PE alarms of the chain"
                          });
        lkb_report::check(count_entries(entries, `LKB_ACT_ROLLBACK) == 0, {
                          what, ": ROLLBACK entry, so the commits left issue order"});
        expect_clean_log(entries, what);
        expect_regs_after(what, 0, 0);
      end
      "same PE": begin
        int first = alarm_after(lkb_retry_ctl::stage_cycle[0]);
        int again = alarm_after(lkb_retry_ctl::stage_cycle[1]);
        bit [`LKB_ALARM_W-1:0] original;
        bit [`LKB_ALARM_W-1:0] retried;
        if (first < 0 || again < 0) begin
          lkb_report::check(0, {what, ": a flip raised no alarm"});
          disarm_all();
          return;
        end
        original = lkb_retry_ctl::alarm_record[first];
        retried  = lkb_retry_ctl::alarm_record[again];
        lkb_report::check(
            original[`LKB_AL_PE] == retried[`LKB_AL_PE] &&
                          original[`LKB_AL_WORD] == retried[`LKB_AL_WORD] &&
                          is_pe_source(
            original[`LKB_AL_SRC]) && is_pe_source(retried[`LKB_AL_SRC]), {
            what, ": the retry did not alarm at the PE and word of the original"});
        lkb_report::check(
            lkb_retry_ctl::retry_single.size() >= 2 && lkb_retry_ctl::retry_single[0] &&
                          !lkb_retry_ctl::retry_single[1],
            {what, ": not a retry of the chain alone, then a full flush for the retirement"});
        lkb_report::check(count_entries(entries, `LKB_ACT_RETIRE, 1, -1, int'(original[`LKB_AL_PE])
                          ) != 0, $sformatf(
                          "%s: no RETIRE entry naming PE %0d", what, original[`LKB_AL_PE]));
        lkb_report::check(count_entries(entries, `LKB_ACT_ABORT) == 0, {what, ": ABORT entry"});
        expect_regs_after(what, 0, 32'h1 << original[`LKB_AL_PE]);

        // Later jobs on the remaining PEs
        env.run_one(crt_job(signer, 1, 2, rand_below(signer.n)));
        env.run_one(job(`LKB_JOB_MONTMUL, signer, 1, 3));
        env.run_one(crt_job(signer, 1, 0, signer.m));
        expect_regs_after({what, ", later jobs"}, 0, 32'h1 << original[`LKB_AL_PE]);

        // A transient in another PE of the same operation, with one PE retired
        what = "transient in PE 2 with one PE retired";
        lkb_retry_ctl::clear_plans();
        plan_stage(0, original[`LKB_AL_PE] == 2 ? 0 : 2);
        arm_plan(at);
        faulted = crt_job(signer, 1, 1, rand_below(signer.n));
        run_faulted(faulted, allowed, what);
        lkb_report::check(lkb_retry_ctl::stage_fired[0], {what, ": the link flip was never made"});
        $display("%s: first alarm %s", what, alarm_text(alarm_after(lkb_retry_ctl::stage_cycle[0])
                 ));
        show_decisions(what);
        read_job_log(faulted, entries);
        lkb_report::check(count_entries(entries, `LKB_ACT_RETRY, 1) != 0, {
                          what, ": no RETRY entry of a PE alarm"});
        expect_clean_log(entries, what);
        expect_regs_after(what, 0, 32'h1 << original[`LKB_AL_PE]);
      end
      default: begin
        lkb_report::check(single_retries() == 2 && lkb_retry_ctl::abort_cycle.size() == 1, {
                          what, ": not two retries of the chain alone and one abort"});
        lkb_report::check(count_entries(entries, `LKB_ACT_ABORT) != 0, {what, ": no ABORT entry"});
        lkb_report::check(count_entries(entries, `LKB_ACT_RETIRE) == 0, {what, ": RETIRE entry"});
        expect_closed(faulted, what);
        expect_regs_after(what, 1, 0);
        env.run_one(crt_job(signer, 1, 2, rand_below(signer.n)));

        // The same failures again with ABORT_THRESH at 2 lock the engine
        what = "third failure in the retry at ABORT_THRESH 2";
        env.write_reg(`LKB_REG_ABORT_THRESH, 2);
        lkb_retry_ctl::clear_plans();
        plan_stage(0, 1);
        plan_stage(1, 2);
        plan_stage(2, 0);
        arm_plan(at);
        faulted = crt_job(signer, 1, 3, rand_below(signer.n));
        prepare(faulted);
        faulted.exp_status = `LKB_STAT_FAULT;
        env.submit_ok(faulted);
        finish(faulted, allowed, what);
        show_decisions(what);
        repeat (50) @(env.ctl.cb);
        env.board.flush();
        env.expect_reg(`LKB_REG_STATUS, 32'h4, 32'h4, {what, ": STATUS.LOCKED"});
        env.expect_reg(`LKB_REG_INT_STATUS, 32'h2, 32'h2, {what, ": INT_STATUS.LOCK"});
        expect_regs_after(what, 2, 0);
        read_log(entries);
        lkb_report::check(count_entries(entries, `LKB_ACT_LOCK) == 1, {what, ": no LOCK entry"});
        expect_closed(faulted, what);
        env.wait_sweep();
        begin
          bit [1:0] resp;
          env.reg_write(`LKB_REG_JOB_SUBMIT, 1, resp);
          lkb_report::check(resp == RESP_SLVERR, {what, ": submission accepted while locked"});
        end
        for (int slot = 0; slot < 4; slot++)
        env.read_output(slot, lkb_env::output_words(signer.nbits), {what, ", after the lock"});
      end
    endcase
    disarm_all();
  endtask

  // 4. A permanent fault in one PE while both chains are in flight: the PE is
  // retired, the job ends with the right result, and later jobs run without
  // it. The fault appears either in the middle of a pair (two cycles after
  // the issue of its second multiplication) or at the issue of its first one.
  task test_permanent(bit at_start);
    int pair;
    lkb_job faulted;
    bit [63:0] entries[$];
    bit [7:0] allowed[$];
    string what = $sformatf(
        "a_i bit 5 of PE 2 stuck at 1 from %s",
        at_start ? string'("the issue of the first multiplication of a pair") :
                            string'("the middle of a pair")
    );
    start_signer();
    clean_crt();
    pair = find_pair(nth_mm_after(last_table_write() + 1, 20));
    if (!found(pair, "a pair of the exponentiation")) return;
    $display("%s: pair of issues %0d (chain %0d) and %0d (chain %0d)", what, pair - 1,
             ops[pair-1].chain, pair, ops[pair].chain);
    lkb_retry_ctl::clear_plans();
    if (at_start) arm_stuck(target(FI_PE_A, 2, 5), 1, pair - 1, 0);
    else arm_stuck(target(FI_PE_A, 2, 5), 1, pair, 2);
    faulted = crt_job(signer, 1, 1, rand_below(signer.n));
    run_faulted(faulted, allowed, what);
    expect_fired(what);
    $display("%s: first alarm %s", what, alarm_text(alarm_after(lkb_fault_ctl::fired_cycle)));
    show_decisions(what);
    read_job_log(faulted, entries);
    show_job_log(what, faulted);
    lkb_report::check(count_entries(entries, `LKB_ACT_RETIRE, 1, -1, 2) != 0, {
                      what, ": no RETIRE entry naming PE 2"});
    lkb_report::check(count_entries(entries, `LKB_ACT_ABORT) == 0, {what, ": ABORT entry"});
    expect_regs_after(what, 0, 32'h4);

    // The fault stays, and the later jobs must run without PE 2 and without an alarm
    for (int i = 0; i < 3; i++) begin
      lkb_job later = i == 1 ? job(
          `LKB_JOB_MONTMUL, signer, 1, 2
      ) : crt_job(
          signer, 1, i, rand_below(signer.n)
      );
      string later_what = $sformatf("%s, job %0d after it", what, i);
      run_faulted(later, allowed, later_what);
      read_job_log(later, entries);
      lkb_report::check(entries.size() == 0, $sformatf(
                        "%s: %0d error log entries", later_what, entries.size()));
      if (entries.size() != 0) show_job_log(later_what, later);
    end
    expect_regs_after({what, ", later jobs"}, 0, 32'h4);
    disarm_all();
  endtask

  // 4b. Two transients in one PE of one multiplication, at different words: the
  // original fails at one word of PE 1 and its retry at another. The PE alone
  // decides the retirement, so PE 1 is retired although it is sound, and the
  // job ends with the model's result on the remaining PEs.
  task test_two_transients();
    int pair;
    int first;
    int again;
    lkb_job faulted;
    bit [63:0] entries[$];
    bit [7:0] none[$];
    bit [`LKB_ALARM_W-1:0] original;
    bit [`LKB_ALARM_W-1:0] retried;
    string what = "two transients in PE 1 at different words";
    start_signer();
    clean_crt();
    pair = find_pair(nth_mm_after(last_table_write() + 1, 20));
    if (!found(pair, "a pair of the exponentiation")) return;

    lkb_retry_ctl::clear_plans();
    plan_stage(0, 1, 0, 2);
    plan_stage(1, 1, 0, 6);
    arm_plan(pair - 1);
    faulted = crt_job(signer, 1, 1, rand_below(signer.n));
    run_faulted(faulted, none, what);
    for (int stage = 0; stage < 2; stage++)
      lkb_report::check(lkb_retry_ctl::stage_fired[stage], $sformatf(
                        "%s: flip %0d was never made", what, stage));
    first = alarm_after(lkb_retry_ctl::stage_cycle[0]);
    again = alarm_after(lkb_retry_ctl::stage_cycle[1]);
    $display("%s: first alarm %s", what, alarm_text(first));
    $display("%s: alarm of the retry %s", what, alarm_text(again));
    show_decisions(what);
    read_job_log(faulted, entries);
    show_job_log(what, faulted);
    disarm_all();
    if (first < 0 || again < 0) begin
      lkb_report::check(0, {what, ": a flip raised no alarm"});
      return;
    end
    original = lkb_retry_ctl::alarm_record[first];
    retried  = lkb_retry_ctl::alarm_record[again];
    lkb_report::check(is_pe_source(original[`LKB_AL_SRC]) && is_pe_source(retried[`LKB_AL_SRC]) &&
                      original[`LKB_AL_PE] == 1 && retried[`LKB_AL_PE] == 1, {
                      what, ": the two alarms do not both name PE 1"});
    lkb_report::check(original[`LKB_AL_WORD] != retried[`LKB_AL_WORD], {
                      what, ": the two alarms name the same word"});
    lkb_report::check(count_entries(entries, `LKB_ACT_RETIRE, 1, -1, 1) != 0, {
                      what, ": no RETIRE entry naming PE 1"});
    lkb_report::check(count_entries(entries, `LKB_ACT_ABORT) == 0, {what, ": ABORT entry"});
    expect_regs_after(what, 0, 32'h2);

    // Later jobs run on the remaining PEs
    env.run_one(crt_job(signer, 1, 2, rand_below(signer.n)));
    expect_regs_after({what, ", a later job"}, 0, 32'h2);
  endtask

  // 5. A failure in the last multiplication of one chain after the other chain
  // has finished, and one in a multiplication of the verification
  task test_last_mm();
    bit [7:0] none[$];
    int last[2] = '{-1, -1};
    int output_write;
    int at;
    int other;
    longint unsigned other_done = 0;
    int first;
    lkb_job faulted;
    bit [63:0] entries[$];
    string what;
    start_signer();
    clean_crt();
    output_write = first_output_write();
    if (!found(output_write, "the write of the output region")) return;

    // The last multiplication of each chain before Garner's vector work: the
    // chain whose last one is issued later runs it after the other has finished
    for (int i = last_table_write() + 1; i < output_write; i++) begin
      if (ops[i].is_vector() && last[0] >= 0 && last[1] >= 0) break;
      if (ops[i].is_mm()) last[ops[i].chain] = i;
    end
    if (!found(
            last[0], "the last multiplication of chain 0"
        ) || !found(
            last[1], "the last multiplication of chain 1"
        ))
      return;
    at = last[0] > last[1] ? last[0] : last[1];
    other = last[0] > last[1] ? last[1] : last[0];
    other_done = clean_commit_of(other);
    $display(
        "last multiplication: chain %0d at issue %0d (cycle %0d to %0d), chain %0d commits its last at %0d",
        ops[at].chain, at, clean_issue[at], clean_commit_of(at), ops[other].chain, other_done);
    lkb_report::check(other_done < clean_commit_of(at), "the other chain does not finish first");

    // A link flip in whichever PE still runs a pass of the chain once the other
    // chain has committed
    what = $sformatf("failure in the last multiplication of chain %0d", ops[at].chain);
    lkb_retry_ctl::clear_plans();
    plan_stage(0, -1, 0, 0,
               other_done > clean_issue[at] ? int'(other_done - clean_issue[at]) + 1 : 0);
    arm_plan(at);
    faulted = crt_job(signer, 1, 1, rand_below(signer.n));
    run_faulted(faulted, none, what);
    lkb_report::check(lkb_retry_ctl::stage_fired[0], {what, ": the link flip was never made"});
    first = alarm_after(lkb_retry_ctl::stage_cycle[0]);
    $display("%s: flip in PE %0d at cycle %0d (%0d after the issue), first alarm %s", what,
             lkb_retry_ctl::stage_hit_pe[0], lkb_retry_ctl::stage_cycle[0],
             lkb_retry_ctl::stage_cycle[0] - lkb_retry_ctl::stage_issue[0], alarm_text(first));
    show_decisions(what);
    lkb_report::check(first >= 0 && lkb_retry_ctl::alarm_mm[first] == 1, {
                      what, ": the alarm did not come with the one multiplication in flight"});
    lkb_report::check(single_retries() == 0, {
                      what, ": a retry of one chain with one multiplication in flight"});
    lkb_report::check(lkb_retry_ctl::flush_cycle.size() != 0, {what, ": no flush"});
    disarm_all();
    read_job_log(faulted, entries);
    lkb_report::check(count_entries(entries, `LKB_ACT_RETRY, 1, int'(ops[at].chain)) != 0, {
                      what, ": no RETRY entry of the chain's PE alarm"});
    expect_clean_log(entries, what);
    expect_regs_after(what, 0, 0);
    show_job_log(what, faulted);

    // The verification: every multiplication after the output write, one per run
    for (int n = 0; n < 3; n++) begin
      int point = nth_ctx_mm_after(output_write, `LKB_CTX_N, 4 * n + 1);
      what = $sformatf("failure in multiplication %0d of the verification", 4 * n + 1);
      if (!found(point, what)) break;
      lkb_retry_ctl::clear_plans();
      plan_stage(0, n % 3, 0, 3);
      arm_plan(point);
      faulted = crt_job(signer, 1, 1, rand_below(signer.n));
      run_faulted(faulted, none, what);
      lkb_report::check(lkb_retry_ctl::stage_fired[0], {what, ": the link flip was never made"});
      $display("%s: first alarm %s", what, alarm_text(alarm_after(lkb_retry_ctl::stage_cycle[0])));
      show_decisions(what);
      if (single_retries() != 0)
        lkb_report::check(lkb_retry_ctl::alarm_mm[alarm_after(lkb_retry_ctl::stage_cycle[0])] == 2,
                          {what, ": a retry of one chain with one multiplication in flight"});
      disarm_all();
      read_job_log(faulted, entries);
      lkb_report::check(count_entries(entries, `LKB_ACT_RETRY, 1) != 0, {
                        what, ": no RETRY entry of a PE alarm"});
      expect_clean_log(entries, what);
      expect_regs_after(what, 0, 0);
    end
  endtask

  static function string padded(string text);
    string out = text;
    while (out.len() < 18) out = {out, " "};
    return out;
  endfunction

  function void show_count(string name, lkb_soak_count count);
    $display("soak: %s %6d %8d %6d %10d %6d %7d %7d %10d", padded(name), count.runs, count.idle,
             count.quiet, count.recovered, count.faulted, count.verified, count.broken,
             count.single);
  endfunction

  // The operation issued last before the fault
  function void show_flip_point(string what);
    for (int i = 0; i < lkb_fault_ctl::trace.size(); i++) begin
      lkb_traced_op op;
      if (i + 1 < lkb_fault_ctl::trace.size() &&
          lkb_fault_ctl::issue_cycle[i+1] <= lkb_fault_ctl::fired_cycle)
        continue;
      op = new(lkb_fault_ctl::trace[i]);
      $display(
          "%s: fault at cycle %0d, %0d after issue %0d (opcode %0d, chain %0d, D bank %0d slot %0d)",
          what, lkb_fault_ctl::fired_cycle,
          lkb_fault_ctl::fired_cycle - lkb_fault_ctl::issue_cycle[i], i, op.opcode, op.chain,
          op.dst_bank, op.dst_slot);
      break;
    end
  endfunction

  task checkers_on();
    lkb_retry_ctl::checkers_on_request = 1;
    while (lkb_retry_ctl::checkers_on_request) @(env.ctl.cb);
  endtask

  // 6. Fault soak: short RSA_CRT jobs, each from reset with one random flip or
  // stuck-at at a random cycle. Every run must end OK with the model's result,
  // or with an abort status, its output region closed and cleared.
  typedef struct {
    lkb_fault_kind kind;
    int pes;
    int bits;
  } soak_target_t;

  function void soak_targets(output soak_target_t targets[$]);
    targets = '{
        '{FI_PE_LINK, 4, 32},
        '{FI_PE_A, 4, 32},
        '{FI_PE_B, 4, 32},
        '{FI_PE_FIX_PREV, 4, 32},
        '{FI_FIX_WORD, 1, 32},
        '{FI_ARR_ITER, 1, 8},
        '{FI_FADD_CARRY, 1, 1},
        '{FI_FADD_A_ROW, 1, 64},
        '{FI_FADD_WDATA, 1, 64},
        '{FI_FADD_DST, 1, 20},
        '{FI_FADD_PEND_DST, 2, 20},
        '{FI_FADD_OPC, 1, 4},
        '{FI_FADD_FLAG_EQ, 1, 1},
        '{FI_FADD_GE, 1, 1},
        '{FI_TAG_CODE, 1, 64 * 22},
        '{FI_TAG_VALID, 1, 64},
        '{FI_BANK_WE, 1, 2},
        '{FI_BANK_ROW, 1, `LKB_ROW_W},
        '{FI_BANK_DATA, 1, 64},
        '{FI_SEQ_FRAME, 6, 3},
        '{FI_SEQ_FRAME_COPY, 1, 24},
        '{FI_SEQ_JOB, 1, 39},
        '{FI_SEQ_JOB_COPY, 1, 32},
        '{FI_SEQ_DESC, 1, `LKB_OP_W},
        '{FI_SEQ_VERI, 1, 2},
        '{FI_SEQ_EQ, 1, 1},
        '{FI_SEQ_EA, 1, 64},
        '{FI_SEQ_TAB, 1, 4},
        '{FI_SEQ_LEN, 4, 8},
        '{FI_SEQ_EXP_INDEX, 2, 3}
    };
  endfunction

  task test_soak(string key_name, int seed, int runs, bit pe_only = 0);
    soak_target_t targets[$];
    lkb_soak_count counts[string];
    lkb_soak_count total = new();
    int span;
    int failures;
    int only = -1;
    soak_targets(targets);
    if (pe_only)
      targets = targets.find(t) with (t.kind inside {FI_PE_LINK, FI_PE_A, FI_PE_B, FI_PE_FIX_PREV});
    process::self().srandom(seed);
    start_signer(key_name);
    env.probe_percent = 0;
    clean_crt();
    span = int'(clean_issue[$] - clean_issue[0]);
    $display("soak: key %s, seed %0d, %0d runs, %0d issues over %0d cycles", key_name, seed, runs,
             clean_trace.size(), span);
    $display("soak: %0d multiplications issued while another was in flight",
             lkb_fault_ctl::mm_overlap);

    lkb_retry_ctl::checkers_off_at_flip = 1;
    void'($value$plusargs("SOAK_ONLY=%d", only));
    for (int run = 0; run < runs; run++) begin
      soak_target_t picked;
      lkb_fault_target flipped;
      bit stuck;
      bit value;
      int delay;
      lkb_job faulted;
      string name;
      string what;
      bit [31:0] head0;
      bit [31:0] head1;
      bit [63:0] entries[$];
      int failed_before = lkb_report::failed;
      string outcome;
      lkb_soak_count count;

      // Every run has a seed of its own, so that +SOAK_ONLY=run repeats it alone
      if (only >= 0 && run != only) continue;
      process::self().srandom(seed * 1000 + run);
      picked = targets[$urandom_range(targets.size()-1)];
      flipped =
          target(picked.kind, $urandom_range(picked.pes - 1), $urandom_range(picked.bits - 1));
      stuck = $urandom_range(3) == 0;
      value = 1'($urandom);
      delay = $urandom_range(span);
      faulted = crt_job(signer, 1, run % 4, rand_below(signer.n));
      name = picked.kind.name();
      what = $sformatf(
          "soak run %0d: %s %s pe %0d bit %0d at %0d cycles after the first issue",
          run,
          stuck ? $sformatf(
              "stuck-at-%0d", value
          ) : string'("flip"),
          name,
          flipped.pe,
          flipped.index,
          delay
      );

      // From reset, so that no run sees what an earlier one left behind
      if (run != 0) begin
        env.reset();
        checkers_on();
        env.wait_sweep();
        env.write_reg(`LKB_REG_ABORT_THRESH, 255);
        env.load_key(signer, 1);
      end
      if (!counts.exists(name)) counts[name] = new();
      count = counts[name];
      count.runs++;
      total.runs++;

      if (stuck) begin
        arm_stuck(flipped, value, 0, delay);
        lkb_fault_ctl::stuck_when_live = 1;
      end else arm_flip(flipped, 0, delay);
      prepare(faulted);
      env.submit_ok(faulted);
      env.wait_completion(head0, head1, 4 * span + 20000);
      disarm();
      if (!head0[31]) begin
        lkb_report::check(0, {what, ": no completion (hang)"});
        count.broken++;
        total.broken++;
        env.board.flush();
        continue;
      end
      env.write_reg(`LKB_REG_CQ_POP, 32'd1);
      if (head0[23:16] == `LKB_STAT_FAULT || head0[23:16] == `LKB_STAT_VERIFY)
        faulted.exp_status = head0[23:16];
      env.board.shape_cycles.delete();
      env.board.completed(head0, head1);
      env.board.shape_cycles.delete();
      env.read_output(int'(faulted.io_slot), lkb_env::output_words(faulted.nbits), what);
      if (faulted.status != `LKB_STAT_OK) expect_closed(faulted, what);
      read_job_log(faulted, entries);

      if (single_retries() != 0) begin
        count.single++;
        total.single++;
      end
      if (lkb_report::failed != failed_before) begin
        count.broken++;
        total.broken++;
        outcome = "FAILED";
        show_job_log(what, faulted);
        show_flip_point(what);
      end else if (!lkb_fault_ctl::fired) begin
        count.idle++;
        total.idle++;
        outcome = "not injected";
      end else if (faulted.status == `LKB_STAT_FAULT) begin
        count.faulted++;
        total.faulted++;
        outcome = "FAULT, nothing released";
      end else if (faulted.status == `LKB_STAT_VERIFY) begin
        count.verified++;
        total.verified++;
        outcome = "VERIFY, nothing released";
        show_job_log(what, faulted);
        show_flip_point(what);
      end else if (entries.size() == 0) begin
        count.quiet++;
        total.quiet++;
        outcome = "OK, no alarm";
      end else begin
        count.recovered++;
        total.recovered++;
        outcome = $sformatf(
            "OK after %0d retries, %0d of one chain",
            lkb_retry_ctl::retry_cycle.size(),
            single_retries()
        );
      end
      $display("%s: %s", what, outcome);
    end

    lkb_retry_ctl::checkers_off_at_flip = 0;
    checkers_on();
    $display("soak: %s   runs  not hit  quiet  recovered  FAULT  VERIFY  failed  one chain",
             padded("target"));
    foreach (counts[name]) show_count(name, counts[name]);
    show_count("all", total);
    failures = total.broken;
    lkb_report::check(failures == 0, $sformatf(
                      "soak: %0d runs neither recovered nor ended with a fault status and nothing released",
                      failures
                      ));
  endtask

  // 7. Destination bank flips. The bank select of lkb_fadd's destination is
  // flipped in the copy that drives the outputs while a doubling of the setup
  // writes, so the doubling would write the bank of its own source. The write
  // is held until the copies' compare has passed, so the flip must cost one
  // retry that names lkb_fadd, and every job must end with the model's result.
  task dst_recover_case(lkb_job faulted, int point, int delay, string what);
    bit [63:0] entries[$];
    bit [ 7:0] allowed[$];
    int        fadd_retries = 0;
    if (!found(point, what)) return;
    arm_flip(target(FI_FADD_DST, 0, 18), point, delay);
    lkb_retry_ctl::checkers_off_at_flip = 1;
    run_faulted(faulted, allowed, what);
    expect_fired(what);
    disarm();
    read_job_log(faulted, entries);
    foreach (entries[i]) begin
      if (entries[i][`LKB_ELOG_ACT] == `LKB_ACT_RETRY &&
          entries[i][`LKB_ELOG_SRC] == `LKB_ASRC_FADD)
        fadd_retries++;
    end
    lkb_report::check(faulted.status == `LKB_STAT_OK, $sformatf(
                      "%s: ended with status 0x%02x, not recovered", what, faulted.status));
    lkb_report::check(fadd_retries != 0, {
                      what, ": no retry on an lkb_fadd alarm in the error log"});
    if (faulted.status != `LKB_STAT_OK) begin
      expect_closed(faulted, what);
      show_job_log(what, faulted);
    end
    env.reset();
    checkers_on();
    lkb_retry_ctl::checkers_off_at_flip = 0;
    env.wait_sweep();
    env.write_reg(`LKB_REG_ABORT_THRESH, 255);
  endtask

  // Four doublings of the q context in RSA_CRT (chain 1), four flip points each
  task test_dst_bank();
    lkb_key signer = key("0095_a");
    int doublings[$];
    env.start();
    learn_zero_code();
    env.probe_percent = 0;
    env.load_key(signer, 1);
    run_clean(crt_job(signer, 1, 0, signer.m));
    foreach (ops[i]) if (ops[i].opcode == `LKB_OP_DBL && ops[i].chain) doublings.push_back(i);
    foreach (doublings[k]) begin
      if (k != 2 && k != 22 && k != doublings.size() / 2 && k != doublings.size() - 1) continue;
      for (int delay = 6; delay <= 12; delay += 2) begin
        env.load_key(signer, 1);
        dst_recover_case(crt_job(signer, 1, 1 + k % 3, rand_below(signer.n)), doublings[k], delay,
                         $sformatf(
                         "RSA_CRT, q doubling %0d (issue %0d), flip %0d cycles after its issue",
                         k,
                         doublings[k],
                         delay
                         ));
      end
    end
  endtask

  // MODEXP has no verification behind it, so a bank flip that reached memory
  // could only end in FAULT. Five doublings, four flip points each.
  task test_dst_bank_exp();
    lkb_key modulus = modulus_key(96, 64);
    env.start();
    learn_zero_code();
    env.probe_percent = 0;
    env.load_key(modulus, 0);
    run_clean(exp_job(modulus, 0));
    for (int n = 2; n < 40; n += 9) begin
      for (int delay = 6; delay <= 12; delay += 2) begin
        env.load_key(modulus, 0);
        dst_recover_case(exp_job(modulus, 1 + n % 3), nth_opcode_after(0, `LKB_OP_DBL, n), delay,
                         $sformatf(
                         "MODEXP, doubling %0d, flip %0d cycles after its issue", n, delay));
      end
    end
  endtask

  task run(string name);
    case (name)
      "retry_dst_bank": test_dst_bank();
      "retry_dst_bank_exp": test_dst_bank_exp();
      "retry_rollback": test_rollback_pending();
      "retry_two_chains": test_two_chains();
      "retry_other_pe": test_retry_again("other PE");
      "retry_same_pe": test_retry_again("same PE");
      "retry_third": test_retry_again("third");
      "retry_permanent": test_permanent(0);
      "retry_permanent_start": test_permanent(1);
      "retry_two_transients": test_two_transients();
      "retry_last_mm": test_last_mm();
      "retry_soak_a": test_soak("0064_a", 11, 40);
      "retry_soak_b": test_soak("0095_a", 23, 40);
      "retry_soak_c": test_soak("0064_b", 37, 40);
      "retry_soak_pe": test_soak("0256_a", 41, 20, 1);
      default: super.run(name);
    endcase
  endtask
endclass
