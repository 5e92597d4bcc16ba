// Forced-fault tests of the test class

localparam int FAULT_PE = NUM_PE > 4 ? 5 : 1;
localparam int FAULT_WORD = 2;

`define LKB_DP_PE u_mmarray.g_pe[FAULT_PE].u_pe

int alarm_mark;

// Cycle in which PE FAULT_PE resolves in round 0, predicted from the PE before it
task automatic wait_fault_pe_resolve(output bit found);
  int waited = 0;
  found = 0;
  while (resolve_cycles[FAULT_PE-1].size() == 0) begin
    tick();
    if (++waited > 5000) return;
  end

  // PE k resolves two cycles after PE k-1
  tick();
  found = `LKB_DP_PE.resolve_valid;
  score.check(found, $sformatf(
              "fault: PE %0d did not resolve two cycles after PE %0d", FAULT_PE, FAULT_PE - 1));
endtask

task automatic fault_mm_start(int s, output lkb_dp_op op, output big_t a, output big_t b,
                              output lkb_mm_result r);
  big_t n = rng.modulus(s);
  load_ctx(`LKB_CTX_N, n, s);
  op = mm_op(0, `LKB_CTX_N, s + 1);
  a  = rng.big(s + 1);
  b  = rng.big_below(n << 1, s + 1);
  r  = lkb_dp_ref::mm(a, s + 1, b, n);
  load_operands(op, a, b);
  foreach (resolve_cycles[k]) resolve_cycles[k].delete();
  alarm_mark    = alarms.size();
  expect_alarms = 1'b1;
  issue(op);
endtask

