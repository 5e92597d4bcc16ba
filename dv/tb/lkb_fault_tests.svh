// Fault injection and recovery tests of the whole engine

typedef enum int {
  FI_NONE,
  FI_PE_LINK,
  FI_PE_A,
  FI_PE_B,
  FI_FIX_WORD,
  FI_ARR_ITER,
  FI_FADD_CARRY,
  FI_FADD_A_ROW,
  FI_FADD_DST,
  FI_FADD_PEND_DST,
  FI_SEQ_EA,
  FI_SEQ_TAB,
  FI_SEQ_LEN,
  FI_TAG_CODE,
  FI_BANK_WE,
  FI_BANK_ROW,
  FI_BANK_DATA,
  FI_PE_FIX_PREV,
  FI_TAG_VALID,
  FI_FADD_WDATA,
  FI_FADD_FLAG_EQ,
  FI_FADD_OPC,
  FI_FADD_GE,
  FI_SEQ_FRAME,
  FI_SEQ_FRAME_COPY,
  FI_SEQ_JOB,
  FI_SEQ_JOB_COPY,
  FI_SEQ_DESC,
  FI_SEQ_VERI,
  FI_SEQ_EQ,
  FI_SEQ_EXP_INDEX,
  FI_SEQ_STATE,
  FI_FADD_PHASE,
  FI_FEED_B,
  FI_RING_WORD,
  FI_STREAM_ROW,
  FI_MD_READ,
  FI_RES_WORD,
  FI_PE_QF,
  FI_PE_LINK0,
  FI_PE_VALID,
  FI_PE_EMIT_WORDS,
  FI_PE_WORDS,
  FI_MASK_COPY,
  FI_PE_FIX_IN,
  FI_SEQ_CKPT,
  FI_SCHED_STATE,
  FI_FADD_HOLD_DATA
} lkb_fault_kind;

// pe also selects the element of an array register (the exponent rows, 0 to 2
// of the first window decoder and 3 to 5 of the second) or,
// for FI_SEQ_LEN, the length register (0 s, 1 its copy, 2 exponent windows, 3 s_p),
// or, for FI_SEQ_FRAME, the frame register (0 return address, 1 subroutine
// context, 2 and 3 working slot of chain 0 and 1, 4 window mode, 5 window active).
// FI_SEQ_JOB takes a bit of the held job word's code: tag 15:0, key slot 16,
// I/O slot 18:17, job opcode 22:19, status 30:23, failed verification 31 and
// the check bits 38:32. For FI_SEQ_EXP_INDEX pe 0 is the exponent row index
// of the first decoder's reads and pe 1 its complemented copy. FI_SEQ_STATE
// flips a bit of the sequencer state while it is idle (pe 0), checking the
// lengths (pe 1) or opening the output slot (pe 2). FI_FEED_B flips a bit of the B
// word in the array's feed register, FI_RING_WORD one of the ring buffer's head
// register (the word read next), FI_RES_WORD one of the array's result word, FI_STREAM_ROW one of the row residue in lkb_resid's
// tag check of the B stream, and FI_MD_READ flips bits index and index + 1 of a code word that MD
// (word pe) returns to an array port, which is a double error.
// The PE-local kinds flip a register of PE pe, or of the first PE where it is live when pe is -1:
// FI_PE_QF the fix-pass quotient as it goes out, FI_PE_VALID a valid flag (index 0 link valid,
// 1 link first, 2 and 3 operand valid, 4 result, 5 quotient, 6 fix-pass quotient),
// FI_PE_EMIT_WORDS and FI_PE_WORDS a bit of the control's emit and pass word counts, and
// FI_PE_LINK0 a bit of link word 0 at the input of a PE that starts its pass.
// FI_MASK_COPY flips a bit of the retirement mask copy of the array (pe 0) or of the registers
// (pe 1).
// FI_SEQ_CKPT flips the parity of the sequencer's oldest checkpoint (pe 0) or a bit of it (pe 1),
// and FI_SCHED_STATE a bit of the state of chain 0's array scheduler while it runs.
// FI_FADD_HOLD_DATA takes a bit of the main copy's held write data in lkb_fadd, after the copies'
// compare, while a held write to bank pe (any bank when pe is -1) waits at the port.
typedef struct {
  lkb_fault_kind kind;
  int pe;
  int index;
} lkb_fault_target;

// Shared with the bound injector module
class lkb_fault_ctl;
  static bit [`LKB_OP_W-1:0] trace[$];
  static int completions;

  static bit armed;
  static bit fired;
  static bit stuck;
  static bit stuck_value;
  static bit after_e_read;
  static int at_issue = -1;
  static int delay;
  static lkb_fault_target first;
  static longint unsigned fired_cycle;

  static bit second_flip;
  static bit second_fired;
  static int second_delay;
  static lkb_fault_target second;

  static bit hold_second;
  static bit second_value;
  static bit second_now;

  // Stuck-at applied only while the target is live, and flips at one word of every fix pass
  static bit stuck_when_live;
  static bit every_fix;
  static int fix_offset;

  // Bank of FI_BANK_DATA, -1 for any
  static int bank_filter = -1;

  // PE hit by a PE-local target
  static int hit_pe = -1;

  // len_b forced on one issue
  static bit force_len_b;
  static bit [`LKB_LEN_W-1:0] len_b_value;
  static bit len_b_forced;

  // Issue and commit times of the running job, and multiplications in flight
  static longint unsigned issue_cycle[$];
  static longint unsigned commit_cycle[$];
  static bit commit_chain[$];
  static int mm_overlap;
  static int mm_inflight_max;
  static bit scan_request;
  static bit learn_zero;
  static bit [`LKB_CODE_W-1:0] zero_code;
  static int bank_dirty[`LKB_NUM_BANKS];

  static function void clear();
    armed = 0;
    fired = 0;
    stuck = 0;
    stuck_value = 0;
    after_e_read = 0;
    at_issue = -1;
    delay = 0;
    first = '{FI_NONE, 0, 0};
    second_flip = 0;
    second_fired = 0;
    second_delay = 0;
    second = '{FI_NONE, 0, 0};
    hold_second = 0;
    second_value = 0;
    second_now = 0;
    stuck_when_live = 0;
    every_fix = 0;
    fix_offset = 0;
    bank_filter = -1;
    hit_pe = -1;
    force_len_b = 0;
    len_b_value = 0;
    len_b_forced = 0;
  endfunction
endclass

