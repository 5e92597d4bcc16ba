// Cycle targets of the full build, with and without a retired PE

class lkb_perf_tests extends lkb_checker_fault_tests;

  function new(lkb_env env, string cases_dir);
    super.new(env, cases_dir);
  endfunction

  // One job timed from the outside: the submit response to the completion
  // interrupt must agree with the completion record's own count
  task run_timed(lkb_job timed, string name);
    bit [31:0] head0;
    bit [31:0] head1;
    longint unsigned submitted;
    longint unsigned completed;
    int polls = 0;
    env.model.predict(timed);
    env.load_inputs(timed);
    env.set_int_en(1);
    env.submit_ok(timed);
    submitted = env.ctl.cycle;
    while (!env.ctl.cb.irq && polls < 20_000_000) begin
      @(env.ctl.cb);
      polls++;
    end
    completed = env.ctl.cycle;
    lkb_report::check(env.ctl.cb.irq, {name, ": no completion interrupt"});
    env.read_reg(`LKB_REG_CQ_HEAD0, head0);
    env.read_reg(`LKB_REG_CQ_HEAD1, head1);
    env.write_reg(`LKB_REG_CQ_POP, 32'd1);
    env.set_int_en(0);
    env.board.shape_cycles.delete();
    env.board.completed(head0, head1);
    env.read_output(int'(timed.io_slot), lkb_env::output_words(timed.nbits), name);
    $display(
        "measured %s %s: completion record %0d cycles, testbench %0d cycles from submit to interrupt",
        lkb_report::target_name, name, head1, completed - submitted);
    lkb_report::check(
        completed - submitted >= longint'(head1) && completed - submitted <= longint'(head1) + 64,
        $sformatf(
        "%s: completion record says %0d cycles, the testbench saw %0d from submit to interrupt",
        name,
        head1,
        completed - submitted
        ));
  endtask

  // Pair period of the exponentiation and overlap of the two chains, from
  // the issue and commit times of the job just run. With no budget the
  // figures are printed only.
  task report_pairs(string name, int pair_budget);
    longint unsigned starts[$];
    longint unsigned gaps[$];
    longint unsigned offsets[$];
    longint unsigned latency_sum = 0;
    int latency_count = 0;
    int first;
    int last_p = -1;
    keep_trace();
    first = last_table_write() + 1;
    foreach (ops[i]) if (i >= first && ops[i].is_mm() && ops[i].ctx == `LKB_CTX_P) last_p = i;
    for (int i = first; i < last_p; i++) begin
      if (!ops[i].is_mm() || ops[i].ctx != `LKB_CTX_P) continue;
      starts.push_back(lkb_fault_ctl::issue_cycle[i]);
    end
    for (int i = 1; i < starts.size(); i++) gaps.push_back(starts[i] - starts[i-1]);
    gaps.sort();

    // Start of each q chain multiplication after the p chain one before it
    for (int i = first, p_start = -1; i < last_p; i++) begin
      if (!ops[i].is_mm()) continue;
      if (ops[i].ctx == `LKB_CTX_P) p_start = i;
      else if (ops[i].ctx == `LKB_CTX_Q && p_start >= 0) begin
        offsets.push_back(lkb_fault_ctl::issue_cycle[i] - lkb_fault_ctl::issue_cycle[p_start]);
        p_start = -1;
      end
    end
    offsets.sort();

    // Issue to commit of each p chain multiplication, commits in issue order per chain
    begin
      int commit_index[2] = '{0, 0};
      longint unsigned commits[2][$];
      foreach (lkb_fault_ctl::commit_cycle[i])
      commits[lkb_fault_ctl::commit_chain[i]].push_back(lkb_fault_ctl::commit_cycle[i]);
      foreach (ops[i]) begin
        int chain = ops[i].chain;
        if (commit_index[chain] >= commits[chain].size()) break;
        if (i >= first && i < last_p && ops[i].is_mm() && ops[i].ctx == `LKB_CTX_P) begin
          latency_sum += commits[chain][commit_index[chain]] - lkb_fault_ctl::issue_cycle[i];
          latency_count++;
        end
        commit_index[chain]++;
      end
    end
    $display(
        "measured %s %s: %0d multiplications issued while another was in flight, at most %0d in flight",
        lkb_report::target_name, name, lkb_fault_ctl::mm_overlap, lkb_fault_ctl::mm_inflight_max);
    if (offsets.size() != 0)
      $display(
          "measured %s %s: q chain multiplication starts %0d cycles after the p chain one (median of %0d)",
          lkb_report::target_name,
          name,
          offsets[offsets.size()/2],
          offsets.size()
      );
    if (latency_count != 0)
      $display(
          "measured %s %s: p chain multiplication, issue to commit, %0d cycles on average",
          lkb_report::target_name,
          name,
          latency_sum / latency_count
      );
    if (gaps.size() == 0) begin
      lkb_report::check(0, {name, ": no exponentiation multiplications in the trace"});
      return;
    end
    // The pair period is an estimate of the architecture, not a limit of the specification,
    // so it is printed beside the estimate and never fails the run
    if (pair_budget > 0)
      $display(
          "measured %s %s, p and q multiplication pair: %0d cycles (median of %0d, estimate %0d)",
          lkb_report::target_name,
          name,
          gaps[gaps.size()/2],
          gaps.size(),
          pair_budget
      );
    else
      $display(
          "measured %s %s, p and q multiplication pair: %0d cycles (median of %0d)",
          lkb_report::target_name,
          name,
          gaps[gaps.size()/2],
          gaps.size()
      );
  endtask

  // RSA_CRT signature, blinded by 64 bits, optionally after a PE was retired
  task test_rsa_timed(string name, string key_name, longint unsigned limit, int pair_budget,
                      bit retire_one);
    lkb_key first = key({key_name, "_a"});
    lkb_key second = key({key_name, "_b"});
    lkb_job signing;
    env.start();
    env.probe_percent = 0;
    first.blind(64);
    second.blind(64);
    if (retire_one) retire_pe(first.nbits);
    env.load_key(first, 0);
    signing = crt_job(first, 0, 0, first.m);
    run_timed(signing, name);
    if (signing.status == `LKB_STAT_OK) begin
      cycle_target(name, longint'(signing.cycles), limit);
      // The issue trace comes from the fault injector, which only the long runs' flat model has
      if ($test$plusargs("LONG")) report_pairs(name, pair_budget);
    end else unmeasured(name, signing);

    // Same lengths, other values: same count (long runs only)
    if ($test$plusargs("LONG") && !retire_one) begin
      env.load_key(second, 1);
      env.run_one(crt_job(second, 1, 1, rand_below(second.n)));
    end
    if (retire_one) disarm();
    else env.check_clean(name);
  endtask

  // A permanent a_i fault in PE 2, found in a multiplication job, retires the
  // PE; it stays in place for the measured jobs
  task retire_pe(int nbits);
    lkb_key modulus = modulus_key(nbits, 17);
    lkb_job finder;
    bit [7:0] allowed[$];
    bit [31:0] retired;
    env.load_key(modulus, 1);
    arm_stuck(target(FI_PE_A, 2, 3), 1, -1, 0);
    finder = job(`LKB_JOB_MONTMUL, modulus, 1, 3);
    run_faulted(finder, allowed, "a_i bit 3 stuck at 1 in PE 2");
    expect_fired("a_i bit 3 stuck at 1 in PE 2");
    env.read_reg(`LKB_REG_RETIRED, retired);
    lkb_report::check(retired == 32'h4, $sformatf(
                      "RETIRED 0x%08x after the PE 2 fault, 0x00000004 expected", retired));
    $display("PE 2 retired (RETIRED 0x%08x) before the measured job", retired);
  endtask

  // 2,048-bit multiplication with one PE retired
  task test_mul_retired();
    lkb_key modulus = modulus_key(2048, 17);
    lkb_job product;
    bit [31:0] cycles;
    env.start();
    env.probe_percent = 0;
    retire_pe(2048);
    env.load_key(modulus, 0);
    product = job(`LKB_JOB_MONTMUL, modulus, 0, 0);
    run_timed(product, "2,048-bit MONTMUL, one PE retired");
    env.read_reg(`LKB_REG_CYC_MUL, cycles);
    if (product.status == `LKB_STAT_OK)
      cycle_target("CYC_MUL 2048-bit, one PE retired", longint'(cycles), 520);
    else unmeasured("CYC_MUL 2048-bit, one PE retired", product);
    disarm();
  endtask

  task run(string name);
    case (name)
      "rsa2048": test_rsa_timed("RSA-2048 CRT", "2048", 360_000, 214, 0);
      "rsa4096": test_rsa_timed("RSA-4096 CRT", "4096", 1_450_000, 418, 0);
      "rsa2048_retired": test_rsa_timed("RSA-2048 CRT, one PE retired", "2048", 720_000, 0, 1);
      "rsa4096_retired": test_rsa_timed("RSA-4096 CRT, one PE retired", "4096", 2_900_000, 0, 1);
      "mul_retired": test_mul_retired();
      // Pair period and overlap of the last job (a 512-bit key), printed only,
      // because the budget table has no figure for four PEs
      "crt": begin
        super.run(name);
        report_pairs("RSA_CRT 0512", 0);
      end
      default: super.run(name);
    endcase
  endtask
endclass
