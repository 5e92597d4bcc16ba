// Retry of one chain of a pair, with the real lkb_fmgr, in the test class

localparam int RETRY_PE = 1;

// Faulted pairs whose other chain had committed, so that a plain flush retried the one left
int alone_flushes;

`define LKB_DP_RETRY_PE u_mmarray.g_pe[RETRY_PE].u_pe
`define LKB_DP_TAG_STREAM u_resid.g_stream[`LKB_RD_ARR_B].u_stream

// Fault kinds: a CSA sum bit of PE RETRY_PE, a ring buffer word, a feed word, a fix-bus word, a
// result word, the residue of a B row in its tag check, an ECC double error in a B row, and an
// ECC alarm that no chain owns (as for an exponent read), which flushes both chains
localparam int KIND_PE = 0;
localparam int KIND_RING = 1;
localparam int KIND_FEED = 2;
localparam int KIND_FIX = 3;
localparam int KIND_RESULT = 4;
localparam int KIND_TAG = 5;
localparam int KIND_ECC = 6;
localparam int KIND_SHARED = 7;
localparam int NUM_KINDS = 8;
localparam string KIND_NAME[NUM_KINDS] = '{
    "PE", "ring buffer", "feed", "fix bus", "result word", "tag check", "ECC", "shared ECC"
};

// A fault of this kind can be placed on data of the chain in this cycle
function automatic bit fault_ready(int kind, bit chain);
  case (kind)
    KIND_PE:
    return `LKB_DP_RETRY_PE.prod_on && u_mmarray.slot_chain_reg[RETRY_PE] == chain &&
        u_mmarray.pe_busy[RETRY_PE] && u_mmarray.u_alarm.busy_d1_reg[RETRY_PE] &&
        u_mmarray.u_alarm.busy_d2_reg[RETRY_PE];
    KIND_RING: return u_mmarray.u_ring.ring_count_reg != 0 && u_mmarray.sc_ring_push[chain];
    KIND_FEED: return u_mmarray.u_ring.feed_valid_reg && u_mmarray.u_ring.feed_chain_reg == chain;
    KIND_FIX: return u_mmarray.u_ring.fix_live_reg && u_mmarray.u_ring.fix_chain_reg == chain;
    KIND_RESULT: return u_mmarray.u_stream.res_valid_reg && u_mmarray.u_stream.res_chain_reg == chain;
    KIND_TAG: return `LKB_DP_TAG_STREAM.s1_valid && `LKB_DP_TAG_STREAM.s1_chain == chain;
    KIND_ECC:
    return rd_valid[`LKB_RD_ARR_B] && rd_side_out[`LKB_RD_ARR_B*SW+`LKB_SIDE_CHAIN] == chain;
    default: return 1'b1;
  endcase
endfunction

// One alarm from the stand-in for lkb_opmem, in the current cycle
task automatic ecc_alarm_pulse(bit chain, bit one);
  ecc_alarm = '0;
  ecc_alarm[`LKB_AL_SRC] = `LKB_ASRC_ECC;
  ecc_alarm[`LKB_AL_CHAIN] = chain;
  ecc_alarm[`LKB_AL_DETAIL] = 16'h1234;
  ecc_alarm_valid = 1'b1;
  ecc_alarm_one = one;
  tick();
  ecc_alarm_valid = 1'b0;
  ecc_alarm_one = 1'b0;
endtask

// Registers are flipped by deposit and hold the flip until their next load. Nets are forced for
// one cycle.
task automatic fault_inject(int kind, bit chain);
  case (kind)
    KIND_PE: begin
      fault_bit = !`LKB_DP_RETRY_PE.u_prod_tree.g_layer[1].g_fa[0].s[7];
      force `LKB_DP_RETRY_PE.u_prod_tree.g_layer[1].g_fa[0].s[7] = fault_bit;
      tick();
      release `LKB_DP_RETRY_PE.u_prod_tree.g_layer[1].g_fa[0].s[7];
    end
    KIND_RING: begin
      // The next word to be read sits in the head register
      u_mmarray.u_ring.ring_head_reg <= u_mmarray.u_ring.ring_head_reg ^ 1;
      tick();
    end
    KIND_FEED: begin
      u_mmarray.u_ring.feed_b_reg <= u_mmarray.u_ring.feed_b_reg ^ 32'h100;
      tick();
    end
    KIND_FIX: begin
      u_mmarray.u_ring.fix_word_reg <= u_mmarray.u_ring.fix_word_reg ^ 32'h4;
      tick();
    end
    KIND_RESULT: begin
      u_mmarray.u_stream.res_word_reg <= u_mmarray.u_stream.res_word_reg ^ 1;
      tick();
    end
    KIND_TAG: begin
      `LKB_DP_TAG_STREAM.s1_word0 <= `LKB_DP_TAG_STREAM.s1_word0 ^ 16'h1;
      tick();
    end
    KIND_ECC: begin
      fault_rows = rd_data ^ ((NRD * `LKB_DWORD_W)'(64'h3 << 8) << (`LKB_RD_ARR_B * `LKB_DWORD_W));
      force rd_data = fault_rows;
      tick();
      release rd_data;
      ecc_alarm_pulse(chain, 1'b1);
    end
    default: ecc_alarm_pulse(chain, 1'b0);
  endcase
endtask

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

// The pair as lkb_seq issues it. With fault_chain >= 0 a fault of the kind is placed on data of
// that chain, in the first cycle at least `after` cycles past the first issue in which it can be.
// For a PE fault that is a product cycle in which the PE has run a pass of the chain for three
// cycles. span is the number of cycles from the first issue to the last commit, and fault_at the
// cycle of the fault (-1 if none).
task automatic retry_pair(lkb_dp_op ops[2], bit first, int fault_chain, int after,
                          output longint span, output longint fault_at, input int kind = KIND_PE);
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
    if (!injected && fault_chain >= 0 && cycle - start >= after &&
        fault_ready(kind, fault_chain[0])) begin
      fault_at = cycle - start;
      fault_inject(kind, fault_chain[0]);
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
  end else if (injected && kind == KIND_SHARED) begin
    score.check(!bad && fm_flushes != flushes0, $sformatf(
                "chain retry: shared alarm at %0d was not flushed", fault_at));
    score.check(again_seen[0] == 0 && again_seen[1] == 0, $sformatf(
                "chain retry: shared alarm at %0d retried one chain", fault_at));
    if (!bad) return;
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
// worst fault point. A shared alarm flushes both chains, and its cost is reported against the
// same limit.
task automatic chain_sweep(int kinds[$], int step);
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

      foreach (kinds[m]) begin
        int kind = kinds[m];
        worst = 0;
        points = 0;
        alone_flushes = 0;

        // Fault points every step cycles on each chain, until the kind has no more place on that
        // chain
        for (int k = 0; k < 2; k++) begin
          int chain = k ? !first : first;
          for (int after = 0; after < base + 8; after += step) begin
            retry_pair(ops, first[0], chain, after, span, fault_at, kind);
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
            "chain retry: %s, s=%0d chain %0d first, one MM %0d, pair %0d, worst retry %0d cycles (fault on chain %0d at %0d, %0d fault points, %0d after the other commit), limit %0d",
            KIND_NAME[kind], s, first, single, base, worst, worst_chain, worst_at, points,
            alone_flushes, single + 100);

        // The specification's workloads are the pairs of RSA-2048 and RSA-4096. A shared alarm
        // re-runs both multiplications, but they overlap again, so it is held to the same limit.
        if (NUM_PE == 32)
          score.check(worst <= single + 100, $sformatf(
                      "chain retry: %s, s=%0d retry costs %0d cycles, over one MM plus 100 (%0d)",
                      KIND_NAME[kind], s, worst, single + 100));

        // The ring buffer holds no word when a round fits the ring
        if (kind != KIND_RING || s + 3 > 2 * NUM_PE)
          score.check(points > 0, $sformatf(
                      "chain retry: %s, s=%0d no fault point reached", KIND_NAME[kind], s));
        else
          $display("chain retry: %s, s=%0d the ring buffer holds no word, so it has no fault point",
                   KIND_NAME[kind], s);
      end
    end
  end
  use_fmgr = 1'b0;
endtask

task automatic test_chainretry();
  chain_sweep('{KIND_PE}, 8);
endtask

task automatic test_chainsrc();
  chain_sweep('{KIND_RING, KIND_FEED, KIND_FIX, KIND_RESULT, KIND_TAG, KIND_ECC, KIND_SHARED}, 8);
endtask
