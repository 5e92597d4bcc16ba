// Retry of one chain of a pair, with the real lkb_fmgr, in the test class

localparam int RETRY_PE = 1;

// Faulted pairs whose other chain had committed, so that a plain flush retried the one left
int alone_flushes;

`define LKB_DP_RETRY_PE u_mmarray.g_pe[RETRY_PE].u_pe

// Every wait here is bounded, so that a broken datapath ends the run at once
task automatic retry_wait_idle(int limit, string what);
  int waited = 0;
  while (!(arr_idle && fadd_idle && resid_idle)) begin
    tick();
    if (++waited > limit) begin
      score.check(0, {"chain retry: datapath never idle ", what});
      finish_test();
    end
  end
endtask

// The pair as lkb_seq issues it. With fault_chain >= 0 one CSA sum bit of PE RETRY_PE is flipped
// for a cycle in a pass of that chain, at the first product cycle at least `after` cycles past
// the first issue in which the PE has run the pass for three cycles. span is the number of cycles
// from the first issue to the last commit, and fault_at the cycle of the flip (-1 if none).
task automatic retry_pair(lkb_dp_op ops[2], bit first, int fault_chain, int after,
                          output longint span, output longint fault_at);
  int commits0[2] = fm_commits;
  int again0[2] = fm_retries_one;
  int again_seen[2] = '{0, 0};
  int all0 = fm_retries_all;
  int flushes0 = fm_flushes;
  int aborts0 = fm_aborts;
  int waited = 0;
  longint start;
  bit injected = 0;
  bit bad = 0;
  bit both_flushed = 0;

  fault_at = -1;
  fm_job_start = 1'b1;
  tick();
  fm_job_start  = 1'b0;
  alarm_mark    = alarms.size();
  expect_alarms = fault_chain >= 0;
  issue(ops[first]);
  start = issue_cycle[first];
  issue(ops[!first]);

  while (fm_commits[0] == commits0[0] || fm_commits[1] == commits0[1]) begin
    if (!injected && fault_chain >= 0 && cycle - start >= after && `LKB_DP_RETRY_PE.prod_on &&
        u_mmarray.slot_chain_reg[RETRY_PE] == fault_chain[0] &&
        u_mmarray.pe_busy[RETRY_PE] && u_mmarray.busy_d1_reg[RETRY_PE] &&
        u_mmarray.busy_d2_reg[RETRY_PE]) begin
      fault_bit = !`LKB_DP_RETRY_PE.u_prod_tree.g_layer[1].g_fa[0].s[7];
      force `LKB_DP_RETRY_PE.u_prod_tree.g_layer[1].g_fa[0].s[7] = fault_bit;
      fault_at = cycle - start;
      tick();
      release `LKB_DP_RETRY_PE.u_prod_tree.g_layer[1].g_fa[0].s[7];
      injected = 1;
      continue;
    end

    // lkb_seq issues the dropped operation again in the cycle after the retry
    for (int c = 0; c < 2; c++) begin
      if (fm_retries_one[c] - again0[c] > again_seen[c]) begin
        again_seen[c]++;
        issue(ops[c]);
      end
    end
    if (fm_aborts != aborts0) begin
      bad = 1;
      break;
    end

    // A flush of both chains re-issues what has not committed, in order. It is expected only
    // when the other chain had committed before the fault.
    if (fm_retries_all != all0) begin
      bit left[2];
      tick();
      all0 = fm_retries_all;
      for (int c = 0; c < 2; c++) left[c] = fm_commits[c] == commits0[c];
      if (left[0] && left[1]) both_flushed = 1;
      if (left[first]) issue(ops[first]);
      if (left[!first]) issue(ops[!first]);
      continue;
    end
    tick();
    if (++waited > 4 * op_limit(ops[0])) begin
      score.check(0, "chain retry: pair never committed");
      finish_test();
    end
  end

  retry_wait_idle(op_limit(ops[0]), "after a pair");
  wait_cycles(4);
  expect_alarms = 1'b0;
  span = (fm_commit_cycle[0] > fm_commit_cycle[1] ? fm_commit_cycle[0] : fm_commit_cycle[1]) -
      start;
  if (fault_chain < 0) begin
    score.check(!bad && fm_flushes == flushes0 && alarms.size() == alarm_mark,
                "chain retry: fault-free pair alarmed or was retried");
  end else if (injected) begin
    score.check(!bad && !both_flushed, $sformatf(
                "chain retry: fault on chain %0d at %0d flushed both chains", fault_chain, fault_at));
    score.check(again_seen[!fault_chain] == 0 &&
                (again_seen[fault_chain] == 1 || fm_flushes != flushes0), $sformatf(
                "chain retry: fault on chain %0d at %0d gave retries %0d/%0d of chains 0/1",
                fault_chain, fault_at, again_seen[0], again_seen[1]));
    if (fm_flushes != flushes0) alone_flushes++;
  end
  if (bad || both_flushed) begin
    $display("chain retry: fault on chain %0d at %0d ended in an abort or a flush of both chains",
             fault_chain, fault_at);
    span = -1;
    return;
  end
endtask

// The retry of one chain costs at most one multiplication plus 100 cycles. The cost is the extra
// number of cycles the pair needs to commit, against the same pair without the fault, at the
// worst fault point.
task automatic test_chainretry();
  int sizes_here[$];
  if (NUM_PE == 32) sizes_here = '{32, 64};
  else sizes_here = '{MAX_WORDS >= 16 ? 16 : MAX_WORDS};
  use_fmgr = 1'b1;
  wait_cycles(4);

  foreach (sizes_here[i]) begin
    int s = sizes_here[i];
    big_t np = rng.modulus(s);
    big_t nq = rng.modulus(s);
    lkb_dp_op ops[2];
    big_t a[2];
    big_t b[2];
    lkb_mm_result r[2];
    longint single, base, span, fault_at, worst;
    int worst_chain = 0;
    longint worst_at = 0;
    int points = 0;
    int commits0;

    load_ctx(`LKB_CTX_P, np, s);
    load_ctx(`LKB_CTX_Q, nq, s);
    for (int c = 0; c < 2; c++) begin
      big_t n = c ? nq : np;
      ops[c] = mm_op(c[0], c ? `LKB_CTX_Q : `LKB_CTX_P, s + 1);
      a[c] = rand_a(s + 1);
      b[c] = rand_b(n, s);
      r[c] = lkb_dp_ref::mm(a[c], s + 1, b[c], n);
      load_operands(ops[c], a[c], b[c]);
    end

    // One multiplication alone, issue to commit
    fm_job_start = 1'b1;
    tick();
    fm_job_start = 1'b0;
    commits0 = fm_commits[0];
    issue(ops[0]);
    for (int waited = 0; fm_commits[0] == commits0; waited++) begin
      tick();
      if (waited > op_limit(ops[0])) begin
        score.check(0, "chain retry: one multiplication alone never committed");
        finish_test();
      end
    end
    single = fm_commit_cycle[0] - issue_cycle[0];
    retry_wait_idle(op_limit(ops[0]), "after one multiplication");
    wait_cycles(4);

    for (int first = 0; first < 2; first++) begin
      retry_pair(ops, first[0], -1, 0, base, fault_at);
      check_mm(ops[0], a[0], b[0], r[0]);
      check_mm(ops[1], a[1], b[1], r[1]);
      worst = 0;
      points = 0;
      alone_flushes = 0;

      // Fault points every 8 cycles on each chain, until that chain's passes on the PE are over
      for (int k = 0; k < 2; k++) begin
        int chain = k ? !first : first;
        for (int after = 0; after < base + 8; after += 8) begin
          retry_pair(ops, first[0], chain, after, span, fault_at);
          if (fault_at < 0) break;
          if (after > 0 && fault_at < after) break;
          points++;
          if (span >= 0) begin
            check_mm(ops[0], a[0], b[0], r[0]);
            check_mm(ops[1], a[1], b[1], r[1]);
          end
          if (span >= 0 && span - base > worst) begin
            worst = span - base;
            worst_chain = chain;
            worst_at = fault_at;
          end
          if (span < 0) worst = 1 << 20;
          after = int'(fault_at);
        end
      end

      $display(
          "chain retry: s=%0d chain %0d first, one MM %0d, pair %0d, worst retry %0d cycles (fault on chain %0d at %0d, %0d fault points, %0d after the other commit), limit %0d",
          s, first, single, base, worst, worst_chain, worst_at, points, alone_flushes,
          single + 100);

      // The specification's workloads are the pairs of RSA-2048 and RSA-4096
      if (NUM_PE == 32)
        score.check(worst <= single + 100, $sformatf(
                    "chain retry: s=%0d retry costs %0d cycles, over one MM plus 100 (%0d)", s,
                    worst, single + 100));
      score.check(points > 0, $sformatf("chain retry: s=%0d no fault point reached", s));
    end
  end
  use_fmgr = 1'b0;
endtask