// One issued operation of a recorded trace
class lkb_traced_op;
  bit [`LKB_OPC_W-1:0] opcode;
  bit chain;
  bit [`LKB_CTX_W-1:0] ctx;
  bit [`LKB_SLOT_W-1:0] dst_slot;
  bit [`LKB_BANK_W-1:0] dst_bank;

  function new(bit [`LKB_OP_W-1:0] desc);
    bit [`LKB_OPND_W-1:0] dst = desc[`LKB_OP_DST];
    opcode = desc[`LKB_OP_CODE];
    chain = desc[`LKB_OP_CHAIN];
    ctx = desc[`LKB_OP_CTX];
    dst_slot = dst[`LKB_OPND_SLOT];
    dst_bank = dst[`LKB_OPND_BANK];
  endfunction

  function bit is_mm();
    return opcode == `LKB_OP_MM;
  endfunction

  function bit is_vector();
    return opcode >= `LKB_OP_ADD;
  endfunction
endclass

// Its checker switch is used by fadd_ctl
typedef class lkb_retry_ctl;

class lkb_fault_tests extends lkb_tests;
  lkb_traced_op ops[$];

  function new(lkb_env env, string cases_dir);
    super.new(env, cases_dir);
  endfunction

  // Trace of the last clean job

  function void keep_trace();
    ops.delete();
    foreach (lkb_fault_ctl::trace[i]) begin
      lkb_traced_op op = new(lkb_fault_ctl::trace[i]);
      ops.push_back(op);
      if ($test$plusargs("TRACE"))
        $display(
            "trace %0d: opcode %0d chain %0d ctx %0d dst bank %0d slot %0d",
            i,
            op.opcode,
            op.chain,
            op.ctx,
            op.dst_bank,
            op.dst_slot
        );
    end
  endfunction

  // The verification of RSA_CRT builds a table of its own after the output
  // write, which does not count here
  function int last_table_write();
    int found = -1;
    int output_write = first_output_write();
    foreach (ops[i]) begin
      if (output_write >= 0 && i >= output_write) break;
      if (ops[i].dst_slot >= `LKB_SLOT_TAB0 && ops[i].dst_slot < `LKB_SLOT_MOD) found = i;
    end
    return found;
  endfunction

  function int first_output_write();
    foreach (ops[i]) if (ops[i].dst_slot == `LKB_SLOT_HB) return i;
    return -1;
  endfunction

  // The n-th (from 0) multiplication at or after an issue index
  function int nth_mm_after(int start, int n);
    int count = 0;
    for (int i = (start < 0 ? 0 : start); i < ops.size(); i++) begin
      if (!ops[i].is_mm()) continue;
      if (count == n) return i;
      count++;
    end
    return -1;
  endfunction

  // The last multiplication before the n-th (from 0) table entry is stored
  function int precompute_mm(int n);
    int count = 0;
    int last_mm = -1;
    foreach (ops[i]) begin
      if (ops[i].is_mm()) last_mm = i;
      if (ops[i].dst_slot < `LKB_SLOT_TAB0 || ops[i].dst_slot >= `LKB_SLOT_MOD) continue;
      if (count == n) return last_mm;
      count++;
    end
    return -1;
  endfunction

  function int nth_vector_after(int start, int n);
    int count = 0;
    for (int i = (start < 0 ? 0 : start); i < ops.size(); i++) begin
      if (!ops[i].is_vector() || ops[i].opcode == `LKB_OP_CMP) continue;
      if (count == n) return i;
      count++;
    end
    return -1;
  endfunction

  function int nth_ctx_mm_after(int start, bit [`LKB_CTX_W-1:0] ctx, int n);
    int count = 0;
    for (int i = (start < 0 ? 0 : start); i < ops.size(); i++) begin
      if (!ops[i].is_mm() || ops[i].ctx != ctx) continue;
      if (count == n) return i;
      count++;
    end
    return -1;
  endfunction

  // The n-th (from 0) operation with an opcode at or after an issue index, and the last one
  function int nth_opcode_after(int start, bit [`LKB_OPC_W-1:0] opcode, int n);
    int count = 0;
    for (int i = (start < 0 ? 0 : start); i < ops.size(); i++) begin
      if (ops[i].opcode != opcode) continue;
      if (count == n) return i;
      count++;
    end
    return -1;
  endfunction

  function int last_opcode(bit [`LKB_OPC_W-1:0] opcode);
    int found = -1;
    foreach (ops[i]) if (ops[i].opcode == opcode) found = i;
    return found;
  endfunction

  // Whether an operation is issued again where the faulted trace first
  // leaves the clean one. Three issues are allowed for, because a flush
  // re-issues the other chain's operation as well. Both jobs must use the
  // same I/O slot, whose address is part of the descriptors.
  function bit retried_first(bit [`LKB_OP_W-1:0] clean[$], bit [`LKB_OP_W-1:0] faulted[$],
                             bit [`LKB_OP_W-1:0] desc);
    int split = 0;
    while (split < clean.size() && split < faulted.size() && clean[split] == faulted[split])
    split++;
    for (int i = split; i < split + 3 && i < faulted.size(); i++) if (faulted[i] == desc) return 1;
    return 0;
  endfunction

  function bit found(int index, string what);
    lkb_report::check(index >= 0, {"no injection point in the clean trace: ", what});
    return index >= 0;
  endfunction

  // Injection control

  function lkb_fault_target target(lkb_fault_kind kind, int pe, int index);
    lkb_fault_target made;
    made.kind = kind;
    made.pe = pe;
    made.index = index;
    return made;
  endfunction

  function void arm_flip(lkb_fault_target first, int at_issue, int delay);
    lkb_fault_ctl::clear();
    lkb_fault_ctl::first = first;
    lkb_fault_ctl::at_issue = at_issue;
    lkb_fault_ctl::delay = delay;
    lkb_fault_ctl::armed = 1;
  endfunction

  function void arm_stuck(lkb_fault_target first, bit value, int at_issue, int delay);
    arm_flip(first, at_issue, delay);
    lkb_fault_ctl::stuck = 1;
    lkb_fault_ctl::stuck_value = value;
  endfunction

  task disarm();
    lkb_fault_ctl::armed = 0;
    repeat (4) @(env.ctl.cb);
  endtask

  task expect_fired(string what);
    lkb_report::check(lkb_fault_ctl::fired, {what, ": the fault was never injected"});
    if (lkb_fault_ctl::fired)
      $display(
          "%s: injected %s pe %0d bit %0d at cycle %0d",
          what,
          lkb_fault_ctl::first.kind.name(),
          lkb_fault_ctl::first.pe,
          lkb_fault_ctl::first.index,
          lkb_fault_ctl::fired_cycle
      );
  endtask

  // Error log

  task read_log(output bit [63:0] entries[$]);
    bit [31:0] count;
    entries.delete();
    env.read_reg(`LKB_REG_ELOG_STATUS, count);
    for (int i = 0; i < count[4:0]; i++) begin
      bit [31:0] low;
      bit [31:0] high;
      env.write_reg(`LKB_REG_ELOG_SEL, i);
      env.read_reg(`LKB_REG_ELOG_DATA0, low);
      env.read_reg(`LKB_REG_ELOG_DATA1, high);
      entries.push_back({high, low});
    end
  endtask

  function int count_action(bit [63:0] entries[$], bit [2:0] action);
    int count = 0;
    foreach (entries[i]) if (entries[i][`LKB_ELOG_ACT] == action) count++;
    return count;
  endfunction

  task show_log(string what);
    $display("%s: error log", what);
    env.dump_error_log();
  endtask

  // Jobs whose outcome may be a recovery or a fault

  task prepare(lkb_job job);
    env.model.predict(job);
    env.load_inputs(job);
  endtask

  // Completes the oldest pending job. A status in allowed other than the
  // model's own is taken as that job's expectation, so that the scoreboard
  // then checks the region as closed.
  task finish(lkb_job job, bit [7:0] allowed[$], string what);
    bit [31:0] head0;
    bit [31:0] head1;
    env.wait_completion(head0, head1);
    if (!head0[31]) return;
    env.write_reg(`LKB_REG_CQ_POP, 32'd1);
    if (head0[23:16] != job.exp_status) begin
      foreach (allowed[i]) if (allowed[i] == head0[23:16]) job.exp_status = head0[23:16];
    end
    // Retries and retirements change the cycle count, so only clean jobs
    // take part in the same-lengths, same-count check
    env.board.shape_cycles.delete();
    env.board.completed(head0, head1);
    env.board.shape_cycles.delete();
    $display("%s: completed with status 0x%02x after %0d cycles", what, head0[23:16], head1);
    env.read_output(int'(job.io_slot), lkb_env::output_words(job.nbits), what);
  endtask

  task run_faulted(lkb_job job, bit [7:0] allowed[$], string what);
    prepare(job);
    env.submit_ok(job);
    finish(job, allowed, what);
  endtask

  // A clean job of the same shape, for the trace
  task run_clean(lkb_job job);
    env.run_one(job);
    keep_trace();
  endtask

  task expect_regs_after(string what, int aborts, bit [31:0] retired);
    env.expect_reg(`LKB_REG_ABORT_COUNT, 32'hFF, 32'(aborts), {what, ": ABORT_COUNT"});
    env.expect_reg(`LKB_REG_RETIRED, 32'hFFFF_FFFF, retired, {what, ": RETIRED"});
  endtask

  function lkb_job exp_job(lkb_key modulus, int io_slot);
    return job(`LKB_JOB_MODEXP, modulus, 0, io_slot);
  endfunction

  // Transient faults, one per domain, each recovered by a retry

  task transient(string what, lkb_job faulted, lkb_fault_target first, int at_issue, int delay,
                 int expected_retries = 1);
    bit [63:0] entries[$];
    bit [ 7:0] allowed[$];
    if (!found(at_issue, what)) return;
    arm_flip(first, at_issue, delay);
    run_faulted(faulted, allowed, what);
    expect_fired(what);
    disarm();
    read_log(entries);
    lkb_report::check(count_action(entries, `LKB_ACT_RETRY) >= expected_retries, $sformatf(
                      "%s: %0d RETRY entries in the error log, at least %0d expected",
                      what,
                      count_action(
                          entries, `LKB_ACT_RETRY
                      ),
                      expected_retries
                      ));
    lkb_report::check(count_action(entries, `LKB_ACT_RETIRE) == 0 && count_action(
                      entries, `LKB_ACT_ABORT) == 0, {
                      what, ": retire or abort entry after a transient fault"});
    if (faulted.status != `LKB_STAT_OK || count_action(entries, `LKB_ACT_RETRY) < expected_retries)
      show_log(what);
    expect_regs_after(what, 0, 0);
  endtask

  task test_transient(string domain);
    lkb_key modulus = modulus_key(128, 64);
    lkb_key signer = key("0256_a");
    env.start();
    env.probe_percent = 20;
    env.load_key(modulus, 0);
    env.load_key(signer, 1);
    case (domain)
      "precompute": begin
        run_clean(exp_job(modulus, 0));
        transient("flip in the window precompute", exp_job(modulus, 1), target(FI_PE_LINK, 1, 7),
                  precompute_mm(4), 6);
      end
      "exponent": begin
        run_clean(exp_job(modulus, 0));
        transient("flip in the exponentiation", exp_job(modulus, 1), target(FI_PE_LINK, 2, 19),
                  nth_mm_after(last_table_write() + 1, 12), 8);
      end
      "verify": begin
        run_clean(crt_job(signer, 1, 0, signer.m));
        transient("flip in the verification", crt_job(signer, 1, 1, rand_below(signer.n)), target(
                  FI_PE_LINK, 0, 3), nth_ctx_mm_after(first_output_write(), `LKB_CTX_N, 2), 6);
      end
      "fix": begin
        run_clean(exp_job(modulus, 0));
        transient("flip in the fix pass", exp_job(modulus, 1), target(FI_FIX_WORD, 0, 9),
                  nth_mm_after(last_table_write() + 1, 7), 0);
      end
      "fadd": begin
        run_clean(exp_job(modulus, 0));
        transient("flip in an lkb_fadd operation", exp_job(modulus, 1), target(FI_FADD_A_ROW, 0, 4),
                  nth_vector_after(last_table_write() + 1, 0), 7);
      end
      default: begin
        run_clean(exp_job(modulus, 0));
        transient_retry(exp_job(modulus, 1), nth_mm_after(last_table_write() + 1, 9));
      end
    endcase
  endtask

  // Second flip while the first retry runs, at another PE so that no PE is retired
  task transient_retry(lkb_job faulted, int at_issue);
    string what = "second flip during the retry";
    bit [63:0] entries[$];
    bit [7:0] allowed[$];
    if (!found(at_issue, what)) return;
    arm_flip(target(FI_PE_LINK, 1, 11), at_issue, 6);
    lkb_fault_ctl::second_flip = 1;
    lkb_fault_ctl::second = target(FI_PE_LINK, 2, 23);
    lkb_fault_ctl::second_delay = 10;
    run_faulted(faulted, allowed, what);
    expect_fired(what);
    lkb_report::check(lkb_fault_ctl::second_fired, {what, ": the second flip was never injected"});
    disarm();
    read_log(entries);
    lkb_report::check(
        count_action(entries, `LKB_ACT_RETRY) >= 2, $sformatf(
        "%s: %0d RETRY entries, two expected", what, count_action(entries, `LKB_ACT_RETRY)));
    lkb_report::check(count_action(entries, `LKB_ACT_RETIRE) == 0 && count_action(
                      entries, `LKB_ACT_ABORT) == 0, {
                      what, ": retire or abort entry after two transient faults"});
    if (faulted.status != `LKB_STAT_OK) show_log(what);
    expect_regs_after(what, 0, 0);
  endtask

  // Permanent partial-product operand faults retire their PE

  task test_retire(bit second_pe);
    lkb_key modulus = modulus_key(128, 64);
    lkb_job first;
    lkb_job later;
    bit [63:0] entries[$];
    bit [7:0] allowed[$];
    bit retired_one = 0;
    bit retired_two = 0;
    env.start();
    env.probe_percent = 20;
    env.load_key(modulus, 0);

    // PE 1: a_i bit 3 stuck at 1 for the rest of the test
    arm_stuck(target(FI_PE_A, 1, 3), 1, -1, 0);
    first = exp_job(modulus, 0);
    run_faulted(first, allowed, "a_i bit stuck in PE 1");
    expect_fired("a_i bit stuck in PE 1");
    read_log(entries);
    foreach (entries[i])
      if (entries[i][`LKB_ELOG_ACT] == `LKB_ACT_RETIRE && entries[i][`LKB_ELOG_PE] == 1)
        retired_one = 1;
    lkb_report::check(retired_one, "no RETIRE entry naming PE 1");
    env.expect_reg(`LKB_REG_RETIRED, 32'hFFFF_FFFF, 32'h2, "RETIRED after the PE 1 fault");
    env.expect_reg(`LKB_REG_ABORT_COUNT, 32'hFF, 0, "ABORT_COUNT after the PE 1 retirement");
    if (!retired_one) show_log("PE 1 stuck");

    // Later jobs run on the other PEs with the fault still there
    later = exp_job(modulus, 1);
    run_faulted(later, allowed, "job after the PE 1 retirement");
    if (!second_pe) begin
      env.run_one(job(`LKB_JOB_MONTMUL, modulus, 0, 2));
      env.expect_reg(`LKB_REG_RETIRED, 32'hFFFF_FFFF, 32'h2, "RETIRED after later jobs");
      disarm();
      return;
    end

    // PE 2 fails too: b_j bit 17 stuck at 0 on top of the PE 1 fault
    disarm();
    arm_stuck(target(FI_PE_B, 2, 17), 0, -1, 0);
    lkb_fault_ctl::second = target(FI_PE_A, 1, 3);
    lkb_fault_ctl::hold_second = 1;
    lkb_fault_ctl::second_value = 1;
    later = exp_job(modulus, 3);
    run_faulted(later, allowed, "b_j bit stuck in PE 2 after PE 1 was retired");
    read_log(entries);
    foreach (entries[i])
      if (entries[i][`LKB_ELOG_ACT] == `LKB_ACT_RETIRE && entries[i][`LKB_ELOG_PE] == 2)
        retired_two = 1;
    lkb_report::check(retired_two, "no RETIRE entry naming PE 2");
    env.expect_reg(`LKB_REG_RETIRED, 32'hFFFF_FFFF, 32'h6, "RETIRED after the PE 2 fault");
    env.expect_reg(`LKB_REG_ABORT_COUNT, 32'hFF, 0, "ABORT_COUNT after two retirements");
    if (!retired_two) show_log("PE 2 stuck");
    run_faulted(exp_job(modulus, 0), allowed, "job after the PE 2 retirement");
    disarm();
  endtask

  // A stuck fix-bus bit aborts and retires nothing

  task test_fixbus();
    lkb_key modulus = modulus_key(128, 64);
    lkb_job faulted;
    bit [63:0] entries[$];
    bit [7:0] allowed[$];
    env.start();
    env.probe_percent = 20;
    env.load_key(modulus, 0);
    arm_stuck(target(FI_FIX_WORD, 0, 0), 0, -1, 0);
    faulted = exp_job(modulus, 0);
    prepare(faulted);
    faulted.exp_status = `LKB_STAT_FAULT;
    env.submit_ok(faulted);
    finish(faulted, allowed, "fix bus bit 0 stuck at 0");
    disarm();
    read_log(entries);
    lkb_report::check(count_action(entries, `LKB_ACT_ABORT) != 0,
                      "fix bus fault: no ABORT entry in the error log");
    lkb_report::check(count_action(entries, `LKB_ACT_RETIRE) == 0,
                      "fix bus fault retired a PE in the error log");
    expect_regs_after("fix bus fault", 1, 0);
    show_log("fix bus");
    env.run_one(job(`LKB_JOB_MONTMUL, modulus, 0, 1));
  endtask

  // Backdoor look at the banks after a sweep

  task scan_banks();
    int polls = 0;
    lkb_fault_ctl::scan_request = 1;
    while (lkb_fault_ctl::scan_request && polls < 10) begin
      @(env.ctl.cb);
      polls++;
    end
    lkb_report::check(!lkb_fault_ctl::scan_request, "bank scan did not run");
  endtask

  // Every row of every bank holds the sweep's code for zero
  task expect_swept(string what);
    scan_banks();
    for (int bank = 0; bank < `LKB_NUM_BANKS; bank++)
      lkb_report::check(
          lkb_fault_ctl::bank_dirty[bank] == 0, $sformatf(
          "%s: %0d rows of bank %0d not zero", what, lkb_fault_ctl::bank_dirty[bank], bank));
  endtask

  // The sweep after reset gives the code of zero; the window shows it as zero
  task learn_zero_code();
    lkb_fault_ctl::learn_zero = 1;
    expect_swept("sweep after reset");
    check_inputs_zero(0, 4);
  endtask

  // Repeated aborts, the lock, and the sweep of the keys

  task abort_job(lkb_key modulus, int io_slot, string what);
    lkb_job faulted = exp_job(modulus, io_slot);
    bit [7:0] allowed[$];
    prepare(faulted);
    faulted.exp_status = `LKB_STAT_FAULT;
    arm_stuck(target(FI_FADD_CARRY, 0, 0), 1, -1, 0);
    env.submit_ok(faulted);
    finish(faulted, allowed, what);
    disarm();
  endtask

  task test_abort_lock();
    lkb_key modulus = modulus_key(128, 64);
    lkb_job opened;
    bit [31:0] status;
    bit [1:0] resp;
    env.start(1);
    learn_zero_code();
    env.probe_percent = 20;
    env.write_reg(`LKB_REG_ABORT_THRESH, 2);
    env.set_int_en(2);
    env.load_key(modulus, 0);
    env.load_key(key("0064_a"), 1);

    // An OK result that the lock must close
    opened = job(`LKB_JOB_MONTMUL, modulus, 0, 3);
    env.run_one(opened);

    abort_job(modulus, 0, "first abort");
    expect_regs_after("first abort", 1, 0);
    env.read_reg(`LKB_REG_STATUS, status);
    lkb_report::check(!status[2], "locked after one abort with ABORT_THRESH 2");

    abort_job(modulus, 1, "second abort");
    repeat (50) @(env.ctl.cb);
    env.board.flush();
    env.read_reg(`LKB_REG_STATUS, status);
    lkb_report::check(status[2], $sformatf("STATUS 0x%08x: not locked at ABORT_THRESH", status));
    env.expect_reg(`LKB_REG_INT_STATUS, 32'h2, 32'h2, "INT_STATUS.LOCK");
    env.reg_write(`LKB_REG_JOB_SUBMIT, 1, resp);
    lkb_report::check(resp == RESP_SLVERR, "submit accepted while locked");
    env.wait_sweep();
    env.expect_reg(`LKB_REG_ABORT_COUNT, 32'hFF, 2, "ABORT_COUNT at the lock");
    expect_swept("sweep after the lock");
    check_inputs_zero(0, 8);
    check_inputs_zero(3, 4);
    for (int slot = 0; slot < 4; slot++) env.read_output(slot, 4, "after the lock");
    env.reg_write(`LKB_REG_JOB_SUBMIT, 1, resp);
    lkb_report::check(resp == RESP_SLVERR, "submit accepted while locked after the sweep");
  endtask

  // Abort while the result is written to the output region
  task test_abort_release();
    lkb_key modulus = modulus_key(128, 64);
    lkb_job faulted;
    bit [7:0] allowed[$];
    int at_issue;
    env.start();
    env.probe_percent = 30;
    env.load_key(modulus, 0);
    run_clean(exp_job(modulus, 0));
    at_issue = first_output_write();
    if (!found(at_issue, "write of the output region")) return;
    faulted = exp_job(modulus, 0);
    prepare(faulted);
    faulted.exp_status = `LKB_STAT_FAULT;
    arm_stuck(target(FI_FADD_CARRY, 0, 0), 1, at_issue, 0);
    env.submit_ok(faulted);
    finish(faulted, allowed, "fault during release");
    expect_fired("fault during release");
    disarm();
    expect_regs_after("fault during release", 1, 0);
    env.read_output(0, 4, "after the release abort");
    env.run_one(exp_job(modulus, 0));
  endtask

  // Second reading cases

  // R1: iteration counter one step ahead
  task test_r1_iter();
    lkb_key modulus = modulus_key(128, 64);
    lkb_job faulted;
    bit [63:0] entries[$];
    bit [7:0] allowed[$] = '{`LKB_STAT_FAULT};
    int at_issue;
    env.start();
    env.probe_percent = 30;
    env.load_key(modulus, 0);
    run_clean(exp_job(modulus, 0));
    at_issue = nth_mm_after(last_table_write() + 1, 5);
    if (!found(at_issue, "exponentiation multiplication")) return;
    arm_flip(target(FI_ARR_ITER, 0, 0), at_issue, 4);
    faulted = exp_job(modulus, 1);
    run_faulted(faulted, allowed, "R1 iteration counter");
    expect_fired("R1 iteration counter");
    disarm();
    read_log(entries);
    lkb_report::check(entries.size() != 0, "R1: iteration counter flip raised no alarm");
    show_log("R1");
  endtask

  // R2: exponent row after its read, and a job length register. A single
  // flip of job state is corrected or rolled back, so the length flip must
  // end in a correct result.
  task test_r2(bit length);
    lkb_key modulus = modulus_key(128, 64);
    lkb_job faulted;
    bit [63:0] entries[$];
    bit [7:0] allowed[$];
    int at_issue;
    string what = length ? "R2 job length register" : "R2 exponent row";
    env.start();
    env.probe_percent = 30;
    env.load_key(modulus, 0);
    run_clean(exp_job(modulus, 0));
    at_issue = nth_mm_after(last_table_write() + 1, 3);
    if (!found(at_issue, "exponentiation multiplication")) return;
    if (length) arm_flip(target(FI_SEQ_LEN, 0, 0), at_issue, 5);
    else begin
      allowed.push_back(`LKB_STAT_FAULT);
      // The exponent row is read once, before the first window
      arm_flip(target(FI_SEQ_EA, 0, 9), -1, 2);
      lkb_fault_ctl::after_e_read = 1;
    end
    faulted = exp_job(modulus, 1);
    run_faulted(faulted, allowed, what);
    expect_fired(what);
    disarm();
    read_log(entries);
    // The held length is corrected in place, so the flip may leave no alarm at all
    if (length) expect_regs_after(what, 0, 0);
    show_log(what);
  endtask

  // R3: a zeroize closes an open output region
  task test_r3();
    lkb_key modulus = modulus_key(96, 20);
    lkb_job done_job;
    word_q_t words;
    bit [1:0] resp[$];
    bit ok = 1;
    env.start();
    env.load_key(modulus, 0);
    done_job = job(`LKB_JOB_MONTMUL, modulus, 0, 2);
    env.run_one(done_job);
    env.window_read(lkb_env::io_base(2) + int'(`LKB_IO_OFF_OUT), 3, words, resp);
    foreach (resp[i]) if (resp[i] != RESP_OKAY) ok = 0;
    lkb_report::check(ok, "R3: completed output region not readable before the zeroize");
    env.write_reg(`LKB_REG_CTRL, 1);
    env.board.flush();
    env.read_output(2, 3, "R3 during the sweep");
    env.wait_sweep();
    env.read_output(2, 3, "R3 after the sweep");
    env.window_read(lkb_env::io_base(2) + int'(`LKB_IO_OFF_OUT), 3, words, resp);
    ok = 1;
    foreach (resp[i]) if (resp[i] != RESP_SLVERR || words[i] != 0) ok = 0;
    lkb_report::check(ok, "R3: output region readable after the zeroize");
  endtask

  // R4: a permanent carry-chain fault aborts exactly once
  task test_r4();
    lkb_key modulus = modulus_key(128, 64);
    bit [31:0] head0;
    int completions;
    env.start();
    env.probe_percent = 20;
    env.load_key(modulus, 0);
    completions = lkb_fault_ctl::completions;
    abort_job(modulus, 0, "R4 carry chain stuck");
    arm_stuck(target(FI_FADD_CARRY, 0, 0), 1, -1, 0);
    repeat (20000) @(env.ctl.cb);
    disarm();
    lkb_report::check(lkb_fault_ctl::completions == completions + 1, $sformatf(
                      "R4: %0d completions for one job", lkb_fault_ctl::completions - completions));
    env.read_reg(`LKB_REG_CQ_HEAD0, head0);
    lkb_report::check(!head0[31], $sformatf("R4: a second record 0x%08x", head0));
    expect_regs_after("R4", 1, 0);
    env.read_output(0, 4, "R4");
  endtask

  // R5: one flipped bit in the stored tag of N after the precompute
  task test_r5();
    lkb_key modulus = modulus_key(128, 64);
    lkb_job faulted;
    bit [7:0] allowed[$];
    int at_issue;
    env.start();
    env.load_key(modulus, 0);
    run_clean(exp_job(modulus, 0));
    at_issue = nth_mm_after(last_table_write() + 1, 0);
    if (!found(at_issue, "first multiplication after the precompute")) return;
    arm_flip(target(FI_TAG_CODE, 0, int'(`LKB_SLOT_MOD) * 22 + 5), at_issue, 1);
    faulted = exp_job(modulus, 1);
    run_faulted(faulted, allowed, "R5 slot tag bit");
    expect_fired("R5 slot tag bit");
    disarm();
    expect_regs_after("R5", 0, 0);
  endtask

  // Selects, write enables and the window index during MODEXP and release

  task test_selects();
    lkb_key modulus = modulus_key(128, 64);
    bit [7:0] allowed[$] = '{`LKB_STAT_FAULT};
    lkb_fault_target targets[$];
    int points[$];
    int delays[$];
    string names[$];
    int exp_point;
    int out_point;
    env.start();
    env.probe_percent = 30;
    env.load_key(modulus, 0);
    run_clean(exp_job(modulus, 0));
    exp_point = nth_mm_after(last_table_write() + 1, 6);
    out_point = first_output_write();
    if (!found(exp_point, "exponentiation") || !found(out_point, "release")) return;

    // On the release the bank flip uses bit 19 (HB becomes TB), because bit 18
    // gives code 7, which no bank has and which the opmem checker stops on
    targets = '{
        target(FI_FADD_PEND_DST, 0, 18),
        target(FI_FADD_PEND_DST, 0, 19),
        target(FI_FADD_PEND_DST, 0, 8),
        target(FI_BANK_WE, 0, 0),
        target(FI_BANK_WE, 0, 1),
        target(FI_BANK_ROW, 0, 1),
        target(FI_SEQ_TAB, 0, 0),
        target(FI_SEQ_TAB, 0, 2),
        target(FI_FADD_DST, 0, 7),
        target(FI_FADD_DST, 0, 19),
        target(FI_BANK_WE, 0, 0),
        target(FI_BANK_ROW, 0, 0)
    };
    points = '{
        exp_point,
        exp_point,
        exp_point,
        exp_point,
        exp_point,
        exp_point,
        exp_point,
        exp_point,
        out_point,
        out_point,
        out_point,
        out_point
    };
    delays = '{20, 20, 20, 20, 20, 20, 2, 2, 0, 0, 0, 0};
    names = '{
        "bank select bit 0 of a product",
        "bank select bit 1 of a product",
        "address bit 2 of a product",
        "write enable, even word",
        "write enable, odd word",
        "row select bit 1",
        "window index bit 0",
        "window index bit 2",
        "release address bit 1",
        "release bank select bit 1",
        "release write enable",
        "release row select bit 0"
    };
    foreach (targets[i]) begin
      lkb_job faulted = exp_job(modulus, i % 4);
      arm_flip(targets[i], points[i], delays[i]);
      run_faulted(faulted, allowed, names[i]);
      expect_fired(names[i]);
      disarm();
      report_alarms(names[i], faulted);
    end
    env.run_one(exp_job(modulus, 0));
  endtask

  // Whether a flip that changed nothing visible was caught or masked cannot be
  // told apart here, so the count of alarms is printed for the review
  task report_alarms(string what, lkb_job faulted);
    bit [31:0] count;
    env.read_reg(`LKB_REG_ELOG_STATUS, count);
    $display("%s: status 0x%02x, %0d error log entries so far", what, faulted.status, count[4:0]);
  endtask

  // Release of RSA_CRT, where the verification reads S back from the output region
  task test_selects_crt();
    lkb_key signer = key("0256_a");
    bit [7:0] allowed[$] = '{`LKB_STAT_FAULT, `LKB_STAT_VERIFY};
    lkb_fault_target targets[$];
    string names[$];
    int out_point;
    env.start();
    env.probe_percent = 30;
    env.load_key(signer, 0);
    run_clean(crt_job(signer, 0, 0, signer.m));
    out_point = first_output_write();
    if (!found(out_point, "write of S")) return;
    targets = '{
        target(FI_FADD_DST, 0, 7),
        target(FI_FADD_DST, 0, 19),
        target(FI_BANK_WE, 0, 0),
        target(FI_BANK_ROW, 0, 0)
    };
    names = '{"S address bit 1", "S bank select bit 1", "S write enable", "S row select bit 0"};
    foreach (targets[i]) begin
      lkb_job faulted = crt_job(signer, 0, i % 4, rand_below(signer.n));
      arm_flip(targets[i], out_point, 0);
      run_faulted(faulted, allowed, names[i]);
      expect_fired(names[i]);
      disarm();
      report_alarms(names[i], faulted);
    end
  endtask

  // Reset in mid-job zeroizes working memory, also when rst_n is low for one cycle only

  task test_reset_sweep(int reset_cycles = 4);
    lkb_key modulus = modulus_key(env.max_bits, 32 * env.max_words + 64);
    lkb_job running;
    int polls = 0;
    env.start();
    learn_zero_code();
    env.load_key(modulus, 0);
    running = exp_job(modulus, 0);
    prepare(running);
    env.submit_ok(running);
    while (lkb_fault_ctl::trace.size() < 40 && polls < 200000) begin
      @(env.ctl.cb);
      polls++;
    end
    lkb_report::check(lkb_fault_ctl::trace.size() >= 40, "job did not reach 40 operations");
    scan_banks();
    for (int bank = 0; bank < `LKB_NUM_BANKS; bank++)
      $display(
          "before reset: bank %0d has %0d rows unlike zero", bank, lkb_fault_ctl::bank_dirty[bank]
      );
    lkb_report::check(
        lkb_fault_ctl::bank_dirty[0] + lkb_fault_ctl::bank_dirty[1] != 0 &&
                          lkb_fault_ctl::bank_dirty[`LKB_BANK_HB] != 0,
        "working banks and HB empty before the reset, the check would prove nothing");
    env.reset(reset_cycles);
    env.wait_sweep();
    expect_swept($sformatf("sweep after a reset of %0d cycles in mid-job", reset_cycles));
    check_inputs_zero(0, 8);
    for (int slot = 0; slot < 4; slot++) env.read_output(slot, 4, "after the reset");
  endtask

  // Fixes of the detection holes

  // Error log entries of one job, by its tag
  task read_job_log(lkb_job job, output bit [63:0] entries[$]);
    bit [63:0] all[$];
    read_log(all);
    entries.delete();
    foreach (all[i]) if (all[i][`LKB_ELOG_TAG] == job.tag) entries.push_back(all[i]);
  endtask

  task show_job_log(string what, lkb_job job);
    bit [63:0] entries[$];
    read_job_log(job, entries);
    $display("%s: %0d error log entries for tag 0x%04x", what, entries.size(), job.tag);
    foreach (entries[i])
      $display(
          "  source %0d action %0d chain %0d PE %0d word %0d iter %0d detail 0x%04x",
          entries[i][`LKB_ELOG_SRC],
          entries[i][`LKB_ELOG_ACT],
          entries[i][`LKB_ELOG_CHAIN],
          entries[i][`LKB_ELOG_PE],
          entries[i][`LKB_ELOG_WORD],
          entries[i][`LKB_ELOG_ITER],
          entries[i][`LKB_ELOG_DETAIL]
      );
  endtask

  // Recovered by retry: OK with the model's result (the scoreboard), retried,
  // no abort and nothing retired
  task expect_recovery(string what, lkb_job faulted, int aborts_before, int min_retries = 1);
    bit [63:0] entries[$];
    bit [31:0] retired;
    int retries;
    int aborts;
    read_job_log(faulted, entries);
    retries = count_action(entries, `LKB_ACT_RETRY) + count_action(entries, `LKB_ACT_ROLLBACK);
    lkb_report::check(faulted.status == `LKB_STAT_OK, $sformatf(
                      "%s: status 0x%02x, a recovery with status OK expected", what, faulted.status
                      ));
    lkb_report::check(retries >= min_retries, $sformatf(
                      "%s: %0d RETRY or ROLLBACK entries in the error log, at least %0d expected",
                      what,
                      retries,
                      min_retries
                      ));
    lkb_report::check(count_action(entries, `LKB_ACT_RETIRE) == 0 && count_action(
                      entries, `LKB_ACT_ABORT) == 0, {what, ": retire or abort entry"});
    abort_count(aborts);
    lkb_report::check(aborts == aborts_before, $sformatf(
                      "%s: ABORT_COUNT went from %0d to %0d", what, aborts_before, aborts));
    env.read_reg(`LKB_REG_RETIRED, retired);
    lkb_report::check(retired == 0, $sformatf("%s: RETIRED 0x%08x", what, retired));
    show_job_log(what, faulted);
  endtask

  function bit log_has_source(bit [63:0] entries[$], bit [3:0] source);
    foreach (entries[i]) if (entries[i][`LKB_ELOG_SRC] == source) return 1;
    return 0;
  endfunction

  // Aborts seen so far, so that each case of a test can check its own
  task abort_count(output int count);
    bit [31:0] data;
    env.read_reg(`LKB_REG_ABORT_COUNT, data);
    count = int'(data[7:0]);
  endtask

  // A permanent fix-bus fault at the same word of every try aborts and
  // never retires the PE that runs the fix pass
  task test_fixbus_perm();
    lkb_key modulus = modulus_key(128, 64);
    lkb_job faulted;
    bit [63:0] entries[$];
    bit [7:0] allowed[$] = '{`LKB_STAT_FAULT};
    string what = "fix bus bit 5 flipped at word 3 of every fix pass";
    env.start();
    env.probe_percent = 20;
    env.load_key(modulus, 0);
    arm_flip(target(FI_FIX_WORD, 0, 5), -1, 0);
    lkb_fault_ctl::every_fix = 1;
    lkb_fault_ctl::fix_offset = 3;
    faulted = exp_job(modulus, 0);
    run_faulted(faulted, allowed, what);
    expect_fired(what);
    disarm();
    read_log(entries);
    lkb_report::check(log_has_source(entries, `LKB_ASRC_FIXBUS), {what, ": no FIXBUS entry"});
    lkb_report::check(count_action(entries, `LKB_ACT_RETIRE) == 0, {what, ": a PE was retired"});
    expect_regs_after(what, faulted.status == `LKB_STAT_FAULT ? 1 : 0, 0);
    show_log(what);
    env.run_one(job(`LKB_JOB_MONTMUL, modulus, 0, 1));
    env.expect_reg(`LKB_REG_RETIRED, 32'hFFFF_FFFF, 0, "RETIRED after the fix bus fault");
  endtask

  // A PE that fails only in its fix passes is retired, and the job and the
  // later ones are correct with the fault still present
  task test_fixpass_pe();
    lkb_key modulus = modulus_key(128, 64);
    lkb_job faulted;
    bit [63:0] entries[$];
    bit [7:0] allowed[$];
    bit retired = 0;
    string what = "fix operand bit 4 of PE 2 stuck at 1 in fix passes";
    env.start();
    env.probe_percent = 20;
    env.load_key(modulus, 0);
    arm_stuck(target(FI_PE_FIX_PREV, 2, 4), 1, -1, 0);
    lkb_fault_ctl::stuck_when_live = 1;
    faulted = exp_job(modulus, 0);
    run_faulted(faulted, allowed, what);
    expect_fired(what);
    read_log(entries);
    foreach (entries[i])
      if (entries[i][`LKB_ELOG_ACT] == `LKB_ACT_RETIRE && entries[i][`LKB_ELOG_PE] == 2)
        retired = 1;
    lkb_report::check(retired, {what, ": no RETIRE entry naming PE 2"});
    expect_regs_after(what, 0, 32'h4);
    show_log(what);
    run_faulted(exp_job(modulus, 1), allowed, "MODEXP after the fix-pass retirement");
    run_faulted(job(`LKB_JOB_MONTMUL, modulus, 0, 2), allowed,
                "MONTMUL after the fix-pass retirement");
    disarm();
    expect_regs_after("jobs after the fix-pass retirement", 0, 32'h4);
  endtask

  // A stuck bit in one PE's own fix-bus input register fails its parity there
  // while the bus word is clean, so that PE is retired and the jobs are correct
  task test_fixin_pe();
    lkb_key modulus = modulus_key(128, 64);
    bit [63:0] entries[$];
    bit [7:0] allowed[$];
    bit retired = 0;
    string what = "fix input bit 4 of PE 2 stuck at 1 in fix passes";
    env.start();
    env.probe_percent = 20;
    env.load_key(modulus, 0);
    arm_stuck(target(FI_PE_FIX_IN, 2, 4), 1, -1, 0);
    lkb_fault_ctl::stuck_when_live = 1;
    run_faulted(exp_job(modulus, 0), allowed, what);
    expect_fired(what);
    read_log(entries);
    foreach (entries[i])
      if (entries[i][`LKB_ELOG_ACT] == `LKB_ACT_RETIRE && entries[i][`LKB_ELOG_PE] == 2)
        retired = 1;
    lkb_report::check(retired, {what, ": no RETIRE entry naming PE 2"});
    lkb_report::check(!log_has_source(entries, `LKB_ASRC_FIXBUS), {what, ": FIXBUS entry"});
    expect_regs_after(what, 0, 32'h4);
    show_log(what);
    run_faulted(exp_job(modulus, 1), allowed, "MODEXP after the fix input retirement");
    run_faulted(job(`LKB_JOB_MONTMUL, modulus, 0, 2), allowed,
                "MONTMUL after the fix input retirement");
    disarm();
    expect_regs_after("jobs after the fix input retirement", 0, 32'h4);
  endtask

  task len_case(lkb_job faulted, lkb_fault_target first, int at_issue, string what);
    bit [7:0] allowed[$];
    int aborts;
    abort_count(aborts);
    arm_flip(first, at_issue, 5);
    run_faulted(faulted, allowed, what);
    expect_fired(what);
    disarm();
    expect_recovery(what, faulted, aborts, 0);
  endtask

  // Single flips of the job lengths are corrected or rolled back; a double
  // flip of one length ends in FAULT with nothing released
  task test_len_flip();
    lkb_key modulus = modulus_key(128, 64);
    lkb_key signer = key("0256_a");
    lkb_job faulted;
    bit [7:0] allowed[$];
    int exp_point;
    int crt_point;
    int aborts;
    int aborts_after;
    env.start();
    env.probe_percent = 20;
    env.load_key(modulus, 0);
    env.load_key(signer, 1);
    run_clean(crt_job(signer, 1, 0, signer.m));
    crt_point = nth_ctx_mm_after(last_table_write() + 1, `LKB_CTX_Q, 4);
    run_clean(exp_job(modulus, 0));
    exp_point = nth_mm_after(last_table_write() + 1, 6);
    if (!found(exp_point, "exponentiation") || !found(crt_point, "q chain exponentiation")) return;

    // Single flips, each a job of its own
    len_case(exp_job(modulus, 1), target(FI_SEQ_LEN, 1, 0), exp_point,
             "check bit 0 of the length word");
    len_case(exp_job(modulus, 2), target(FI_SEQ_LEN, 2, 1), exp_point,
             "exponent window count, bit 1");
    len_case(crt_job(signer, 1, 3, rand_below(signer.n)), target(FI_SEQ_LEN, 3, 0), crt_point,
             "s_p during RSA_CRT, bit 0");

    // Double flip of s: FAULT, the output region stays closed
    abort_count(aborts);
    arm_flip(target(FI_SEQ_LEN, 0, 0), exp_point, 5);
    lkb_fault_ctl::second = target(FI_SEQ_LEN, 0, 1);
    lkb_fault_ctl::second_now = 1;
    faulted = exp_job(modulus, 0);
    prepare(faulted);
    faulted.exp_status = `LKB_STAT_FAULT;
    env.submit_ok(faulted);
    finish(faulted, allowed, "s, bits 0 and 1");
    expect_fired("s, bits 0 and 1");
    disarm();
    abort_count(aborts_after);
    lkb_report::check(aborts_after == aborts + 1, $sformatf(
                      "s, bits 0 and 1: ABORT_COUNT went from %0d to %0d", aborts, aborts_after));
    show_job_log("s, bits 0 and 1", faulted);

    // A data bit and a check bit of the same length word: a double error, so the
    // job may fault but must never release a wrong value
    allowed = '{`LKB_STAT_FAULT};
    arm_flip(target(FI_SEQ_LEN, 0, 0), exp_point, 5);
    lkb_fault_ctl::second = target(FI_SEQ_LEN, 1, 0);
    lkb_fault_ctl::second_now = 1;
    faulted = exp_job(modulus, 1);
    run_faulted(faulted, allowed, "s bit 0 and check bit 0");
    expect_fired("s bit 0 and check bit 0");
    disarm();
    show_job_log("s bit 0 and check bit 0", faulted);
    env.run_one(exp_job(modulus, 2));
  endtask

  // A flipped slot-tag valid bit is corrected
  task test_tagvalid_flip();
    lkb_key modulus = modulus_key(128, 64);
    lkb_job faulted;
    bit [7:0] allowed[$];
    int at_issue;
    int slots[$] = '{int'(`LKB_SLOT_MOD), int'(`LKB_SLOT_TAB0) + 5};
    string names[$] = '{"valid bit of the N slot", "valid bit of table entry 5"};
    env.start();
    env.probe_percent = 20;
    env.load_key(modulus, 0);
    run_clean(exp_job(modulus, 0));
    at_issue = nth_mm_after(last_table_write() + 1, 0);
    if (!found(at_issue, "first multiplication after the precompute")) return;
    foreach (slots[i]) begin
      int aborts;
      abort_count(aborts);
      arm_flip(target(FI_TAG_VALID, 0, slots[i]), at_issue, 1);
      faulted = exp_job(modulus, i + 1);
      run_faulted(faulted, allowed, names[i]);
      expect_fired(names[i]);
      disarm();
      expect_recovery(names[i], faulted, aborts, 0);
    end
  endtask

  // A flip between the engine write port and the SECDED encoder: the
  // producing operation is retried and the job is correct
  task wrpath_case(lkb_job faulted, int at_issue, int bit_index, string what);
    bit [`LKB_OP_W-1:0] clean_trace[$] = lkb_fault_ctl::trace;
    bit [`LKB_OP_W-1:0] producer;
    bit [7:0] allowed[$];
    int aborts;
    if (!found(at_issue, what)) return;
    abort_count(aborts);
    producer = clean_trace[at_issue];
    arm_flip(target(FI_BANK_DATA, 0, bit_index), at_issue, 4);
    lkb_fault_ctl::bank_filter = int'(ops[at_issue].dst_bank);
    run_faulted(faulted, allowed, what);
    expect_fired(what);
    disarm();
    expect_recovery(what, faulted, aborts);
    lkb_report::check(retried_first(clean_trace, lkb_fault_ctl::trace, producer), $sformatf(
                      "%s: the producing operation (issue %0d, bank %0d slot %0d) is not issued again where the faulted trace leaves the clean one",
                      what,
                      at_issue,
                      ops[at_issue].dst_bank,
                      ops[at_issue].dst_slot
                      ));
  endtask

  task test_wrpath_flip();
    lkb_key modulus = modulus_key(128, 64);
    lkb_key signer = key("0256_a");
    env.start();
    env.probe_percent = 20;
    env.load_key(modulus, 0);
    env.load_key(signer, 1);
    run_clean(exp_job(modulus, 0));
    wrpath_case(exp_job(modulus, 0), nth_mm_after(last_table_write() + 1, 4), 37,
                "write data bit 37 of a MODEXP product");
    run_clean(crt_job(signer, 1, 0, signer.m));
    wrpath_case(crt_job(signer, 1, 0, rand_below(signer.n)), nth_ctx_mm_after(
                last_table_write() + 1, `LKB_CTX_Q, 3), 6, "write data bit 6 of a q chain product");
  endtask

  // A bit of the held write data of lkb_fadd, after the copies' compare. A flip
  // must stop that write at the port and retry the operation that made it, and
  // a stuck bit must end the job in FAULT with nothing released. The NINV of
  // setup has no residue check of its own, so only the hold compare sees it.
  task hold_flip_case(lkb_job faulted, int at_issue, int bit_index, string what);
    bit [`LKB_OP_W-1:0] clean_trace[$] = lkb_fault_ctl::trace;
    bit [`LKB_OP_W-1:0] producer;
    bit [7:0] allowed[$];
    int aborts;
    if (!found(at_issue, what)) return;
    abort_count(aborts);
    producer = clean_trace[at_issue];
    arm_flip(target(FI_FADD_HOLD_DATA, int'(ops[at_issue].dst_bank), bit_index), at_issue, 0);
    run_faulted(faulted, allowed, what);
    expect_fired(what);
    disarm();
    expect_recovery(what, faulted, aborts);
    lkb_report::check(retried_first(clean_trace, lkb_fault_ctl::trace, producer), $sformatf(
                      "%s: the producing operation (issue %0d, opcode %0d, bank %0d slot %0d) is not issued again where the faulted trace leaves the clean one",
                      what,
                      at_issue,
                      ops[at_issue].opcode,
                      ops[at_issue].dst_bank,
                      ops[at_issue].dst_slot
                      ));
  endtask

  task hold_stuck_case(lkb_job faulted, int bit_index, bit value, string what);
    bit [63:0] entries[$];
    bit [7:0] allowed[$];
    int aborts;
    int aborts_after;
    abort_count(aborts);
    prepare(faulted);
    faulted.exp_status = `LKB_STAT_FAULT;
    arm_stuck(target(FI_FADD_HOLD_DATA, -1, bit_index), value, -1, 0);
    env.submit_ok(faulted);
    finish(faulted, allowed, what);
    expect_fired(what);
    disarm();
    abort_count(aborts_after);
    lkb_report::check(aborts_after == aborts + 1, $sformatf(
                      "%s: ABORT_COUNT went from %0d to %0d", what, aborts, aborts_after));
    read_job_log(faulted, entries);
    lkb_report::check(log_has_source(entries, `LKB_ASRC_FADD), {
                      what, ": no FADD alarm in the error log"});
    show_job_log(what, faulted);
  endtask

  task test_fadd_hold();
    lkb_key modulus = modulus_key(128, 64);
    env.start();
    env.probe_percent = 20;
    env.load_key(modulus, 0);

    // MONTMUL: the N' of its setup and its product. Each faulted job follows a
    // clean one, whose trace it is compared with.
    run_clean(job(`LKB_JOB_MONTMUL, modulus, 0, 1));
    hold_flip_case(job(`LKB_JOB_MONTMUL, modulus, 0, 1), nth_opcode_after(0, `LKB_OP_NINV, 0), 40,
                   "MONTMUL, held N' bit 40");
    run_clean(job(`LKB_JOB_MONTMUL, modulus, 0, 1));
    hold_flip_case(job(`LKB_JOB_MONTMUL, modulus, 0, 1), last_opcode(`LKB_OP_MM), 59,
                   "MONTMUL, held product bit 59");

    // MODEXP: the N' of its setup and a multiplication of the exponentiation
    run_clean(exp_job(modulus, 0));
    hold_flip_case(exp_job(modulus, 0), nth_opcode_after(0, `LKB_OP_NINV, 0), 59,
                   "MODEXP, held N' bit 59");
    run_clean(exp_job(modulus, 0));
    hold_flip_case(exp_job(modulus, 0), nth_mm_after(last_table_write() + 1, 4), 40,
                   "MODEXP, held product bit 40");

    // Stuck bits from the start of the job
    hold_stuck_case(job(`LKB_JOB_MONTMUL, modulus, 0, 2), 40, 1,
                    "MONTMUL, held data bit 40 stuck at 1");
    hold_stuck_case(exp_job(modulus, 3), 59, 0, "MODEXP, held data bit 59 stuck at 0");
    env.run_one(exp_job(modulus, 0));
  endtask

  // A transient fault in the result of every vector operation class is caught
  // before commit and retried
  task vec_case(lkb_job faulted, lkb_fault_target first, int at_issue, int delay, string what);
    bit [7:0] allowed[$];
    int aborts;
    if (!found(at_issue, what)) return;
    abort_count(aborts);
    arm_flip(first, at_issue, delay);
    run_faulted(faulted, allowed, what);
    expect_fired(what);
    disarm();
    expect_recovery(what, faulted, aborts);
  endtask

  task test_vec_faults();
    lkb_key modulus = modulus_key(128, 64);
    lkb_key signer = key("0256_a");
    int garner;
    env.start();
    env.probe_percent = 0;
    env.load_key(modulus, 0);
    env.load_key(signer, 1);
    run_clean(exp_job(modulus, 0));
    vec_case(exp_job(modulus, 1), target(FI_FADD_WDATA, 0, 3), last_opcode(`LKB_OP_CANON), 0,
             "CANON result bit 3");
    vec_case(exp_job(modulus, 2), target(FI_FADD_FLAG_EQ, 0, 0), last_opcode(`LKB_OP_CMP), 0,
             "CMP flag_eq at the release compare");
    vec_case(exp_job(modulus, 3), target(FI_FADD_WDATA, 0, 40), nth_opcode_after(0, `LKB_OP_DBL, 2),
             0, "setup DBL result bit 40");
    run_clean(crt_job(signer, 1, 0, signer.m));
    garner = last_opcode(`LKB_OP_MSUB);
    vec_case(crt_job(signer, 1, 1, rand_below(signer.n)), target(FI_FADD_WDATA, 0, 9), garner, 0,
             "Garner MSUB result bit 9");
    vec_case(crt_job(signer, 1, 2, rand_below(signer.n)), target(FI_FADD_WDATA, 0, 50),
             nth_opcode_after(garner, `LKB_OP_ADD, 0), 0, "Garner ADD result bit 50");
  endtask

  // A flip in control state that both lkb_fadd lanes share
  task test_fadd_ctl();
    lkb_key modulus = modulus_key(128, 64);
    env.start();
    env.probe_percent = 0;
    env.load_key(modulus, 0);
    run_clean(exp_job(modulus, 0));
    vec_case(exp_job(modulus, 1), target(FI_FADD_OPC, 0, 1), nth_opcode_after(0, `LKB_OP_DBL, 2), 6,
             "opcode bit 1 in a setup DBL");
    vec_case(exp_job(modulus, 2), target(FI_FADD_GE, 0, 0), last_opcode(`LKB_OP_CANON), 0,
             "compare result between the CANON passes");
    // The main copy then reads on the other phase, which its own phase
    // assertions flag, so the checkers are off from the flip until the end
    lkb_retry_ctl::checkers_off_at_flip = 1;
    vec_case(exp_job(modulus, 3), target(FI_FADD_PHASE, 0, 0), nth_opcode_after(0, `LKB_OP_DBL, 2),
             6, "phase bit of the main copy in a setup DBL");
    lkb_retry_ctl::checkers_off_at_flip = 0;
    lkb_retry_ctl::checkers_on_request = 1;
    while (lkb_retry_ctl::checkers_on_request) @(env.ctl.cb);
  endtask

  // An MM issued with len_b out of range raises ARR_CTL
  task test_mm_lenb();
    lkb_key modulus = modulus_key(128, 64);
    lkb_job faulted;
    bit [63:0] entries[$];
    bit [7:0] allowed[$] = '{`LKB_STAT_FAULT};
    bit [`LKB_LEN_W-1:0] values[$];
    int at_issue;
    env.start();
    env.probe_percent = 20;
    env.load_key(modulus, 0);
    run_clean(exp_job(modulus, 0));
    at_issue = nth_mm_after(last_table_write() + 1, 2);
    if (!found(at_issue, "exponentiation multiplication")) return;

    // Zero, one past the longest length any operand may have (MAX_WORDS + 2),
    // and far out. The last one overruns the array's feed FIFO if it is not
    // refused.
    values = '{0, `LKB_LEN_W'(env.max_words + 3), 8'hFF};
    foreach (values[i]) begin
      string what = $sformatf("MM issued with len_b %0d", values[i]);
      arm_flip(target(FI_NONE, 0, 0), at_issue, 0);
      lkb_fault_ctl::armed = 0;
      lkb_fault_ctl::force_len_b = 1;
      lkb_fault_ctl::len_b_value = values[i];
      faulted = exp_job(modulus, i + 1);
      run_faulted(faulted, allowed, what);
      lkb_report::check(lkb_fault_ctl::len_b_forced, {what, ": the issue was never forced"});
      lkb_fault_ctl::force_len_b = 0;
      read_job_log(faulted, entries);
      lkb_report::check(log_has_source(entries, `LKB_ASRC_ARR_CTL), {what, ": no ARR_CTL entry"});
      show_job_log(what, faulted);
    end
  endtask

  // Frame of the sequencer step and the held job word

  function bit seq_reason_logged(bit [63:0] entries[$], bit [3:0] reason);
    foreach (entries[i]) begin
      bit [15:0] detail = entries[i][`LKB_ELOG_DETAIL];
      if (entries[i][`LKB_ELOG_SRC] == `LKB_ASRC_SEQ && detail[15:12] == reason) return 1;
    end
    return 0;
  endfunction

  // A flip of a frame register or of its copy raises SEQ with the frame reason (9)
  // at once, and the rollback restores both, so the job ends with the model's result
  task frame_case(lkb_job faulted, lkb_fault_target first, int at_issue, int delay, string what);
    bit [63:0] entries[$];
    bit [7:0] allowed[$];
    int aborts;
    if (!found(at_issue, what)) return;
    abort_count(aborts);
    arm_flip(first, at_issue, delay);
    run_faulted(faulted, allowed, what);
    expect_fired(what);
    disarm();
    expect_recovery(what, faulted, aborts);
    read_job_log(faulted, entries);
    lkb_report::check(seq_reason_logged(entries, 4'd9), {
                      what, ": no SEQ entry with the frame reason"});
  endtask

  task test_seq_frame();
    lkb_key modulus = modulus_key(128, 64);
    lkb_key signer = key("0256_a");
    int setup_point;
    int exp_point;
    int q_setup_point;
    int q_exp_point;
    env.start();
    env.probe_percent = 20;
    env.load_key(modulus, 0);
    env.load_key(signer, 1);

    // MODEXP: a setup doubling, and a multiplication of the window loop
    run_clean(exp_job(modulus, 0));
    setup_point = nth_opcode_after(0, `LKB_OP_DBL, 2);
    exp_point   = nth_mm_after(last_table_write() + 1, 6);
    frame_case(exp_job(modulus, 1), target(FI_SEQ_FRAME, 0, 0), setup_point, 3,
               "return address bit 0 in the setup");
    frame_case(exp_job(modulus, 2), target(FI_SEQ_FRAME, 2, 2), exp_point, 4,
               "working slot of chain 0, bit 2, in the window loop");
    frame_case(exp_job(modulus, 3), target(FI_SEQ_FRAME, 4, 1), exp_point, 4,
               "window mode bit 1 in the window loop");
    frame_case(exp_job(modulus, 0), target(FI_SEQ_FRAME, 5, 0), exp_point, 4,
               "window active in the window loop");
    frame_case(exp_job(modulus, 1), target(FI_SEQ_FRAME_COPY, 0, 11), exp_point, 4,
               "copy of the working slot of chain 0, bit 2");

    // RSA_CRT: the q context setup and the q chain of the lockstep exponentiation
    run_clean(crt_job(signer, 1, 0, signer.m));
    q_setup_point = nth_ctx_mm_after(0, `LKB_CTX_Q, 1);
    q_exp_point   = nth_ctx_mm_after(last_table_write() + 1, `LKB_CTX_Q, 4);
    frame_case(crt_job(signer, 1, 1, rand_below(signer.n)), target(FI_SEQ_FRAME, 1, 0),
               q_setup_point, 3, "subroutine context bit 0 in the q setup");
    frame_case(crt_job(signer, 1, 2, rand_below(signer.n)), target(FI_SEQ_FRAME, 0, 3),
               q_setup_point, 3, "return address bit 3 in the q setup");
    frame_case(crt_job(signer, 1, 3, rand_below(signer.n)), target(FI_SEQ_FRAME, 3, 2), q_exp_point,
               4, "working slot of chain 1, bit 2, in the exponentiation");
    frame_case(crt_job(signer, 1, 0, rand_below(signer.n)), target(FI_SEQ_FRAME, 4, 0), q_exp_point,
               4, "window mode bit 0 in the exponentiation");
    frame_case(crt_job(signer, 1, 1, rand_below(signer.n)), target(FI_SEQ_FRAME_COPY, 0, 23),
               q_exp_point, 4, "copy of the return address, bit 6");
  endtask

  // One flip of the held job word is corrected where it is read, with no retry
  task job_word_case(lkb_job faulted, lkb_fault_target first, int at_issue, int delay, string what);
    bit [7:0] allowed[$];
    int aborts;
    if (!found(at_issue, what)) return;
    abort_count(aborts);
    arm_flip(first, at_issue, delay);
    run_faulted(faulted, allowed, what);
    expect_fired(what);
    disarm();
    expect_recovery(what, faulted, aborts, 0);
  endtask

  task test_seq_job();
    lkb_key modulus = modulus_key(128, 64);
    lkb_key signer = key("0256_a");
    lkb_job faulted;
    bit [7:0] allowed[$];
    int exp_point;
    int verify_point;
    int aborts;
    int aborts_after;
    string what;
    env.start();
    env.probe_percent = 20;
    env.load_key(modulus, 0);
    env.load_key(signer, 1);

    run_clean(exp_job(modulus, 0));
    exp_point = nth_mm_after(last_table_write() + 1, 5);
    job_word_case(exp_job(modulus, 1), target(FI_SEQ_JOB, 0, 23), exp_point, 5,
                  "status bit 0 in the window loop");
    job_word_case(exp_job(modulus, 2), target(FI_SEQ_JOB, 0, 4), exp_point, 5,
                  "tag bit 4 in the window loop");
    job_word_case(exp_job(modulus, 3), target(FI_SEQ_JOB, 0, 18), exp_point, 5,
                  "I/O slot bit 1 in the window loop");
    job_word_case(exp_job(modulus, 1), target(FI_SEQ_JOB_COPY, 0, 17), exp_point, 5,
                  "copy of I/O slot bit 0 in the window loop");
    run_clean(crt_job(signer, 1, 0, signer.m));
    verify_point = nth_ctx_mm_after(first_output_write(), `LKB_CTX_N, 2);
    job_word_case(crt_job(signer, 1, 2, rand_below(signer.n)), target(FI_SEQ_JOB, 0, 31),
                  verify_point, 4, "failed-verification bit in the verification");
    job_word_case(crt_job(signer, 1, 3, rand_below(signer.n)), target(FI_SEQ_JOB, 0, 29),
                  verify_point, 4, "status bit 6 in the verification");

    // Two flips, tag bit 3 and I/O slot bit 0, in a job on slot 1 while the
    // result of a finished job is open on slot 0. The job ends with FAULT under
    // its own tag, its own slot stays closed, and slot 0 keeps its result.
    what = "tag bit 3 and I/O slot bit 0 together";
    run_clean(exp_job(modulus, 0));
    abort_count(aborts);
    arm_flip(target(FI_SEQ_JOB, 0, 3), exp_point, 5);
    lkb_fault_ctl::second = target(FI_SEQ_JOB, 0, 17);
    lkb_fault_ctl::second_now = 1;
    faulted = exp_job(modulus, 1);
    prepare(faulted);
    faulted.exp_status = `LKB_STAT_FAULT;
    env.submit_ok(faulted);
    finish(faulted, allowed, what);
    expect_fired(what);
    disarm();
    abort_count(aborts_after);
    lkb_report::check(aborts_after == aborts + 1, $sformatf(
                      "%s: ABORT_COUNT went from %0d to %0d", what, aborts, aborts_after));
    env.read_output(0, lkb_env::output_words(faulted.nbits), {what, ": slot 0"});
    show_job_log(what, faulted);
    env.run_one(exp_job(modulus, 2));
  endtask

  // A flip of sequencer state that the issue and the verification rely on is
  // caught by its copy and rolled back: the prepared descriptor (reason 10), the
  // verification flags (reason 1) and the exponent row index of one decoder
  // (reason 3, because the decoders then read different rows)
  function int lowest_bit(bit [`LKB_OP_W-1:0] mask);
    for (int i = 0; i < `LKB_OP_W; i++) if (mask[i]) return i;
    return -1;
  endfunction

  task seq_issue_case(lkb_job faulted, lkb_fault_target first, int at_issue, int delay,
                      bit [3:0] reason, string what);
    bit [63:0] entries[$];
    bit [7:0] allowed[$];
    int aborts;
    if (!found(at_issue, what)) return;
    abort_count(aborts);
    arm_flip(first, at_issue, delay);
    run_faulted(faulted, allowed, what);
    expect_fired(what);
    disarm();
    expect_recovery(what, faulted, aborts);
    read_job_log(faulted, entries);
    lkb_report::check(seq_reason_logged(entries, reason), $sformatf(
                      "%s: no SEQ entry with reason %0d", what, reason));
  endtask

  task test_seq_issue();
    lkb_key modulus = modulus_key(128, 64);
    bit [`LKB_OP_W-1:0] dst_mask = '0;
    bit [`LKB_OP_W-1:0] ctx_mask = '0;
    int dst;
    int ctx;
    int exp_point;
    int release_cmp;
    dst_mask[`LKB_OP_DST] = '1;
    ctx_mask[`LKB_OP_CTX] = '1;
    dst = lowest_bit(dst_mask);
    ctx = lowest_bit(ctx_mask);
    env.start();
    env.probe_percent = 20;
    env.load_key(modulus, 0);
    run_clean(exp_job(modulus, 0));
    exp_point   = nth_mm_after(last_table_write() + 1, 4);
    release_cmp = last_opcode(`LKB_OP_CMP);

    // Destination address bit 2, the context and opcode bit 0 of the operation
    // waiting for its issue
    seq_issue_case(exp_job(modulus, 1), target(FI_SEQ_DESC, 0, dst + `LKB_SLOT_W + 2), exp_point,
                   10, 4'd10, "prepared destination address bit 2");
    seq_issue_case(exp_job(modulus, 2), target(FI_SEQ_DESC, 0, ctx), exp_point, 10, 4'd10,
                   "prepared context bit 0");
    seq_issue_case(exp_job(modulus, 3), target(FI_SEQ_DESC, 0, 0), exp_point, 10, 4'd10,
                   "prepared opcode bit 0");

    // The verification flag of a multiplication in flight, and the compare result
    // of the release compare between its done and its commit
    seq_issue_case(exp_job(modulus, 0), target(FI_SEQ_VERI, 0, 0), exp_point, 6, 4'd1,
                   "verification flag of a multiplication in flight");
    seq_issue_case(exp_job(modulus, 1), target(FI_SEQ_EQ, 0, 0), release_cmp, 0, 4'd1,
                   "compare result of the release compare");

    // The row index of each decoder's first exponent read, which comes after the
    // first issue
    seq_issue_case(exp_job(modulus, 2), target(FI_SEQ_EXP_INDEX, 0, 0), 0, 0, 4'd3,
                   "exponent row index of the first decoder");
    seq_issue_case(exp_job(modulus, 3), target(FI_SEQ_EXP_INDEX, 1, 0), 0, 0, 4'd3,
                   "exponent row index copy of the second decoder");
  endtask

  // One flipped bit of the sequencer state where no operation can be rolled back
  // (idle, the length check, the opening of the output slot) is put right without
  // an alarm. The engine must take and finish the next job, and each job completes
  // once. A flip in DONE right after the opening is left out, because the bound
  // checker requires the completion in the cycle after the opening.
  task test_seq_state();
    lkb_key modulus = modulus_key(128, 64);
    bit [7:0] allowed[$];
    bit [31:0] log_status;
    int completions;
    int aborts;
    int logged;
    string what;
    env.start();
    env.probe_percent = 20;
    env.load_key(modulus, 0);
    run_clean(exp_job(modulus, 0));

    what = "state bit 3 while idle";
    env.read_reg(`LKB_REG_ELOG_STATUS, log_status);
    logged = int'(log_status[4:0]);
    arm_flip(target(FI_SEQ_STATE, 0, 3), -1, 0);
    repeat (20) @(env.ctl.cb);
    expect_fired(what);
    disarm();
    env.run_one(exp_job(modulus, 1));
    env.expect_reg(`LKB_REG_ELOG_STATUS, 32'h1F, 32'(logged), {what, ": ELOG_STATUS.COUNT"});

    what = "state bit 0 in the length check";
    abort_count(aborts);
    arm_flip(target(FI_SEQ_STATE, 1, 0), -1, 0);
    run_faulted(exp_job(modulus, 2), allowed, what);
    expect_fired(what);
    disarm();
    expect_regs_after(what, aborts, 0);

    what = "state bit 6 at the opening of the output slot";
    completions = lkb_fault_ctl::completions;
    arm_flip(target(FI_SEQ_STATE, 2, 6), -1, 0);
    run_faulted(exp_job(modulus, 3), allowed, what);
    expect_fired(what);
    disarm();
    repeat (100) @(env.ctl.cb);
    lkb_report::check(
        lkb_fault_ctl::completions == completions + 1, $sformatf(
        "%s: %0d completions for one job", what, lkb_fault_ctl::completions - completions));
    expect_regs_after(what, aborts, 0);
    env.run_one(exp_job(modulus, 0));
  endtask

  // PE-local checks. Each flip must be reported first as PE_REG by the PE that holds it, and the
  // job must recover by a retry with the reference model's result.

  task pe_local_case(lkb_key modulus, lkb_fault_target flip, int nth, int delay, int word,
                     string what);
    lkb_job faulted = exp_job(modulus, 1);
    bit [63:0] entries[$];
    bit [7:0] allowed[$];
    bit [63:0] first;
    int aborts;
    int at_issue = nth_mm_after(last_table_write() + 1, nth);
    if (!found(at_issue, what)) return;
    abort_count(aborts);
    arm_flip(flip, at_issue, delay);
    run_faulted(faulted, allowed, what);
    expect_fired(what);
    disarm();
    expect_recovery(what, faulted, aborts);
    read_job_log(faulted, entries);
    if (entries.size() == 0) return;

    // Entry 0 is the newest, so the job's first alarm is the last one
    first = entries[entries.size()-1];
    lkb_report::check(
        first[`LKB_ELOG_SRC] == `LKB_ASRC_PE_REG && int'(first[`LKB_ELOG_PE]) == lkb_fault_ctl::hit_pe,
        $sformatf("%s: first alarm source %0d PE %0d, PE_REG of PE %0d expected", what,
                  first[`LKB_ELOG_SRC], first[`LKB_ELOG_PE], lkb_fault_ctl::hit_pe));
    if (word >= 0)
      lkb_report::check(int'(first[`LKB_ELOG_WORD]) == word, $sformatf(
                        "%s: first alarm names word %0d, %0d expected", what,
                        first[`LKB_ELOG_WORD], word));
  endtask

  task test_pe_local(string check);
    lkb_key modulus = modulus_key(128, 64);
    env.start();
    env.probe_percent = 20;
    env.load_key(modulus, 0);
    run_clean(exp_job(modulus, 0));
    case (check)
      "qf": begin
        pe_local_case(modulus, target(FI_PE_QF, -1, 13), 5, 0, -1, "fix-pass quotient bit 13");
        pe_local_case(modulus, target(FI_PE_QF, -1, 30), 9, 0, -1, "fix-pass quotient bit 30");
      end
      "link0": begin
        pe_local_case(modulus, target(FI_PE_LINK0, 2, 9), 5, 0, 0,
                      "link word 0 bit 9 into PE 2");
        pe_local_case(modulus, target(FI_PE_LINK0, 1, 27), 8, 3, 0,
                      "link word 0 bit 27 into PE 1");
      end
      "valid": begin
        pe_local_case(modulus, target(FI_PE_VALID, 1, 0), 5, 6, -1, "link valid of PE 1");
        pe_local_case(modulus, target(FI_PE_VALID, 1, 1), 6, 7, -1, "link first of PE 1");
        pe_local_case(modulus, target(FI_PE_VALID, 2, 2), 7, 6, -1, "operand valid 1 of PE 2");
        pe_local_case(modulus, target(FI_PE_VALID, 1, 3), 8, 8, -1, "operand valid 2 of PE 1");
        pe_local_case(modulus, target(FI_PE_VALID, 1, 4), 9, 5, -1, "result valid of PE 1");
        pe_local_case(modulus, target(FI_PE_VALID, 2, 5), 10, 9, -1, "quotient valid of PE 2");
        pe_local_case(modulus, target(FI_PE_VALID, -1, 6), 11, 0, -1,
                      "fix-pass quotient valid");
      end
      "emit_words": begin
        pe_local_case(modulus, target(FI_PE_EMIT_WORDS, 1, 4), 5, 6, -1,
                      "emit word count bit 4 of PE 1");
        pe_local_case(modulus, target(FI_PE_EMIT_WORDS, 3, 0), 8, 7, -1,
                      "emit word count bit 0 of PE 3");
      end
      default: begin
        pe_local_case(modulus, target(FI_PE_WORDS, 1, 4), 5, 6, -1,
                      "pass word count bit 4 of PE 1");
        pe_local_case(modulus, target(FI_PE_WORDS, 2, 1), 8, 7, -1,
                      "pass word count bit 1 of PE 2");
      end
    endcase
  endtask

  // Retirement mask copies

  // A bit of either copy flipped once raises ARR_CTL with the copy's DETAIL bit. During a job the
  // datapath is flushed and the job recovers by a retry, and between jobs the alarm is logged and
  // the next job runs as usual. The mask itself never changes.
  task test_mask_copy();
    lkb_key modulus = modulus_key(128, 64);
    bit [63:0] entries[$];
    env.start();
    env.probe_percent = 20;
    env.load_key(modulus, 0);
    run_clean(exp_job(modulus, 0));

    arm_flip(target(FI_MASK_COPY, 0, 3), -1, 0);
    repeat (20) @(env.ctl.cb);
    expect_fired("array's mask copy between jobs");
    disarm();
    read_log(entries);
    lkb_report::check(mask_copy_entries(entries, 15) == 1, $sformatf(
                      "array's mask copy between jobs: %0d ARR_CTL entries with DETAIL bit 15",
                      mask_copy_entries(entries, 15)));
    lkb_report::check(count_action(entries, `LKB_ACT_RETRY) == 0 && count_action(
                      entries, `LKB_ACT_ABORT) == 0, {
                      "array's mask copy between jobs: retry or abort with no job running"});

    mask_copy_case("array's mask copy in a job", exp_job(modulus, 1),
                   nth_mm_after(last_table_write() + 1, 5), 0, 15);
    mask_copy_case("registers' mask copy in a job", exp_job(modulus, 2),
                   nth_mm_after(last_table_write() + 1, 9), 1, 14);
  endtask

  function int mask_copy_entries(bit [63:0] entries[$], int detail_bit);
    int count = 0;
    foreach (entries[i])
    if (entries[i][`LKB_ELOG_SRC] == `LKB_ASRC_ARR_CTL && entries[i][32+detail_bit]) count++;
    return count;
  endfunction

  task mask_copy_case(string what, lkb_job faulted, int at_issue, int copy, int detail_bit);
    bit [63:0] entries[$];
    bit [63:0] earlier[$];
    bit [ 7:0] allowed[$];
    if (!found(at_issue, what)) return;
    read_log(earlier);
    arm_flip(target(FI_MASK_COPY, copy, copy), at_issue, 10);
    run_faulted(faulted, allowed, what);
    expect_fired(what);
    disarm();
    read_log(entries);
    lkb_report::check(faulted.status == `LKB_STAT_OK, {what, ": the job did not end OK"});
    lkb_report::check(mask_copy_entries(entries, detail_bit) == mask_copy_entries(
                      earlier, detail_bit) + 1, $sformatf(
                      "%s: %0d new ARR_CTL entries with DETAIL bit %0d, one expected", what,
                      mask_copy_entries(entries, detail_bit) - mask_copy_entries(earlier, detail_bit),
                      detail_bit));
    lkb_report::check(count_action(entries, `LKB_ACT_RETRY) > count_action(earlier, `LKB_ACT_RETRY),
                      {what, ": no RETRY entry"});
    lkb_report::check(count_action(entries, `LKB_ACT_RETIRE) == 0 && count_action(
                      entries, `LKB_ACT_ABORT) == 0, {what, ": retire or abort entry"});
    if (faulted.status != `LKB_STAT_OK) show_log(what);
    expect_regs_after(what, 0, 0);
  endtask

  // Row of e in a window decoder

  // The row of e is read at the start of RSA_CRT and first used at the top
  // window of the verification. A flip of it must be repaired by the rollback
  // that its SEQ alarm (window reason, 3) starts, so the job ends with the
  // model's result.
  task erow_case(lkb_job faulted, lkb_fault_target first, int at_issue, int delay, string what);
    bit [63:0] entries[$];
    bit [7:0] allowed[$];
    int aborts;
    if (!found(at_issue, what)) return;
    abort_count(aborts);
    arm_flip(first, at_issue, delay);
    run_faulted(faulted, allowed, what);
    expect_fired(what);
    disarm();
    expect_recovery(what, faulted, aborts);
    read_job_log(faulted, entries);
    lkb_report::check(seq_reason_logged(entries, 4'd3), {
                      what, ": no SEQ entry with the window reason"});
  endtask

  // Bit 16 is the digit of the top window of e = 65537. The flips land in the
  // exponentiation, in the table of the verification and in the second
  // squaring of its top window, in either decoder.
  task test_seq_erow();
    lkb_key signer = key("0256_a");
    int output_write;
    int points[3];
    string where[3] = '{"the exponentiation", "the table of the verification",
                        "the top window of the verification"};
    env.start();
    env.probe_percent = 20;
    env.load_key(signer, 1);
    run_clean(crt_job(signer, 1, 0, signer.m));
    lkb_report::check(signer.e == "10001", {"row of e: e is 0x", signer.e, ", not 65537"});
    output_write = first_output_write();
    if (!found(output_write, "the write of the output region")) return;
    points[0] = nth_ctx_mm_after(last_table_write() + 1, `LKB_CTX_Q, 4);
    points[1] = nth_ctx_mm_after(output_write, `LKB_CTX_N, 4);
    points[2] = nth_ctx_mm_after(output_write, `LKB_CTX_N, 16);
    for (int copy = 0; copy < 2; copy++) begin
      for (int k = 0; k < 3; k++) begin
        erow_case(crt_job(signer, 1, 1 + (k + copy) % 3, rand_below(signer.n)),
                  target(FI_SEQ_EA, 2 + 3 * copy, 16), points[k], 3, $sformatf(
                  "row of e in decoder %s, bit 16, in %s (issue %0d)",
                  copy != 0 ? "b" : "a",
                  where[k],
                  points[k]
                  ));
      end
    end
  endtask

  task run(string name);
    case (name)
      "transient_precompute": test_transient("precompute");
      "transient_exponent": test_transient("exponent");
      "transient_verify": test_transient("verify");
      "transient_fix": test_transient("fix");
      "transient_fadd": test_transient("fadd");
      "transient_retry": test_transient("retry");
      "retire": test_retire(0);
      "retire_second": test_retire(1);
      "fixbus": test_fixbus();
      "abort_lock": test_abort_lock();
      "abort_release": test_abort_release();
      "r1_iter": test_r1_iter();
      "r2_exponent": test_r2(0);
      "r2_length": test_r2(1);
      "r3_sweep": test_r3();
      "r4_fadd": test_r4();
      "r5_tag": test_r5();
      "selects": test_selects();
      "selects_crt": test_selects_crt();
      "reset_sweep": test_reset_sweep();
      "reset_sweep_short": test_reset_sweep(1);
      "fixbus_perm": test_fixbus_perm();
      "fixpass_pe": test_fixpass_pe();
      "fixin_pe": test_fixin_pe();
      "len_flip": test_len_flip();
      "tagvalid_flip": test_tagvalid_flip();
      "wrpath_flip": test_wrpath_flip();
      "vec_faults": test_vec_faults();
      "fadd_ctl": test_fadd_ctl();
      "fadd_hold": test_fadd_hold();
      "mm_lenb": test_mm_lenb();
      "seq_frame": test_seq_frame();
      "seq_job": test_seq_job();
      "seq_issue": test_seq_issue();
      "seq_state": test_seq_state();
      "seq_erow": test_seq_erow();
      "mask_copy": test_mask_copy();
      "pe_qf_flip": test_pe_local("qf");
      "pe_link0_flip": test_pe_local("link0");
      "pe_valid_flip": test_pe_local("valid");
      "pe_emit_words_flip": test_pe_local("emit_words");
      "pe_words_flip": test_pe_local("words");
      default: super.run(name);
    endcase
  endtask
endclass

// Retry of one chain of an RSA_CRT pair while the other chain goes on

class lkb_chain_fault_tests extends lkb_fault_tests;

  function new(lkb_env env, string cases_dir);
    super.new(env, cases_dir);
  endfunction

  // A link flip in PE 1 at a series of delays after the issue of each operation of one pair of
  // the exponentiation. A run shows a retry of one chain when the faulted trace has exactly one
  // issue more than the clean one, that issue repeats an operation of the pair, and the other
  // chain commits between the flip and the repeat.
  task test_chain_retry();
    chain_retry_with(key("0256_a"), target(FI_PE_LINK, 1, 7), "chain retry");
  endtask

  // The same for the other sources that tie their alarm to one chain: the feed, the fix bus, the
  // array's result word, the tag check of a stream, an ECC double error in a read of MD, and the ring buffer, which the
  // reduced build uses only past 5 words of a prime
  task test_chain_sources();
    chain_retry_with(key("0256_a"), target(FI_FEED_B, 0, 9), "feed");
    chain_retry_with(key("0256_a"), target(FI_FIX_WORD, 0, 3), "fix bus");
    chain_retry_with(key("0256_a"), target(FI_RES_WORD, 0, 17), "result word");
    chain_retry_with(key("0256_a"), target(FI_STREAM_ROW, 0, 2), "tag check");
    chain_retry_with(key("0256_a"), target(FI_MD_READ, 0, 5), "ECC");
    chain_retry_with(key("0512_a"), target(FI_RING_WORD, 0, 12), "ring buffer");
  endtask

  task chain_retry_with(lkb_key signer, lkb_fault_target flip, string label);
    bit [`LKB_OP_W-1:0] clean_trace[$];
    longint unsigned clean_issue[$];
    longint unsigned clean_commit[$];
    longint unsigned clean_span;
    int pair_second = -1;
    int shown[2] = '{0, 0};
    int runs = 0;

    env.start();
    env.probe_percent = 20;
    env.load_key(signer, 1);
    // The I/O slot is part of the descriptors, so every job here uses the same one
    run_clean(crt_job(signer, 1, 1, signer.m));
    clean_trace = lkb_fault_ctl::trace;
    clean_issue = lkb_fault_ctl::issue_cycle;
    clean_commit = lkb_fault_ctl::commit_cycle;
    clean_chains = lkb_fault_ctl::commit_chain;
    clean_span = clean_commit[$] - clean_issue[0];

    // A pair of the exponentiation: an MM of chain 1 issued while the MM of chain 0 runs
    for (int i = nth_mm_after(last_table_write() + 1, 20); i > 0 && i < ops.size(); i++) begin
      if (ops[i].is_mm() && ops[i].chain && ops[i-1].is_mm() && !ops[i-1].chain &&
          commit_of(i - 1) >= 0 && clean_issue[i] < clean_commit[commit_of(i - 1)]) begin
        pair_second = i;
        break;
      end
    end
    if (!found(pair_second, "a pair of the exponentiation")) return;

    for (int role = 0; role < 2; role++) begin
      int at = pair_second - 1 + role;
      longint unsigned op_cycles = clean_commit[commit_of(at)] - clean_issue[at];
      for (int delay = 4; delay < int'(op_cycles) && shown[role] == 0; delay += 6) begin
        lkb_job faulted = crt_job(signer, 1, 1, signer.m);
        bit [63:0] entries[$];
        bit [7:0] allowed[$];
        bit [`LKB_OP_W-1:0] trace[$];
        int split = 0;
        int again = -1;
        int chain;
        bit shifted = 1;
        bit other_commit = 0;
        bit other_held = 0;
        int other_last = -1;
        longint unsigned span;
        string what = $sformatf("%s, flip %0d cycles after issue %0d", label, delay, at);

        arm_flip(flip, at, delay);
        run_faulted(faulted, allowed, what);
        expect_fired(what);
        disarm();
        runs++;
        read_log(entries);
        lkb_report::check(faulted.status == `LKB_STAT_OK && count_action(
                          entries, `LKB_ACT_RETIRE) == 0 && count_action(
                          entries, `LKB_ACT_ABORT) == 0, {what, ": not recovered by a retry"});

        // The one extra issue, and whether the rest of the trace is the clean one shifted by it
        trace = lkb_fault_ctl::trace;

        while (split < clean_trace.size() && split < trace.size() &&
               clean_trace[split] == trace[split])
          split++;
        if (trace.size() != clean_trace.size() + 1 || split < 2) begin
          $display("%s: %0d issues against %0d clean", what, trace.size(), clean_trace.size());
          continue;
        end
        for (int i = split; i < clean_trace.size(); i++)
          if (trace[i+1] != clean_trace[i]) shifted = 0;
        for (int i = split - 3; i < split; i++) if (i >= 0 && trace[i] == trace[split]) again = i;
        if (!shifted || again < 0) begin
          $display("%s: the extra issue %0d is %s", what, split,
                   again < 0 ? string'("not a repeat") :
                   string'("followed by a trace that is not the clean one"));
          continue;
        end

        // The other chain commits after the flip and before the repeat, or its operation stays in
        // flight from before the flip until the repeat and is not issued again. A flush of both
        // would have issued it again, so either way only the faulted chain was retried.
        chain = trace[split][`LKB_OP_CHAIN];
        foreach (lkb_fault_ctl::commit_cycle[c])
          if (lkb_fault_ctl::commit_chain[c] != chain[0] &&
              lkb_fault_ctl::commit_cycle[c] > lkb_fault_ctl::fired_cycle &&
              lkb_fault_ctl::commit_cycle[c] < lkb_fault_ctl::issue_cycle[split])
            other_commit = 1;
        for (int i = split - 1; i >= 0 && other_last < 0; i--)
          if (trace[i][`LKB_OP_CHAIN] != chain[0]) other_last = i;
        if (!other_commit && other_last >= 0 &&
            lkb_fault_ctl::issue_cycle[other_last] < lkb_fault_ctl::fired_cycle) begin
          other_held = 1;
          foreach (lkb_fault_ctl::commit_cycle[c])
            if (lkb_fault_ctl::commit_chain[c] != chain[0] &&
                lkb_fault_ctl::commit_cycle[c] > lkb_fault_ctl::issue_cycle[other_last] &&
                lkb_fault_ctl::commit_cycle[c] < lkb_fault_ctl::issue_cycle[split])
              other_held = 0;
        end
        $display("%s: issue %0d repeats issue %0d of chain %0d, the other chain %s", what, split,
                 again, chain, other_commit ? string'("committed in between") :
                 other_held ? string'("stayed in flight") :
                 string'("did not commit in between"));
        if (!other_commit && !other_held) continue;

        // What the retry added to the job, against one multiplication plus 100 cycles
        span = lkb_fault_ctl::commit_cycle[$] - lkb_fault_ctl::issue_cycle[0];
        $display(
            "measured %s: chain %0d retried alone (%s of the pair) while chain %0d ran on, job %0d cycles against %0d clean, %0d more, one MM %0d",
            label, chain, role ? string'("second") : string'("first"), !chain, span, clean_span,
            span - clean_span,
            op_cycles);
        lkb_report::check(span - clean_span <= op_cycles + 100, $sformatf(
                          "%s: the retry cost %0d cycles, over one MM plus 100 (%0d)", what,
                          span - clean_span, op_cycles + 100));
        lkb_report::check(count_action(entries, `LKB_ACT_RETRY) >= 1, {
                          what, ": no RETRY entry in the error log"});
        expect_regs_after(what, 0, 0);
        shown[role] = 1;
      end
      lkb_report::check(shown[role] != 0, $sformatf(
                        "%s: no flip in the %s operation of the pair gave a retry of one chain",
                        label, role ? string'("second") : string'("first")));
    end
    $display("%s: %0d faulted jobs", label, runs);
  endtask

  // Index in the clean commit record of the commit of the operation issued at index at. The
  // operations of one chain commit in their issue order.
  bit clean_chains[$];

  function int commit_of(int at);
    int count = 0;
    for (int i = 0; i < at; i++) if (ops[i].chain == ops[at].chain) count++;
    foreach (clean_chains[c]) begin
      if (clean_chains[c] != ops[at].chain) continue;
      if (count == 0) return c;
      count--;
    end
    return -1;
  endfunction

  task run(string name);
    case (name)
      "chain_retry": test_chain_retry();
      "chain_sources": test_chain_sources();
      default: super.run(name);
    endcase
  endtask
endclass

// Checker tests: each fault is seen by exactly one check, which must raise the first alarm

class lkb_csa_ctl;
  static bit armed;
  static bit fired;
  static int tree;
  static int layer;
  static int skip;
  static longint unsigned fired_cycle;
endclass

class lkb_checker_fault_tests extends lkb_chain_fault_tests;

  function new(lkb_env env, string cases_dir);
    super.new(env, cases_dir);
  endfunction

  // A flipped sum bit of one full-adder group in every checked layer of the three trees of
  // PE 1. The next layer takes its parity from the flipped outputs, so only the parity of the
  // layer itself can name the fault. The job must be retried and end correctly, and the oldest
  // entry of the error log must be a carry-save alarm of PE 1.
  task test_csa_layers();
    lkb_key modulus = modulus_key(128, 64);
    int layers[3] = '{9, 3, 3};
    string trees[3] = '{"product", "accumulate", "high-part"};
    for (int tree = 0; tree < 3; tree++) begin
      for (int layer = 0; layer < layers[tree]; layer++) begin
        string what = $sformatf("%s tree layer %0d of PE 1", trees[tree], layer);
        bit [63:0] entries[$];
        bit [7:0] allowed[$];
        bit [63:0] oldest;
        env.start();
        env.probe_percent = 20;
        env.load_key(modulus, 0);
        lkb_csa_ctl::fired = 0;
        lkb_csa_ctl::tree = tree;
        lkb_csa_ctl::layer = layer;
        lkb_csa_ctl::skip = 40 + 7 * layer;
        // The soundness mirrors of the trees hold only on fault-free sums, so the checkers are off
        // for the faulted job
        $assertoff(0, lkb_tb_top.dut);
        lkb_csa_ctl::armed = 1;
        run_faulted(exp_job(modulus, layer % 3), allowed, what);
        lkb_csa_ctl::armed = 0;
        $asserton(0, lkb_tb_top.dut);
        lkb_report::check(lkb_csa_ctl::fired, {what, ": the fault was never injected"});
        if (!lkb_csa_ctl::fired) continue;
        $display("%s: flipped at cycle %0d", what, lkb_csa_ctl::fired_cycle);
        read_log(entries);
        lkb_report::check(entries.size() != 0, {what, ": no error log entry"});
        if (entries.size() == 0) continue;
        oldest = entries[entries.size()-1];
        lkb_report::check(
            oldest[`LKB_ELOG_SRC] == `LKB_ASRC_PE_CSA && oldest[`LKB_ELOG_PE] == 1, $sformatf(
            "%s: first alarm from source %0d PE %0d, expected source %0d PE 1",
            what,
            oldest[`LKB_ELOG_SRC],
            oldest[`LKB_ELOG_PE],
            `LKB_ASRC_PE_CSA
            ));
        lkb_report::check(count_action(entries, `LKB_ACT_RETRY) >= 1, {
                          what, ": no RETRY entry in the error log"});
        expect_regs_after(what, 0, 0);
      end
    end
  endtask

  // Like finish, with a limit on the polls of CQ_HEAD0, so that a job that never completes fails
  // the test without waiting for the watchdog
  task finish_within(lkb_job job, bit [7:0] allowed[$], string what, int poll_limit,
                     output bit done);
    bit [31:0] head0;
    bit [31:0] head1;
    env.wait_completion(head0, head1, poll_limit);
    done = head0[31];
    if (!done) begin
      $display("%s: no completion after %0d polls", what, poll_limit);
      return;
    end
    env.write_reg(`LKB_REG_CQ_POP, 32'd1);
    if (head0[23:16] != job.exp_status) begin
      foreach (allowed[i]) if (allowed[i] == head0[23:16]) job.exp_status = head0[23:16];
    end
    env.board.shape_cycles.delete();
    env.board.completed(head0, head1);
    env.board.shape_cycles.delete();
    $display("%s: completed with status 0x%02x after %0d cycles", what, head0[23:16], head1);
    env.read_output(int'(job.io_slot), lkb_env::output_words(job.nbits), what);
  endtask

  // A checkpoint of the sequencer that has lost its parity by the time of a rollback cannot be
  // restored. A carry-save flip in PE 1 raises the alarm, and once lkb_fmgr flushes for it, the
  // oldest checkpoint loses its parity (pe 0) or a bit (pe 1). The rollback must raise
  // SEQ with the checkpoint reason (6) instead of resuming, and the job must end in FAULT.
  task test_seq_ckpt();
    lkb_key modulus = modulus_key(128, 64);
    for (int which = 0; which < 2; which++) begin
      string what = which == 0 ? "checkpoint parity flipped" : "checkpoint bit flipped";
      lkb_job faulted;
      bit [63:0] entries[$];
      bit [7:0] allowed[$] = '{`LKB_STAT_FAULT};
      bit done;
      env.start();
      env.probe_percent = 20;
      env.load_key(modulus, 0);
      arm_flip(target(FI_SEQ_CKPT, which, 50), -1, 0);
      lkb_csa_ctl::fired = 0;
      lkb_csa_ctl::tree = 0;
      lkb_csa_ctl::layer = 2;
      lkb_csa_ctl::skip = 60;
      $assertoff(0, lkb_tb_top.dut);
      lkb_csa_ctl::armed = 1;
      faulted = exp_job(modulus, which);
      prepare(faulted);
      env.submit_ok(faulted);
      finish_within(faulted, allowed, what, 20000, done);
      lkb_csa_ctl::armed = 0;
      $asserton(0, lkb_tb_top.dut);
      if (!done) return;
      lkb_report::check(lkb_csa_ctl::fired, {what, ": the carry-save flip was never injected"});
      expect_fired(what);
      disarm();
      lkb_report::check(faulted.status == `LKB_STAT_FAULT, $sformatf(
                        "%s: job ended with status 0x%02x, FAULT expected", what, faulted.status));
      read_log(entries);
      lkb_report::check(seq_reason_logged(entries, 4'd6), {
                        what, ": no SEQ entry with the checkpoint reason"});
      if (faulted.status != `LKB_STAT_FAULT || !seq_reason_logged(entries, 4'd6)) show_log(what);
      expect_regs_after(what, 1, 0);
      env.run_one(exp_job(modulus, 2));
    end
  endtask

  // Three PEs retired one after another in the reduced build, which leaves one PE, the most that
  // the fault manager retires there. Each is a stuck operand bit, and every job must still end OK.
  task test_retire_third();
    lkb_key modulus = modulus_key(128, 64);
    lkb_fault_kind kinds[3] = '{FI_PE_A, FI_PE_B, FI_PE_A};
    int pes[3] = '{1, 2, 3};
    int bits[3] = '{3, 17, 5};
    bit [31:0] mask = 0;
    env.start();
    env.probe_percent = 20;
    env.load_key(modulus, 0);
    for (int step = 0; step < 3; step++) begin
      string what = $sformatf("operand bit stuck in PE %0d", pes[step]);
      bit [63:0] entries[$];
      bit [7:0] allowed[$];
      bit retired = 0;
      arm_stuck(target(kinds[step], pes[step], bits[step]), step != 1, -1, 0);
      run_faulted(exp_job(modulus, step), allowed, what);
      expect_fired(what);
      disarm();
      read_log(entries);
      foreach (entries[i])
        if (entries[i][`LKB_ELOG_ACT] == `LKB_ACT_RETIRE && entries[i][`LKB_ELOG_PE] == pes[step])
          retired = 1;
      lkb_report::check(retired, {what, ": no RETIRE entry naming the PE"});
      if (!retired) show_log(what);
      mask |= 32'h1 << pes[step];
      expect_regs_after(what, 0, mask);
    end
    env.run_one(exp_job(modulus, 3));
    env.run_one(job(`LKB_JOB_MONTMUL, modulus, 0, 0));
    env.expect_reg(`LKB_REG_RETIRED, 32'hFFFF_FFFF, mask, "RETIRED after the jobs on one PE");
  endtask

  // The scheduler of chain 0 flipped from its run state during an exponentiation multiplication,
  // by bit 0 to the unused state code 3 and by bit 1 to idle. Neither may go unseen: an alarm is
  // logged, and the job ends OK after a retry or in FAULT, never with a wrong result.
  task test_sched_state();
    lkb_key modulus = modulus_key(128, 64);
    int at_issue;
    env.start();
    env.probe_percent = 20;
    env.load_key(modulus, 0);
    run_clean(exp_job(modulus, 0));
    at_issue = nth_mm_after(last_table_write() + 1, 5);
    if (!found(at_issue, "exponentiation multiplication")) return;
    for (int flip = 0; flip < 2; flip++) begin
      string what = flip == 0 ? "scheduler state to code 3" : "scheduler state to idle";
      lkb_job faulted;
      bit [63:0] entries[$];
      bit [7:0] allowed[$] = '{`LKB_STAT_FAULT};
      bit done;
      bit alarmed = 0;
      arm_flip(target(FI_SCHED_STATE, 0, flip), at_issue, 6);
      faulted = exp_job(modulus, 1 + flip);
      // The bound checker of the scheduler asserts a legal state, so the checkers are off for the
      // faulted job
      $assertoff(0, lkb_tb_top.dut);
      prepare(faulted);
      env.submit_ok(faulted);
      finish_within(faulted, allowed, what, 20000, done);
      $asserton(0, lkb_tb_top.dut);
      if (!done) return;
      expect_fired(what);
      disarm();
      read_log(entries);
      foreach (entries[i]) if (entries[i][`LKB_ELOG_SRC] == `LKB_ASRC_ARR_CTL) alarmed = 1;
      lkb_report::check(alarmed, {what, ": the flip raised no ARR_CTL alarm"});
      show_log(what);
    end
    env.run_one(exp_job(modulus, 3));
  endtask

  task run(string name);
    case (name)
      "csa_layers": test_csa_layers();
      "sched_state": test_sched_state();
      "seq_ckpt": test_seq_ckpt();
      "retire_third": test_retire_third();
      default: super.run(name);
    endcase
  endtask
endclass