// The faulty run must not commit and must raise the expected first alarm.
// The retry from the same sources must then commit the right value.
task automatic fault_finish(lkb_dp_op op, big_t a, big_t b, lkb_mm_result r, int src_a, int src_b,
                            int pe, int word, int iter, string name);
  bit committed;
  bit [`LKB_ALARM_W-1:0] first;
  wait_end(op, op_limit(op), committed);
  score.check(!committed, {name, ": faulty operation committed"});
  score.check(alarms.size() > alarm_mark, {name, ": no alarm"});
  if (alarms.size() > alarm_mark) begin
    first = alarms[alarm_mark].alarm;
    $display("%s: first alarm from %s at cycle %0d, %s (%0d alarms)", name, alarms[alarm_mark].unit,
             alarms[alarm_mark].cycle, alarm_text(first), alarms.size() - alarm_mark);
    score.check(first[`LKB_AL_SRC] == src_a || first[`LKB_AL_SRC] == src_b, $sformatf(
                "%s: alarm source %0d, expected %0d%s",
                name,
                first[`LKB_AL_SRC],
                src_a,
                src_b != src_a ? $sformatf(
                    " or %0d", src_b
                ) : ""
                ));
    if (pe >= 0)
      score.check(first[`LKB_AL_PE] == pe, $sformatf(
                  "%s: alarm names PE %0d, expected %0d", name, first[`LKB_AL_PE], pe));
    if (word >= 0)
      score.check(first[`LKB_AL_WORD] == word, $sformatf(
                  "%s: alarm names word %0d, expected %0d", name, first[`LKB_AL_WORD], word));
    if (iter >= 0)
      score.check(first[`LKB_AL_ITER] == iter, $sformatf(
                  "%s: alarm names iteration %0d, expected %0d", name, first[`LKB_AL_ITER], iter));
    score.check(
        first[`LKB_AL_DETAIL] == 16'(op.dst.slot), $sformatf(
        "%s: alarm detail %04h, expected the D slot %0d", name, first[`LKB_AL_DETAIL], op.dst.slot
        ));
  end
  while (!(arr_idle && fadd_idle && resid_idle)) tick();
  expect_alarms = 1'b0;
  wait_cycles(4);

  run_op(op, committed);
  score.check(committed, {name, ": retry did not commit"});
  if (committed) begin
    if (op.opc == `LKB_OP_MM) check_mm(op, a, b, r);
    else
      score.check_value({name, " retry"}, r.d, mem_read(op.dst.bank, op.dst.addr, op.len_d),
                        op.len_d, "");
  end
endtask

task automatic fault_csa();
  lkb_dp_op op;
  big_t a, b;
  lkb_mm_result r;
  bit found;
  int s = MAX_WORDS >= 32 ? 32 : MAX_WORDS;
  fault_mm_start(s, op, a, b, r);
  wait_fault_pe_resolve(found);

  // Product stage works on word j in cycle x + 1 + j
  wait_cycles(1 + FAULT_WORD);
  fault_bit = !`LKB_DP_PE.u_prod_tree.g_layer[1].g_fa[0].s[7];
  force `LKB_DP_PE.u_prod_tree.g_layer[1].g_fa[0].s[7] = fault_bit;
  tick();
  release `LKB_DP_PE.u_prod_tree.g_layer[1].g_fa[0].s[7];
  fault_finish(op, a, b, r, `LKB_ASRC_PE_CSA, `LKB_ASRC_PE_CSA, FAULT_PE, FAULT_WORD, FAULT_PE,
               "fault_csa");
endtask

task automatic fault_pp();
  lkb_dp_op op;
  big_t a, b;
  lkb_mm_result r;
  bit found;
  int s = MAX_WORDS >= 32 ? 32 : MAX_WORDS;
  fault_mm_start(s, op, a, b, r);
  wait_fault_pe_resolve(found);
  wait_cycles(1 + FAULT_WORD);

  // Row 3 of a·b, bit 40
  fault_bit = !`LKB_DP_PE.pp_rows[3*65+40];
  force `LKB_DP_PE.pp_rows[3*65+40] = fault_bit;
  tick();
  release `LKB_DP_PE.pp_rows[3*65+40];

  // The CSA parity may see it, or else the per-pass residue, which names no word
  fault_finish(op, a, b, r, `LKB_ASRC_PE_CSA, `LKB_ASRC_PE_PASS, FAULT_PE, -1, FAULT_PE,
               "fault_pp");
endtask

task automatic fault_qadd();
  lkb_dp_op op;
  big_t a, b;
  lkb_mm_result r;
  bit found;
  int s = MAX_WORDS >= 32 ? 32 : MAX_WORDS;
  fault_mm_start(s, op, a, b, r);
  wait_fault_pe_resolve(found);
  fault_bit = !`LKB_DP_PE.rs_main[9];
  force `LKB_DP_PE.rs_main[9] = fault_bit;
  tick();
  release `LKB_DP_PE.rs_main[9];
  fault_finish(op, a, b, r, `LKB_ASRC_PE_QADD, `LKB_ASRC_PE_QADD, FAULT_PE, -1, FAULT_PE,
               "fault_qadd");
endtask

// Output word j of PE k sits in its link register during cycle x + 2 + j
task automatic fault_link();
  lkb_dp_op op;
  big_t a, b;
  lkb_mm_result r;
  bit found;
  int s = MAX_WORDS >= 32 ? 32 : MAX_WORDS;
  fault_mm_start(s, op, a, b, r);
  wait_fault_pe_resolve(found);
  wait_cycles(2 + FAULT_WORD + 1);
  `LKB_DP_PE.link_sum_reg[11] <= !`LKB_DP_PE.link_sum_reg[11];
  fault_finish(op, a, b, r, `LKB_ASRC_PE_REG, `LKB_ASRC_PE_REG, FAULT_PE, FAULT_WORD + 1, FAULT_PE,
               "fault_link");
endtask

// Stuck carry in the main lane of lkb_fadd during ADD. The operands carry
// into every word except word FAULT_WORD + 1, where the stuck-at first shows.
task automatic fault_fadd();
  lkb_dp_op op = new;
  lkb_mm_result r = new;
  int s = MAX_WORDS >= 8 ? 8 : MAX_WORDS;
  big_t a = word_mask(s);
  big_t b = 1;
  big_t n = rng.modulus(s);
  bit committed;
  load_ctx(`LKB_CTX_N, n, s);
  a[32*FAULT_WORD+:32] = 0;
  r.d                  = (a + b) & word_mask(s);
  op.name              = "ADD";
  op.opc               = `LKB_OP_ADD;
  op.ctx               = `LKB_CTX_N;
  op.len_a             = s;
  op.len_b             = s;
  op.len_n             = s;
  op.len_d             = s;
  op.src_a             = new(BANK_W0, 0, 0);
  op.src_b             = new(BANK_W1, 0, 4);
  op.dst               = new(BANK_W2, 0, 8);
  load_slot(BANK_W0, 0, 0, a, s, s);
  load_slot(BANK_W1, 0, 4, b, s, s);
  alarm_mark    = alarms.size();
  expect_alarms = 1'b1;
  force u_fadd.u_core_main.u_lane_main.carry_next = 1'b1;
  issue(op);
  wait_end(op, op_limit(op), committed);
  release u_fadd.u_core_main.u_lane_main.carry_next;

  // Alarm and retry
  score.check(!committed, "fault_fadd: faulty operation committed");
  alarm_check_only(op, `LKB_ASRC_FADD, FAULT_WORD + 1, "fault_fadd");
  expect_alarms = 1'b0;
  run_op(op, committed);
  score.check(committed, "fault_fadd: retry did not commit");
  if (committed) score.check_value("fault_fadd retry", r.d, mem_read(BANK_W2, 0, s), s, "");
endtask

task automatic alarm_check_only(lkb_dp_op op, int src, int word, string name);
  bit [`LKB_ALARM_W-1:0] first;
  score.check(alarms.size() > alarm_mark, {name, ": no alarm"});
  if (alarms.size() <= alarm_mark) return;
  first = alarms[alarm_mark].alarm;
  $display("%s: first alarm from %s at cycle %0d, %s (%0d alarms)", name, alarms[alarm_mark].unit,
           alarms[alarm_mark].cycle, alarm_text(first), alarms.size() - alarm_mark);
  score.check(first[`LKB_AL_SRC] == src, $sformatf(
              "%s: alarm source %0d, expected %0d", name, first[`LKB_AL_SRC], src));
  if (word >= 0)
    score.check(first[`LKB_AL_WORD] == word, $sformatf(
                "%s: alarm names word %0d, expected %0d", name, first[`LKB_AL_WORD], word));
  score.check(
      first[`LKB_AL_DETAIL] == 16'(op.dst.slot), $sformatf(
      "%s: alarm detail %04h, expected the D slot %0d", name, first[`LKB_AL_DETAIL], op.dst.slot));
endtask

// Flip one bit of the next ring-buffer word to be read while the buffer holds data. That word
// sits in the head register, read from the buffer a cycle ahead.
task automatic fault_ring();
  lkb_dp_op op;
  big_t a, b;
  lkb_mm_result r;
  int s = MAX_WORDS;
  int waited = 0;
  if (s + 3 <= 2 * NUM_PE) begin
    score.check(0, "fault_ring: this build never uses the ring buffer");
    return;
  end
  fault_mm_start(s, op, a, b, r);
  while (u_mmarray.u_ring.ring_count_reg == 0) begin
    tick();
    if (++waited > 20_000) begin
      score.check(0, "fault_ring: ring buffer never held a word");
      break;
    end
  end
  u_mmarray.u_ring.ring_head_reg <= u_mmarray.u_ring.ring_head_reg ^ 1;
  fault_finish(op, a, b, r, `LKB_ASRC_RING, `LKB_ASRC_RING, -1, -1, -1, "fault_ring");
endtask

// PRODNT whose product does not end in 64 ones must alarm in lkb_fadd
task automatic fault_prodnt();
  int s = MAX_WORDS >= 8 ? 8 : MAX_WORDS;
  lkb_dp_op op = mm_op(0, `LKB_CTX_N, 2);
  big_t b = rng.big(s);
  big_t a;
  bit committed;
  b[0] = 1'b1;
  a = big_t'(lkb_dp_ref::nprime(b) ^ 64'h1_0000_0000);
  op.name = "PRODNT";
  op.opc = `LKB_OP_PRODNT;
  op.len_b = s;
  op.len_n = s;
  op.len_d = s;
  load_operands(op, a, b);
  alarm_mark    = alarms.size();
  expect_alarms = 1'b1;
  run_op(op, committed);
  score.check(!committed, "fault_prodnt: PRODNT without 64 low ones committed");
  alarm_check_only(op, `LKB_ASRC_FADD, -1, "fault_prodnt");
  expect_alarms = 1'b0;
endtask

// A word changed in memory after its slot committed must fail the tag check
task automatic fault_tag();
  int s = MAX_WORDS >= 16 ? 16 : MAX_WORDS;
  lkb_dp_op op;
  big_t a, b, n;
  lkb_mm_result r;
  bit committed;
  bit [`LKB_ALARM_W-1:0] first;
  n = rng.modulus(s);
  load_ctx(`LKB_CTX_N, n, s);
  op = mm_op(0, `LKB_CTX_N, s + 1);
  a  = rng.big(s + 1);
  b  = rng.big_below(n << 1, s + 1);
  r  = lkb_dp_ref::mm(a, s + 1, b, n);
  load_operands(op, a, b);
  u_mem.poke(op.src_b.bank, op.src_b.addr + 3, u_mem.peek(op.src_b.bank, op.src_b.addr + 3
             ) ^ 32'h10);
  alarm_mark    = alarms.size();
  expect_alarms = 1'b1;
  run_op(op, committed);
  score.check(!committed, "fault_tag: MM on a changed B committed");
  score.check(alarms.size() > alarm_mark, "fault_tag: no alarm");
  if (alarms.size() > alarm_mark) begin
    bit tag_seen = 0;
    for (int i = alarm_mark; i < alarms.size(); i++) begin
      first = alarms[i].alarm;
      $display("fault_tag: alarm from %s at cycle %0d, %s", alarms[i].unit, alarms[i].cycle,
               alarm_text(first));
      if (first[`LKB_AL_SRC] == `LKB_ASRC_RES_TAG && first[`LKB_AL_DETAIL] == 16'(op.src_b.slot))
        tag_seen = 1;
    end
    score.check(tag_seen, $sformatf("fault_tag: no RES_TAG alarm naming slot %0d", op.src_b.slot));
  end
  expect_alarms = 1'b0;

  // Restore the word and retry
  u_mem.poke(op.src_b.bank, op.src_b.addr + 3, u_mem.peek(op.src_b.bank, op.src_b.addr + 3
             ) ^ 32'h10);
  run_op(op, committed);
  score.check(committed, "fault_tag: retry did not commit");
  if (committed) check_mm(op, a, b, r);
endtask

// Stored code of a slot tag
function automatic bit [21:0] tag_code(int slot);
  return u_resid.u_tags.code_reg[slot*22+:22];
endfunction

// Flip bits of a stored slot tag by deposit, as a laser hit on the tag store would
task automatic tag_flip(int slot, bit [21:0] bits);
  logic [`LKB_NUM_SLOTS*22-1:0] mask = '0;
  mask[slot*22+:22] = bits;
  u_resid.u_tags.code_reg <= u_resid.u_tags.code_reg ^ mask;
  tick();
endtask

// A single-bit error in a stored tag is corrected on read and written back, so
// the operation commits with no alarm. A double error must raise RES_TAG.
task automatic fault_tagfix();
  int s = MAX_WORDS >= 16 ? 16 : MAX_WORDS;
  int positions[] = '{3, 0, 1, 5, 2, 10, 4, 21, 8, 17, 16, 12};
  int slots[3];
  bit [21:0] stored[3];
  bit [21:0] seen;
  lkb_dp_op op;
  big_t a, b, n;
  lkb_mm_result r;
  bit committed;
  bit tag_seen;
  bit [`LKB_ALARM_W-1:0] alarm;
  n = rng.modulus(s);
  load_ctx(`LKB_CTX_N, n, s);
  op = mm_op(0, `LKB_CTX_N, s + 1);
  a  = rng.big(s + 1);
  b  = rng.big_below(n << 1, s + 1);
  r  = lkb_dp_ref::mm(a, s + 1, b, n);
  load_operands(op, a, b);
  slots = '{op.src_a.slot, op.src_b.slot, `LKB_SLOT_MOD};
  foreach (slots[i]) stored[i] = tag_code(slots[i]);

  // Single errors in data, check and overall parity bits of A, B and N
  foreach (positions[i]) begin
    int k = i % 3;
    tag_flip(slots[k], 22'(1) << positions[i]);
    run_op(op, committed);
    score.check(committed, $sformatf(
                "fault_tagfix: MM after a flip of bit %0d of the tag of slot %0d did not commit",
                positions[i],
                slots[k]
                ));
    if (committed) check_mm(op, a, b, r);
    wait_cycles(4);
    seen = tag_code(slots[k]);
    score.check(seen == stored[k], $sformatf(
                "fault_tagfix: tag of slot %0d reads %06h after the flip of bit %0d, expected %06h",
                slots[k],
                seen,
                positions[i],
                stored[k]
                ));
  end

  // A later read of the written-back tags
  run_op(op, committed);
  score.check(committed, "fault_tagfix: MM after the write-backs did not commit");
  if (committed) check_mm(op, a, b, r);
  foreach (slots[i])
    score.check(tag_code(slots[i]) == stored[i], $sformatf(
                "fault_tagfix: tag of slot %0d changed on a later read", slots[i]));

  // Double error in the tag of B
  tag_flip(op.src_b.slot, 22'h000024);
  alarm_mark    = alarms.size();
  expect_alarms = 1'b1;
  run_op(op, committed);
  score.check(!committed, "fault_tagfix: MM with a double error in the tag of B committed");
  score.check(alarms.size() > alarm_mark, "fault_tagfix: no alarm on a double error");
  tag_seen = 0;
  for (int i = alarm_mark; i < alarms.size(); i++) begin
    alarm = alarms[i].alarm;
    $display("fault_tagfix: alarm from %s at cycle %0d, %s", alarms[i].unit, alarms[i].cycle,
             alarm_text(alarm));
    if (alarm[`LKB_AL_SRC] == `LKB_ASRC_RES_TAG && alarm[`LKB_AL_DETAIL] == 16'(op.src_b.slot))
      tag_seen = 1;
  end
  score.check(tag_seen, $sformatf(
              "fault_tagfix: no RES_TAG alarm naming slot %0d on a double error", op.src_b.slot));
  while (!(arr_idle && fadd_idle && resid_idle)) tick();
  expect_alarms = 1'b0;
  wait_cycles(4);

  // Writing B again gives it a good tag
  load_slot(op.src_b.bank, op.src_b.addr, op.src_b.slot, b, op.len_b, op.len_n, op.chain, op.ctx);
  run_op(op, committed);
  score.check(committed, "fault_tagfix: MM after B was written again did not commit");
  if (committed) check_mm(op, a, b, r);
endtask

// Lengths outside the contract, and a ring with no active PE, must raise ARR_CTL and run nothing.
// No result word reaches lkb_fadd, so the test flushes after the alarm, as lkb_fmgr would.
task automatic bad_array_op(lkb_dp_op op, string name);
  int waited = 0;
  int words = 0;
  alarm_mark    = alarms.size();
  expect_alarms = 1'b1;
  issue(op);
  while (alarms.size() == alarm_mark && waited < 500) begin
    if (res_valid) words++;
    tick();
    waited++;
  end
  alarm_check_only(op, `LKB_ASRC_ARR_CTL, -1, name);
  score.check(words == 0, $sformatf("%s: %0d result words before the alarm", name, words));
  flush_now();
  wait_cycles(4);
  expect_alarms = 1'b0;
endtask

task automatic fault_len();
  int s = MAX_WORDS >= 8 ? 8 : MAX_WORDS;
  big_t n = rng.modulus(s);
  big_t a = rng.big(s + 1);
  big_t b = rng.big_below(n << 1, s + 1);
  lkb_mm_result r = lkb_dp_ref::mm(a, s + 1, b, n);
  lkb_dp_op op;
  bit committed;
  load_ctx(`LKB_CTX_N, n, s);
  op = mm_op(0, `LKB_CTX_N, s + 1);
  load_operands(op, a, b);

  op.len_b = 0;
  bad_array_op(op, "fault_len MM len_b = 0");
  op.len_b = MAX_WORDS + 2;
  bad_array_op(op, "fault_len MM len_b = MAX_WORDS + 2");
  op.len_b = s + 1;
  op.len_a = 0;
  bad_array_op(op, "fault_len MM len_a = 0");
  op.len_a = s + 1;
  op.len_n = MAX_WORDS + 1;
  bad_array_op(op, "fault_len MM len_n = MAX_WORDS + 1");
  op.len_n = s;

  // Every PE retired
  set_retired('1);
  bad_array_op(op, "fault_len no active PE");
  set_retired('0);

  // The good operation still runs afterwards
  run_op(op, committed);
  score.check(committed, "fault_len: MM after the refused ones did not commit");
  if (committed) check_mm(op, a, b, r);
endtask

task automatic run_fault_test(input string name, output bit known);
  known = 1;
  case (name)
    "fault_csa": fault_csa();
    "fault_pp": fault_pp();
    "fault_qadd": fault_qadd();
    "fault_link": fault_link();
    "fault_fadd": fault_fadd();
    "fault_ring": fault_ring();
    "fault_prodnt": fault_prodnt();
    "fault_tag": fault_tag();
    "fault_tagfix": fault_tagfix();
    "fault_len": fault_len();
    default: known = 0;
  endcase
endtask
