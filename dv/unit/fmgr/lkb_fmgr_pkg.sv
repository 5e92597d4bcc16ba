// lkb_fmgr unit test: policy model, environment and tests

`include "lkb_defs.vh"

package lkb_fmgr_pkg;

  typedef enum int {
    BUS_ARR   = 0,
    BUS_FADD  = 1,
    BUS_RESID = 2,
    BUS_SEQ   = 3,
    BUS_MEM   = 4
  } bus_e;

  typedef struct packed {
    logic [3:0]  src;
    logic        chain;
    logic [4:0]  pe;
    logic [7:0]  word;
    logic [7:0]  iter;
    logic [15:0] detail;
  } alarm_t;

  typedef struct {
    bus_e   bus;
    alarm_t al;
  } bus_alarm_t;

  typedef enum int {
    EV_COMMIT,
    EV_RETRY,
    EV_ABORT,
    EV_FLUSH,
    EV_SWEEP,
    EV_STOP,
    EV_CANCEL,
    EV_AGAIN
  } ev_kind_e;

  typedef struct {
    ev_kind_e kind;
    bit       chain;
    int       cycle;
  } ev_t;

  localparam int LogDepth = 16;
  localparam int MaxFailures = 3;
  localparam int FlushLimit = 40;
  localparam int StallLimit = 8191;

  function automatic alarm_t mk(bit [3:0] src, bit chain, bit [4:0] pe = 0, bit [7:0] word = 0,
                                bit [7:0] iter = 0, bit [15:0] detail = 0);
    alarm_t a;
    a.src = src;
    a.chain = chain;
    a.pe = pe;
    a.word = word;
    a.iter = iter;
    a.detail = detail;
    return a;
  endfunction

  function automatic string ev_name(ev_kind_e k);
    case (k)
      EV_COMMIT: return "COMMIT";
      EV_RETRY:  return "RETRY";
      EV_ABORT:  return "ABORT";
      EV_FLUSH:  return "FLUSH";
      EV_SWEEP:  return "SWEEP";
      EV_STOP:   return "STOP";
      EV_AGAIN:  return "AGAIN";
      default:   return "CANCEL";
    endcase
  endfunction

  // Policy model, one call per transaction
  class fmgr_model;
    int num_pe;
    int retire_limit;
    int fails[2];
    bit orig_valid[2];
    alarm_t orig[2];

    // Alarms of the next event that only go to the log (the array's record of the other
    // chain), by their index in the event
    bit log_only[$];
    bit [31:0] retired;
    int retired_n;
    int abort_count;
    bit locked;
    int thresh;
    bit job_active;
    bit inflight[2];
    bit [15:0] tag;
    bit [63:0] log[$];
    ev_t exp[$];
    int retirements;
    int locks;

    function new(int pe_count);
      num_pe = pe_count;
      retire_limit = (num_pe - 1 < 4) ? num_pe - 1 : 4;
      thresh = int'(`LKB_ABORT_THRESH_RESET);
      reset();
    endfunction

    // The environment drives a tag of zero from reset until the next job starts
    function void reset();
      tag = 0;
      retired = 0;
      retired_n = 0;
      abort_count = 0;
      locked = 0;
      job_active = 0;
      log.delete();
      exp.delete();
      clear_job();
    endfunction

    function void clear_job();
      fails = '{0, 0};
      orig_valid = '{0, 0};
      inflight = '{0, 0};
    endfunction

    static function bit is_pe(bit [3:0] src);
      return src >= `LKB_ASRC_PE_CSA && src <= `LKB_ASRC_PE_PASS;
    endfunction

    function void expect_ev(ev_kind_e kind, bit chain = 0);
      ev_t e;
      e.kind  = kind;
      e.chain = chain;
      e.cycle = 0;
      exp.push_back(e);
    endfunction

    function void add_log(alarm_t a, bit [2:0] action);
      log.push_front({tag, a.detail, 3'b000, a.iter, a.word, a.pe, a.chain, action, a.src});
      if (log.size() > LogDepth) void'(log.pop_back());
    endfunction

    function void add_mark(bit [2:0] action);
      log.push_front({tag, 41'd0, action, `LKB_ASRC_NONE});
      if (log.size() > LogDepth) void'(log.pop_back());
    endfunction

    function void job_start(bit [15:0] new_tag);
      tag = new_tag;
      clear_job();
      job_active = 1;
    endfunction

    function void job_end();
      clear_job();
      job_active = 0;
    endfunction

    function void issue(bit chain);
      if (!locked) inflight[chain] = 1;
    endfunction

    function void end_ok(bit chain);
      if (locked || !inflight[chain]) return;
      expect_ev(EV_COMMIT, chain);
      inflight[chain] = 0;
      fails[chain] = 0;
      orig_valid[chain] = 0;
    endfunction

    function void zeroize();
      expect_ev(EV_FLUSH);
      expect_ev(EV_SWEEP);
      expect_ev(EV_STOP);
      expect_ev(EV_CANCEL);
      add_mark(`LKB_ACT_FLUSH);
      clear_job();
      job_active = 0;
    endfunction

    // Retry of one chain alone: its alarms are logged as RETRY and count as its failure
    function void chain_retry(alarm_t al[$], bit chain);
      foreach (al[i]) add_log(al[i], `LKB_ACT_RETRY);
      if (fails[chain] == 0) begin
        orig_valid[chain] = is_pe(al[0].src);
        orig[chain] = al[0];
      end
      fails[chain]++;
      expect_ev(EV_AGAIN, chain);
    endfunction

    // One failure event: every alarm from the first one until the decision, in log order.
    // With voided set, a zeroize ends the event before its decision. With timed_out set, the
    // datapath did not go idle within the flush limit.
    function void alarms(alarm_t al[$], bit voided = 0, bit timed_out = 0);
      bit fail[2];
      int first[2];
      bit verify;
      bit give_up;
      bit need[2];
      bit [31:0] to_retire;
      int new_retired;
      bit [2:0] action;

      if (locked || al.size() == 0) begin
        log_only.delete();
        return;
      end
      expect_ev(EV_FLUSH);
      if (!job_active || voided) begin
        foreach (al[i]) add_log(al[i], `LKB_ACT_FLUSH);
        inflight = '{0, 0};
        log_only.delete();
        return;
      end

      fail   = '{0, 0};
      first  = '{-1, -1};
      verify = 0;
      foreach (al[i]) begin
        if (i < log_only.size() && log_only[i]) continue;
        fail[al[i].chain] = 1;
        if (first[al[i].chain] < 0) first[al[i].chain] = i;
        if (al[i].src == `LKB_ASRC_VERIFY) verify = 1;
      end
      log_only.delete();

      // Third failure, VERIFY, or a retirement that cannot be made
      give_up = verify || timed_out;
      need = '{0, 0};
      to_retire = 0;
      for (int c = 0; c < 2; c++) begin
        if (!fail[c]) continue;
        if (fails[c] + 1 >= MaxFailures) give_up = 1;
        else if (fails[c] == 1 && orig_valid[c] && is_pe(
                al[first[c]].src
            ) && al[first[c]].pe == orig[c].pe)
          need[c] = 1;
      end
      for (int c = 0; c < 2; c++) begin
        if (!need[c]) continue;
        if (int'(al[first[c]].pe) >= num_pe || retired[al[first[c]].pe]) give_up = 1;
        else to_retire[al[first[c]].pe] = 1;
      end
      new_retired = retired_n + $countones(to_retire);
      if ((need[0] || need[1]) && new_retired > retire_limit) give_up = 1;

      if (give_up) begin
        foreach (al[i]) add_log(al[i], `LKB_ACT_ABORT);
        expect_ev(EV_ABORT, fail[0] ? 1'b0 : fail[1]);
        abort_count = (abort_count < 255) ? abort_count + 1 : 255;
        clear_job();
        job_active = 0;
        if (abort_count >= thresh) begin
          locked = 1;
          locks++;
          expect_ev(EV_SWEEP);
          expect_ev(EV_STOP);
          expect_ev(EV_CANCEL);
          add_mark(`LKB_ACT_LOCK);
        end
        return;
      end

      retired |= to_retire;
      retired_n = new_retired;
      retirements += $countones(to_retire);
      foreach (al[i]) begin
        if (al[i].src == `LKB_ASRC_SEQ) action = `LKB_ACT_ROLLBACK;
        else if (need[al[i].chain] && is_pe(al[i].src) && al[i].pe == al[first[al[i].chain]].pe)
          action = `LKB_ACT_RETIRE;
        else action = `LKB_ACT_RETRY;
        add_log(al[i], action);
      end
      for (int c = 0; c < 2; c++) begin
        if (!fail[c]) continue;
        if (fails[c] == 0) begin
          orig_valid[c] = is_pe(al[first[c]].src);
          orig[c] = al[first[c]];
        end
        fails[c]++;
      end
      for (int c = 0; c < 2; c++) if (inflight[c] || fail[c]) expect_ev(EV_RETRY, c[0]);
      inflight = '{0, 0};
    endfunction
  endclass

  // Drives the inputs, stands in for lkb_seq and the datapath, records the outputs
  class fmgr_env #(
      int NUM_PE = 32
  );
    virtual lkb_fmgr_if #(NUM_PE) vif;
    fmgr_model model;
    ev_t seen[$];
    alarm_t pending[$];
    bit pending_log_only[$];
    int cycle;
    int min_drain;
    int max_drain;
    int drain[3];
    bit busy[2];
    int idle_cycle;
    int sweep_left;
    int passed;
    int failed;
    int max_cycles;
    int counts[ev_kind_e];

    function new(virtual lkb_fmgr_if #(NUM_PE) bus);
      vif = bus;
      vif.rst_n = 0;
      vif.flush_check_off = 0;
      vif.progress_check_off = 0;
      model = new(NUM_PE);
      min_drain = 0;
      max_drain = 20;
      max_cycles = 400000;
    endfunction

    function void check(bit ok, string what);
      if (ok) passed++;
      else begin
        failed++;
        $display("FAIL [cycle %0d] %s", cycle, what);
      end
    endfunction

    task automatic start();
      fork
        forever begin
          @(posedge vif.clk);
          cycle++;
          if (cycle > max_cycles) begin
            $display("FAIL cycle watchdog at %0d cycles", cycle);
            $display("%0d passed, %0d failed", passed, failed + 1);
            $fatal(1);
          end
        end
        forever begin
          @(negedge vif.clk);
          sample ();
        end
      join_none
    endtask

    // Output pulses, and the datapath and sweep as seen by lkb_fmgr
    function void sample ();
      bit was_idle;
      bit now_idle;
      was_idle = vif.arr_idle && vif.fadd_idle && vif.resid_idle;
      if (vif.rst_n === 1'b1) begin
        if (vif.op_commit) record(EV_COMMIT, vif.commit_chain);
        if (vif.op_retry) record(vif.retry_one ? EV_AGAIN : EV_RETRY, vif.commit_chain);
        if (vif.op_abort) record(EV_ABORT, vif.commit_chain);
        if (vif.dp_flush) record(EV_FLUSH, 0);
        if (vif.sweep_req) record(EV_SWEEP, 0);
        if (vif.seq_stop) record(EV_STOP, 0);
        if (vif.cancel) record(EV_CANCEL, 0);
      end
      if (vif.rst_n === 1'b1 && vif.dp_flush) begin
        busy = '{0, 0};
        foreach (drain[i]) drain[i] = $urandom_range(max_drain, min_drain);
      end else begin
        foreach (drain[i]) if (drain[i] > 0) drain[i]--;
      end
      vif.arr_idle = drain[0] == 0 && !busy[0] && !busy[1];
      vif.fadd_idle = drain[1] == 0 && !busy[0] && !busy[1];
      vif.resid_idle = drain[2] == 0 && !busy[0] && !busy[1];
      now_idle = vif.arr_idle && vif.fadd_idle && vif.resid_idle;
      if (now_idle && !was_idle) idle_cycle = cycle;

      if (vif.rst_n === 1'b1 && vif.sweep_req) sweep_left = 20;
      else if (sweep_left > 0) sweep_left--;
      vif.sweep_busy = sweep_left > 0;
    endfunction

    function void record(ev_kind_e kind, bit chain);
      ev_t e;
      e.kind  = kind;
      e.chain = chain;
      e.cycle = cycle;
      seen.push_back(e);
      counts[kind]++;
    endfunction

    task automatic tick(int n = 1);
      repeat (n) @(negedge vif.clk);
    endtask

    task automatic clear_inputs();
      vif.alarm_valid = 0;
      vif.alarm_one   = 0;
      foreach (vif.alarm[i]) vif.alarm[i] = 0;
      vif.alarm2_valid = 0;
      vif.alarm2       = 0;
      vif.op_issue     = 0;
      vif.op_desc      = 0;
      vif.op_end       = 0;
      vif.op_end_chain = 0;
      vif.op_end_ok    = 0;
      vif.job_start    = 0;
      vif.job_end      = 0;
      vif.zeroize_cmd  = 0;
    endtask

    task automatic reset(int cycles = 3);
      tick();
      vif.rst_n = 0;
      clear_inputs();
      vif.job_tag = 0;
      vif.elog_sel = 0;
      vif.abort_thresh = `LKB_ABORT_THRESH_RESET;
      busy = '{0, 0};
      drain = '{0, 0, 0};
      sweep_left = 0;
      tick(cycles);
      vif.rst_n = 1;
      model.reset();
      model.thresh = int'(`LKB_ABORT_THRESH_RESET);
      seen.delete();
      pending.delete();
      pending_log_only.delete();
    endtask

    task automatic set_thresh(int value);
      vif.abort_thresh = value[7:0];
      model.thresh = value;
    endtask

    task automatic job_start(bit [15:0] tag);
      vif.job_tag   = tag;
      vif.job_start = 1;
      tick();
      vif.job_start = 0;
      model.job_start(tag);
    endtask

    task automatic job_end();
      vif.job_end = 1;
      tick();
      vif.job_end = 0;
      model.job_end();
    endtask

    task automatic issue(bit chain);
      bit [`LKB_OP_W-1:0] desc;
      desc = `LKB_OP_W'({$urandom, $urandom, $urandom, $urandom});
      desc[`LKB_OP_CHAIN] = chain;
      vif.op_issue = 1;
      vif.op_desc = desc;
      busy[chain] = 1;
      tick();
      vif.op_issue = 0;
      model.issue(chain);
    endtask

    // A flushed operation's end is not shown to the model
    task automatic end_op(bit chain, bit flushed = 0);
      vif.op_end = 1;
      vif.op_end_chain = chain;
      vif.op_end_ok = 1;
      busy[chain] = 0;
      tick();
      vif.op_end = 0;
      if (!flushed) model.end_ok(chain);
    endtask

    // Failed end check, with or without the residue alarm in the same cycle
    task automatic end_fail(bit chain, bit with_alarm = 1);
      alarm_t a;
      a = with_alarm ? mk(`LKB_ASRC_RES_MUL, chain, 0, 0, 0, 16'h0A00 | 16'(chain)) :
          mk(`LKB_ASRC_RES_MUL, chain);
      vif.op_end = 1;
      vif.op_end_chain = chain;
      vif.op_end_ok = 0;
      if (with_alarm) begin
        vif.alarm_valid[BUS_RESID] = 1;
        vif.alarm[BUS_RESID] = a;
      end
      busy[chain] = 0;
      tick();
      vif.op_end = 0;
      vif.alarm_valid = 0;
      pending.push_back(a);
    endtask

    // Alarms of one cycle; returns the cycle lkb_fmgr samples them in
    task automatic fire(bus_alarm_t list[$], output int at);
      foreach (list[i]) begin
        vif.alarm_valid[list[i].bus] = 1;
        vif.alarm[list[i].bus] = list[i].al;
      end
      at = cycle;
      for (int b = 0; b < 5; b++) begin
        foreach (list[i]) if (list[i].bus == b) pending.push_back(list[i].al);
      end
      tick();
      vif.alarm_valid = 0;
    endtask

    // PE errors of both chains in one cycle: the array's record and its record of the other
    // chain, which only goes to the log
    task automatic fire_pair(alarm_t first, alarm_t second, output int at);
      vif.alarm_valid[BUS_ARR] = 1;
      vif.alarm[BUS_ARR] = first;
      vif.alarm2_valid = 1;
      vif.alarm2 = second;
      at = cycle;
      while (pending_log_only.size() < pending.size()) pending_log_only.push_back(0);
      pending.push_back(first);
      pending_log_only.push_back(0);
      pending.push_back(second);
      pending_log_only.push_back(1);
      tick();
      vif.alarm_valid  = 0;
      vif.alarm2_valid = 0;
    endtask

    // An alarm that its source ties to the one chain it names
    task automatic fire_one(bus_e bus, alarm_t al);
      vif.alarm_one[bus] = 1;
      fire1(bus, al);
      vif.alarm_one = 0;
    endtask

    task automatic fire1(bus_e bus, alarm_t al);
      bus_alarm_t list[$];
      int at;
      list.push_back('{bus, al});
      fire(list, at);
    endtask

    task automatic zeroize();
      vif.zeroize_cmd = 1;
      tick();
      vif.zeroize_cmd = 0;
    endtask

    // Hands the open event to the model, lets the design settle and compares pulses
    task automatic settle(string what, bit voided = 0, int cycles = 70);
      model.log_only = pending_log_only;
      if (pending.size() != 0) model.alarms(pending, voided);
      pending.delete();
      pending_log_only.delete();
      model.log_only.delete();
      tick(cycles);
      compare_events(what);
    endtask

    function void compare_events(string what);
      string got;
      string want;
      bit same;
      same = seen.size() == model.exp.size();
      foreach (model.exp[i]) begin
        want = {want, " ", ev_name(model.exp[i].kind), $sformatf("%0d", model.exp[i].chain)};
        if (i < seen.size() && (seen[i].kind != model.exp[i].kind ||
            seen[i].chain != model.exp[i].chain))
          same = 0;
      end
      foreach (seen[i]) got = {got, " ", ev_name(seen[i].kind), $sformatf("%0d", seen[i].chain)};
      check(same, $sformatf("%s: pulses [%s ] expected [%s ]", what, got, want));
      seen.delete();
      model.exp.delete();
    endfunction

    task automatic check_state(string what);
      bit [63:0] data;
      bit [31:0] mask;
      mask = 0;
      mask[NUM_PE-1:0] = vif.retired_mask;
      check(mask == model.retired, $sformatf(
            "%s: retired_mask %h expected %h", what, mask, model.retired));
      check(vif.abort_count == model.abort_count[7:0], $sformatf(
            "%s: abort_count %0d expected %0d", what, vif.abort_count, model.abort_count));
      check(vif.locked == model.locked, $sformatf(
            "%s: locked %0d expected %0d", what, vif.locked, model.locked));
      check(int'(vif.elog_count) == model.log.size(), $sformatf(
            "%s: elog_count %0d expected %0d", what, vif.elog_count, model.log.size()));
      for (int i = 0; i < LogDepth; i++) begin
        vif.elog_sel = i[3:0];
        tick();
        data = vif.elog_data;
        if (i < model.log.size())
          check(data == model.log[i], $sformatf(
                "%s: log[%0d] %h expected %h", what, i, data, model.log[i]));
        else check(data == 0, $sformatf("%s: log[%0d] past the count reads %h", what, i, data));
      end
      vif.elog_sel = 0;
    endtask
  endclass

  class fmgr_test #(
      int NUM_PE = 32
  );
    fmgr_env #(NUM_PE) env;
    fmgr_model model;
    int seed;
    int retire_limit;

    function new(virtual lkb_fmgr_if #(NUM_PE) bus, int run_seed);
      env = new(bus);
      model = env.model;
      seed = run_seed;
      retire_limit = model.retire_limit;
    endfunction

    // A PE number that exists in every build, counted down from the top
    function bit [4:0] pe_at(int k);
      return 5'(NUM_PE - 1 - (k % NUM_PE));
    endfunction

    task automatic run();
      void'($urandom(seed));
      env.start();
      test_commit();
      test_transient();
      test_three_failures();
      test_retire();
      test_no_retire();
      test_pair_log();
      test_retire_limit();
      test_verify();
      test_lock();
      test_lock_saturate();
      test_zeroize();
      test_zeroize_at_lock();
      test_log();
      test_seq_alarm();
      test_first_alarm();
      test_alarm_stream();
      test_flush_timeout();
      test_progress_limit();
      test_two_chains();
      test_chain_flush();
      test_chain_sources();
      test_end_fail();
      test_reflush();
      test_reset_mid_job();
      test_random(1000);
      $display("%0d passed, %0d failed", env.passed, env.failed);
      if (env.failed != 0) $fatal(1);
      $finish;
    endtask

    task automatic test_commit();
      env.reset();
      env.job_start(16'h0101);
      env.issue(0);
      env.tick(4);
      env.end_op(0);
      env.issue(1);
      env.tick(2);
      env.end_op(1);
      env.issue(0);
      env.issue(1);
      env.tick(3);
      env.end_op(1);
      env.end_op(0);
      env.settle("commit");
      env.check_state("commit");
      env.job_end();
    endtask

    task automatic test_transient();
      bus_alarm_t list[$];
      int at;
      int flush_at;
      int retry_at;
      env.reset();
      env.min_drain = 6;
      env.max_drain = 30;
      env.job_start(16'h0202);
      env.issue(0);
      env.tick(3);
      list.push_back('{BUS_ARR, mk(`LKB_ASRC_PE_CSA, 0, pe_at(0), 8'd5, 8'd7, 16'h00AB)});
      env.fire(list, at);
      env.tick(2);
      env.end_op(0, 1);
      env.tick(60);
      flush_at = -1;
      retry_at = -1;
      foreach (env.seen[i]) begin
        if (env.seen[i].kind == EV_FLUSH && flush_at < 0) flush_at = env.seen[i].cycle;
        if (env.seen[i].kind == EV_RETRY && retry_at < 0) retry_at = env.seen[i].cycle;
      end
      env.check(flush_at == at + 1, $sformatf("transient: flush at %0d, alarm at %0d", flush_at, at
                ));
      env.check(retry_at > env.idle_cycle && retry_at <= env.idle_cycle + 2, $sformatf(
                "transient: retry at %0d, datapath idle from %0d", retry_at, env.idle_cycle));
      env.settle("transient retry");
      env.issue(0);
      env.tick(5);
      env.end_op(0);
      env.settle("transient commit");
      env.check_state("transient");
      env.min_drain = 0;
      env.max_drain = 20;
    endtask

    task automatic test_three_failures();
      env.reset();
      env.job_start(16'h0303);
      env.issue(0);
      env.tick(2);
      env.fire1(BUS_FADD, mk(`LKB_ASRC_FADD, 0, 0, 8'd3, 0, 16'h0004));
      env.settle("three failures, first");
      env.issue(0);
      env.tick(2);
      env.end_fail(0);
      env.settle("three failures, second");
      env.issue(0);
      env.tick(2);
      env.fire1(BUS_MEM, mk(`LKB_ASRC_ECC, 0, 0, 0, 0, 16'h5123));
      env.settle("three failures, third");
      env.check_state("three failures");
      env.job_end();
    endtask

    task automatic test_retire();
      bit [4:0] pe;
      pe = pe_at(1);
      env.reset();
      env.job_start(16'h0404);
      env.issue(0);
      env.tick(2);
      env.fire1(BUS_ARR, mk(`LKB_ASRC_PE_PASS, 0, pe, 8'd10, 8'd3, 16'h0007));
      env.settle("retire, original");
      env.issue(0);
      env.tick(2);
      env.fire1(BUS_ARR, mk(`LKB_ASRC_PE_REG, 0, pe, 8'd10, 8'd3, 16'h0007));
      env.settle("retire, first retry");
      env.check_state("retire");
      env.issue(0);
      env.tick(2);
      env.end_op(0);
      env.settle("retire, commit");
      env.check_state("retire, commit");

      // The PE alone decides: the same PE at another word in the retry retires it as well,
      // in either chain
      for (int chain = 0; chain < 2; chain++) begin
        env.reset();
        env.job_start(16'h0410 + 16'(chain));
        env.issue(1'(chain));
        env.tick(2);
        env.fire1(BUS_ARR, mk(`LKB_ASRC_PE_PASS, 1'(chain), pe_at(0), 8'd8));
        env.settle("other word, original");
        env.issue(1'(chain));
        env.tick(2);
        env.fire1(BUS_ARR, mk(`LKB_ASRC_PE_CSA, 1'(chain), pe_at(0), 8'd2));
        env.settle("other word, retry");
        env.check_state("other word, retired");
        env.issue(1'(chain));
        env.end_op(1'(chain));
        env.settle("other word, commit");
        env.check_state("other word");
      end
    endtask

    task automatic test_no_retire();
      env.reset();
      env.job_start(16'h0505);
      repeat (3) begin
        env.issue(0);
        env.tick(2);
        env.fire1(BUS_ARR, mk(`LKB_ASRC_FIXBUS, 0, pe_at(0), 8'd1));
        env.settle("non-PE source");
      end
      env.check_state("non-PE source");
      env.job_end();

      // Same word, another PE: no retirement either
      env.job_start(16'h0506);
      env.issue(1);
      env.tick(2);
      env.fire1(BUS_ARR, mk(`LKB_ASRC_PE_CSA, 1, pe_at(0), 8'd3));
      env.settle("other PE, original");
      env.issue(1);
      env.tick(2);
      env.fire1(BUS_ARR, mk(`LKB_ASRC_PE_CSA, 1, pe_at(1), 8'd3));
      env.settle("other PE, retry");
      env.issue(1);
      env.end_op(1);
      env.settle("other PE, commit");
      env.check_state("other PE");

      // Same PE in the original and in the second retry: no retirement, the third failure aborts
      env.issue(0);
      env.tick(2);
      env.fire1(BUS_ARR, mk(`LKB_ASRC_PE_CSA, 0, pe_at(0), 8'd3));
      env.settle("same PE in the second retry, original");
      env.issue(0);
      env.tick(2);
      env.fire1(BUS_ARR, mk(`LKB_ASRC_PE_CSA, 0, pe_at(1), 8'd3));
      env.settle("same PE in the second retry, first retry");
      env.issue(0);
      env.tick(2);
      env.fire1(BUS_ARR, mk(`LKB_ASRC_PE_CSA, 0, pe_at(0), 8'd3));
      env.settle("same PE in the second retry, second retry");
      env.check_state("same PE in the second retry");
    endtask

    // PE errors of both chains in one cycle give two log entries, the array's record first, and
    // only the first counts for the decision. Nine such cycles in one event overflow the log,
    // which keeps the newest 16 entries.
    task automatic test_pair_log();
      int at;
      env.reset();
      env.job_start(16'h0707);
      env.issue(0);
      env.issue(1);
      env.tick(2);
      env.fire_pair(mk(`LKB_ASRC_PE_CSA, 0, pe_at(1), 8'd3, 8'd4, 16'h0001), mk(
                    `LKB_ASRC_PE_REG, 1, pe_at(0), 8'd6, 8'd4, 16'h0009), at);
      env.end_op(0, 1);
      env.end_op(1, 1);
      env.settle("pair of records");
      env.check_state("pair of records");
      env.issue(0);
      env.issue(1);
      env.tick(2);
      env.end_op(0);
      env.end_op(1);
      env.settle("pair of records, commits");

      env.issue(0);
      env.issue(1);
      env.tick(2);
      for (int k = 0; k < 9; k++)
        env.fire_pair(mk(`LKB_ASRC_PE_PASS, 1, pe_at(0), 8'(k), 8'd1, 16'h0002), mk(
                      `LKB_ASRC_PE_CSA, 0, pe_at(1), 8'(k + 1), 8'd1, 16'h0008), at);
      env.end_op(0, 1);
      env.end_op(1, 1);
      env.settle("pairs past the log depth");
      env.check_state("pairs past the log depth");
      env.job_end();
    endtask

    task automatic test_retire_limit();
      env.reset();
      env.job_start(16'h0606);
      for (int k = 0; k <= retire_limit; k++) begin
        for (int attempt = 0; attempt < 2; attempt++) begin
          env.issue(0);
          env.tick(2);
          env.fire1(BUS_ARR, mk(`LKB_ASRC_PE_CSA, 0, pe_at(k), 8'(k + 2), 8'd1));
          env.settle($sformatf("retire limit, PE %0d attempt %0d", pe_at(k), attempt));
        end
        if (k < retire_limit) begin
          env.issue(0);
          env.end_op(0);
          env.settle("retire limit, commit");
        end
      end
      env.check_state("retire limit");

      // A PE number past the array cannot be retired
      if (NUM_PE < 32) begin
        env.job_end();
        env.reset();
        env.job_start(16'h0607);
        repeat (2) begin
          env.issue(0);
          env.tick(2);
          env.fire1(BUS_ARR, mk(`LKB_ASRC_PE_QADD, 0, 5'd31, 8'd0));
          env.settle("retire limit, PE past the array");
        end
        env.check_state("retire limit, PE past the array");
      end
    endtask

    task automatic test_verify();
      bus_alarm_t list[$];
      int at;
      int abort_at;
      env.reset();
      env.min_drain = 30;
      env.max_drain = 30;
      env.job_start(16'h0707);
      env.issue(0);
      env.tick(2);
      list.push_back('{BUS_SEQ, mk(`LKB_ASRC_VERIFY, 0, 0, 0, 0, 16'h00F0)});
      env.fire(list, at);
      env.tick(40);
      abort_at = -1;
      foreach (env.seen[i]) if (env.seen[i].kind == EV_ABORT) abort_at = env.seen[i].cycle;
      env.check(abort_at > at && abort_at <= at + 3, $sformatf(
                "verify: abort at %0d, alarm at %0d", abort_at, at));
      env.settle("verify");
      env.check_state("verify");
      env.min_drain = 0;
      env.max_drain = 20;
    endtask

    task automatic test_lock();
      env.reset();
      env.set_thresh(2);
      env.job_start(16'h0801);
      env.fire1(BUS_SEQ, mk(`LKB_ASRC_VERIFY, 0));
      env.settle("lock, first abort");
      env.job_end();
      env.check_state("lock, first abort");
      env.job_start(16'h0802);
      env.issue(1);
      env.tick(2);
      env.fire1(BUS_SEQ, mk(`LKB_ASRC_VERIFY, 1));
      env.settle("lock, second abort");
      env.check_state("lock");

      // Locked: alarms, ends and issues are ignored
      env.issue(0);
      env.fire1(BUS_ARR, mk(`LKB_ASRC_PE_CSA, 0, 0, 1));
      env.end_op(0);
      env.settle("locked");
      env.check_state("locked");

      env.reset();
      env.set_thresh(1);
      env.job_start(16'h0803);
      repeat (3) begin
        env.issue(0);
        env.tick(2);
        env.fire1(BUS_FADD, mk(`LKB_ASRC_FADD, 0));
        env.settle("lock at threshold 1");
      end
      env.check_state("lock at threshold 1");
    endtask

    task automatic test_lock_saturate();
      env.reset();
      env.set_thresh(255);
      for (int n = 0; n < 255; n++) begin
        env.job_start(16'(n));
        env.fire1(BUS_SEQ, mk(`LKB_ASRC_VERIFY, 0));
        env.settle($sformatf("abort %0d", n + 1), 0, 8);
        env.job_end();
      end
      env.tick(30);
      env.check_state("lock at 255");
    endtask

    task automatic test_zeroize();
      env.reset();
      env.job_start(16'h0901);
      env.issue(0);
      env.tick(3);
      env.zeroize();
      model.zeroize();
      env.settle("zeroize");
      env.check_state("zeroize");

      // Zeroize while a flush is pending: no retry and no abort
      env.min_drain = 15;
      env.max_drain = 20;
      env.job_start(16'h0902);
      env.issue(0);
      env.tick(2);
      env.fire1(BUS_ARR, mk(`LKB_ASRC_PE_CSA, 0, pe_at(0), 8'd2));
      env.tick(3);
      model.alarms(env.pending, 1);
      env.pending.delete();
      env.zeroize();
      model.zeroize();
      env.settle("zeroize during flush");
      env.check_state("zeroize during flush");
      env.min_drain = 0;
      env.max_drain = 20;
    endtask

    // A zeroize in each cycle around an abort that reaches the threshold, written as
    // lkb_regs passes it on (not while locked). Up to the cycle of the decision it voids the
    // event and nothing is counted. After it the engine is locked, the log holds the abort and
    // LOCK, and it takes nothing more.
    task automatic test_zeroize_at_lock();
      bus_alarm_t list[$];
      int at;
      bit voided;
      bit saw_void;
      bit saw_lock;
      saw_void = 0;
      saw_lock = 0;
      for (int d = 0; d < 40 && !saw_lock; d++) begin
        env.reset();
        env.set_thresh(1);
        env.job_start(16'h0B00 | 16'(d));
        env.issue(0);
        list.delete();
        list.push_back('{BUS_SEQ, mk(`LKB_ASRC_VERIFY, 0, 0, 0, 0, 16'h00F0)});
        env.fire(list, at);
        env.tick(d);
        voided = !env.vif.locked;
        env.vif.zeroize_cmd = voided;
        env.tick();
        env.vif.zeroize_cmd = 0;
        env.tick(40);
        if (voided) begin
          saw_void = 1;
          model.alarms(env.pending, 1);
          model.zeroize();
        end else begin
          saw_lock = 1;
          model.alarms(env.pending);
        end
        env.pending.delete();
        env.seen.delete();
        model.exp.delete();
        env.check_state($sformatf("zeroize %0d cycles after the alarm of a locking abort", d));
        env.fire1(BUS_ARR, mk(`LKB_ASRC_PE_CSA, 0, 0, 1));
        env.tick(40);
        model.alarms(env.pending);
        env.pending.delete();
        env.seen.delete();
        model.exp.delete();
        env.check_state($sformatf("alarm after the zeroize at %0d cycles", d));
      end
      env.check(saw_void && saw_lock, "the zeroize did not cross the decision of the abort");
    endtask

    task automatic test_log();
      bus_alarm_t list[$];
      int at;
      env.reset();
      env.job_start(16'h0A0A);
      env.issue(0);
      env.issue(1);
      env.tick(2);
      list.push_back('{BUS_MEM, mk(`LKB_ASRC_ECC, 1, 0, 8'd9, 0, 16'h3FFE)});
      list.push_back('{BUS_ARR, mk(`LKB_ASRC_PE_REG, 0, pe_at(0), 8'd2, 8'd4, 16'h0011)});
      list.push_back('{BUS_SEQ, mk(`LKB_ASRC_SEQ, 0, 0, 0, 0, 16'h0042)});
      list.push_back('{BUS_FADD, mk(`LKB_ASRC_FADD, 0, 0, 8'd7, 0, 16'h0012)});
      list.push_back('{BUS_RESID, mk(`LKB_ASRC_RES_TAG, 1, 0, 0, 0, 16'h0033)});
      env.fire(list, at);
      env.settle("five alarms in one cycle");
      env.check_state("five alarms in one cycle");
      env.issue(0);
      env.issue(1);
      env.end_op(0);
      env.end_op(1);
      env.settle("five alarms, commit");
      env.job_end();

      // Outside a job alarms are only flushed and logged; fill past 16 entries
      for (int n = 0; n < 5; n++) begin
        list.delete();
        list.push_back('{BUS_ARR, mk(`LKB_ASRC_RING, 0, 0, 8'(n), 0, 16'(n))});
        list.push_back('{BUS_RESID, mk(`LKB_ASRC_RES_CTX, 1, 0, 0, 0, 16'(n + 100))});
        list.push_back('{BUS_MEM, mk(`LKB_ASRC_ECC, 0, 0, 0, 0, 16'(n + 200))});
        env.fire(list, at);
        env.settle($sformatf("log fill %0d", n));
      end
      env.check_state("log full");

      // Alarms over several cycles form one event
      env.reset();
      env.min_drain = 12;
      env.max_drain = 12;
      env.job_start(16'h0A0B);
      env.issue(0);
      env.tick(2);
      env.fire1(BUS_FADD, mk(`LKB_ASRC_FADD, 0, 0, 8'd1));
      env.tick(2);
      env.fire1(BUS_ARR, mk(`LKB_ASRC_PE_CSA, 0, pe_at(0), 8'd1));
      env.fire1(BUS_SEQ, mk(`LKB_ASRC_SEQ, 0));
      env.settle("alarms over three cycles");
      env.check_state("alarms over three cycles");
      env.min_drain = 0;
      env.max_drain = 20;
    endtask

    // The first alarm of an event gives the place, not a later one
    task automatic test_first_alarm();
      bus_alarm_t list[$];
      int at;
      env.reset();
      env.min_drain = 10;
      env.max_drain = 10;
      env.job_start(16'h1212);
      env.issue(0);
      env.tick(2);
      list.push_back('{BUS_FADD, mk(`LKB_ASRC_FADD, 0, pe_at(1), 8'd4)});
      list.push_back('{BUS_ARR, mk(`LKB_ASRC_PE_CSA, 0, pe_at(0), 8'd3)});
      env.fire(list, at);
      env.tick(1);
      env.fire1(BUS_ARR, mk(`LKB_ASRC_PE_PASS, 0, pe_at(1), 8'd4));
      env.settle("first alarm, original");
      env.issue(0);
      env.tick(2);
      env.fire1(BUS_ARR, mk(`LKB_ASRC_PE_REG, 0, pe_at(0), 8'd3));
      env.fire1(BUS_ARR, mk(`LKB_ASRC_PE_REG, 0, pe_at(1), 8'd4));
      env.settle("first alarm, retry");
      env.check_state("first alarm");
      env.min_drain = 0;
      env.max_drain = 20;
    endtask

    // An alarm in every cycle of the flush: the decision is taken at the 40-cycle limit and
    // the alarm of that cycle opens the next event
    task automatic test_alarm_stream();
      env.reset();
      env.job_start(16'h1313);
      env.issue(0);
      env.tick(2);
      env.fire1(BUS_MEM, mk(`LKB_ASRC_ECC, 0, 0, 0, 0, 16'h1001));
      env.settle("alarm stream, first failure");
      env.issue(0);
      env.tick(2);
      for (int n = 0; n <= FlushLimit + 1; n++) begin
        env.fire1(BUS_ARR, mk(`LKB_ASRC_RING, 0, 0, 8'(n)));
        if (n == FlushLimit) begin
          model.alarms(env.pending);
          env.pending.delete();
        end
      end
      env.settle("alarm stream");
      env.check_state("alarm stream");
    endtask

    // The datapath stays busy past the limit; the job is aborted. The bound assertion on the
    // flush time is switched off here because this is exactly the case it flags.
    task automatic test_flush_timeout();
      int at;
      int abort_at;
      bus_alarm_t list[$];
      env.reset();
      env.vif.flush_check_off = 1;
      env.min_drain = FlushLimit + 20;
      env.max_drain = FlushLimit + 20;
      env.job_start(16'h1414);
      env.issue(1);
      env.tick(2);
      list.push_back('{BUS_ARR, mk(`LKB_ASRC_FEED, 1)});
      env.fire(list, at);
      env.tick(FlushLimit + 10);
      abort_at = -1;
      foreach (env.seen[i]) if (env.seen[i].kind == EV_ABORT) abort_at = env.seen[i].cycle;
      env.check(abort_at == at + FlushLimit + 2, $sformatf(
                "flush timeout: abort at %0d, alarm at %0d", abort_at, at));
      model.alarms(env.pending, 0, 1);
      env.pending.delete();
      env.settle("flush timeout", 0, 40);
      env.check_state("flush timeout");
      env.vif.flush_check_off = 0;
      env.min_drain = 0;
      env.max_drain = 20;
    endtask

    // An operation that never ends and raises no alarm: the job is flushed at the progress limit
    // and aborted, and the log holds one ABORT entry with no source
    task automatic test_progress_limit();
      int issue_at;
      int flush_at;
      int abort_at;
      bit [63:0] entry;
      env.reset();
      env.vif.progress_check_off = 1;
      env.job_start(16'h1515);
      issue_at = env.cycle;
      env.issue(0);
      env.tick(StallLimit + 80);
      flush_at = -1;
      abort_at = -1;
      foreach (env.seen[i]) begin
        if (env.seen[i].kind == EV_FLUSH && flush_at < 0) flush_at = env.seen[i].cycle;
        if (env.seen[i].kind == EV_ABORT) abort_at = env.seen[i].cycle;
      end
      env.check(flush_at >= issue_at + StallLimit && flush_at <= issue_at + StallLimit + 4,
                $sformatf("progress limit: flush at %0d, issue at %0d", flush_at, issue_at));
      env.check(abort_at > flush_at && abort_at <= flush_at + FlushLimit + 2, $sformatf(
                "progress limit: abort at %0d, flush at %0d", abort_at, flush_at));
      env.check(env.vif.abort_count == 8'd1, $sformatf(
                "progress limit: abort_count %0d expected 1", env.vif.abort_count));
      env.check(env.vif.elog_count == 5'd1, $sformatf(
                "progress limit: elog_count %0d expected 1", env.vif.elog_count));
      env.vif.elog_sel = 0;
      env.tick();
      entry = env.vif.elog_data;
      env.check(
          entry[`LKB_ELOG_ACT] == `LKB_ACT_ABORT && entry[`LKB_ELOG_SRC] == `LKB_ASRC_NONE &&
                entry[`LKB_ELOG_TAG] == 16'h1515,
          $sformatf("progress limit: log entry %h, ABORT with no source expected", entry));

      // Progress in time keeps the job going
      env.vif.progress_check_off = 0;
      env.reset();
      env.job_start(16'h1616);
      for (int k = 0; k < 3; k++) begin
        env.issue(0);
        env.tick(StallLimit / 4 - 40);
        env.end_op(0);
      end
      env.settle("progress limit, slow operations");
      env.check_state("progress limit, slow operations");
      env.job_end();
    endtask

    task automatic test_seq_alarm();
      env.reset();
      env.job_start(16'h0B0B);
      env.fire1(BUS_SEQ, mk(`LKB_ASRC_SEQ, 0, 0, 0, 0, 16'h0003));
      env.settle("sequencer alarm, no operation");
      env.issue(0);
      env.tick(2);
      env.fire1(BUS_ARR, mk(`LKB_ASRC_PE_CSA, 0, pe_at(0), 8'd4));
      env.settle("sequencer alarm, then PE");
      env.issue(0);
      env.tick(2);
      env.fire1(BUS_ARR, mk(`LKB_ASRC_PE_CSA, 0, pe_at(0), 8'd4));
      env.settle("sequencer alarm, third failure");
      env.check_state("sequencer alarm");
    endtask

    task automatic test_two_chains();
      bit [4:0] pe;
      pe = pe_at(0);
      env.reset();
      env.job_start(16'h0C0C);
      env.issue(0);
      env.issue(1);
      env.tick(3);
      env.fire1(BUS_ARR, mk(`LKB_ASRC_PE_CSA, 1, pe, 8'd6));
      env.settle("two chains, alarm on chain 1");
      env.issue(0);
      env.issue(1);
      env.tick(3);
      env.end_op(0);
      env.fire1(BUS_ARR, mk(`LKB_ASRC_PE_CSA, 1, pe, 8'd6));
      env.settle("two chains, chain 1 again");
      env.check_state("two chains");
      env.issue(1);
      env.end_op(1);
      env.settle("two chains, commit");

      // Both chains fail in one cycle
      env.issue(0);
      env.issue(1);
      begin
        bus_alarm_t list[$];
        int at;
        list.push_back('{BUS_ARR, mk(`LKB_ASRC_PE_CSA, 0, pe_at(1), 8'd1)});
        list.push_back('{BUS_RESID, mk(`LKB_ASRC_RES_MUL, 1)});
        env.fire(list, at);
      end
      env.settle("two chains, both fail");
      env.check_state("two chains, both fail");
    endtask

    // Alarms that name one chain of two in flight: that chain's operation runs to its end, is
    // retried alone, and commits come in issue order
    task automatic test_chain_flush();
      alarm_t al[$];
      env.reset();
      env.job_start(16'h0C1C);

      // The older chain fails; the younger ends first and waits for the retried one
      env.issue(0);
      env.issue(1);
      env.tick(3);
      al.push_back(mk(`LKB_ASRC_PE_CSA, 0, pe_at(1), 8'd5, 8'd1));
      env.fire_one(BUS_ARR, al[0]);
      env.tick(2);
      al.push_back(mk(`LKB_ASRC_PE_PASS, 0, pe_at(1), 8'd0, 8'd1));
      env.fire_one(BUS_ARR, al[1]);
      env.end_op(1, 1);
      env.tick(5);
      env.end_op(0, 1);
      env.pending.delete();
      model.chain_retry(al, 0);
      env.settle("chain flush, older chain");
      env.issue(0);
      env.tick(4);
      env.end_op(0, 1);
      model.end_ok(0);
      model.end_ok(1);
      env.settle("chain flush, held commit");
      env.check_state("chain flush, older chain");

      // The younger chain fails; the older commits, its next operation goes in, and the
      // retried one commits before it
      al.delete();
      env.issue(0);
      env.issue(1);
      env.tick(2);
      al.push_back(mk(`LKB_ASRC_FADD, 1, 0, 8'd3));
      env.fire_one(BUS_FADD, al[0]);
      env.end_op(0);
      env.issue(0);
      env.tick(3);
      env.end_op(1, 1);
      env.pending.delete();
      model.chain_retry(al, 1);
      env.settle("chain flush, younger chain");
      env.issue(1);
      env.tick(2);
      env.end_op(0, 1);
      env.tick(2);
      env.end_op(1, 1);
      model.end_ok(1);
      model.end_ok(0);
      env.settle("chain flush, commit after the retry");
      env.check_state("chain flush, younger chain");

      // An alarm of the other chain during the chain flush flushes both
      env.issue(0);
      env.issue(1);
      env.tick(2);
      env.fire_one(BUS_ARR, mk(`LKB_ASRC_PE_REG, 1, pe_at(0), 8'd2, 8'd0));
      env.tick(3);
      env.fire_one(BUS_RESID, mk(`LKB_ASRC_RES_MUL, 0, 0, 0, 0, 16'h1005));
      env.settle("chain flush, other chain alarms");
      env.check_state("chain flush, other chain alarms");

      // A shared source during the chain flush flushes both as well
      env.issue(0);
      env.issue(1);
      env.tick(2);
      env.fire_one(BUS_ARR, mk(`LKB_ASRC_PE_CSA, 1, pe_at(1), 8'd7, 8'd2));
      env.tick(2);
      env.fire1(BUS_SEQ, mk(`LKB_ASRC_SEQ, 0));
      env.settle("chain flush, sequencer alarm");
      env.check_state("chain flush, sequencer alarm");

      // Chain 1 has failed twice now. Its third failure ends the chain flush in a full flush
      // and an abort.
      env.issue(0);
      env.issue(1);
      env.tick(2);
      env.fire_one(BUS_ARR, mk(`LKB_ASRC_PE_QADD, 1, pe_at(0), 8'd0, 8'd4));
      env.end_op(1, 1);
      env.settle("chain flush, third failure");
      env.check_state("chain flush, third failure");

      // The younger chain ends cleanly in the cycle of the older chain's alarm: its commit
      // waits for the retried one
      env.job_start(16'h0C2C);
      al.delete();
      env.issue(0);
      env.issue(1);
      env.tick(2);
      al.push_back(mk(`LKB_ASRC_PE_PASS, 0, pe_at(1), 8'd0, 8'd3));
      env.vif.alarm_one[BUS_ARR] = 1;
      env.vif.alarm_valid[BUS_ARR] = 1;
      env.vif.alarm[BUS_ARR] = al[0];
      env.end_op(1, 1);
      env.vif.alarm_one   = 0;
      env.vif.alarm_valid = 0;
      env.tick(3);
      env.end_op(0, 1);
      model.chain_retry(al, 0);
      env.settle("chain flush, commit in the alarm cycle");
      env.issue(0);
      env.tick(2);
      env.end_op(0, 1);
      model.end_ok(0);
      model.end_ok(1);
      env.settle("chain flush, commit after the retry in order");

      // The retried operation fails again at the same PE and word: the retirement needs the
      // array idle, so both chains are flushed
      al.delete();
      env.issue(0);
      env.issue(1);
      env.tick(2);
      al.push_back(mk(`LKB_ASRC_PE_CSA, 1, pe_at(1), 8'd9, 8'd2));
      env.fire_one(BUS_ARR, al[0]);
      env.end_op(1, 1);
      env.pending.delete();
      model.chain_retry(al, 1);
      env.settle("chain flush before a retirement");
      env.issue(1);
      env.tick(2);
      env.fire_one(BUS_ARR, al[0]);
      env.end_op(1, 1);
      env.settle("chain flush, retirement");
      env.check_state("chain flush, retirement");

      // Zeroize during a chain flush
      env.job_start(16'h0C3C);
      env.issue(0);
      env.issue(1);
      env.tick(2);
      env.fire_one(BUS_FADD, mk(`LKB_ASRC_FADD, 1, 0, 8'd4));
      env.tick(2);
      foreach (env.pending[i]) model.add_log(env.pending[i], `LKB_ACT_FLUSH);
      env.pending.delete();
      env.zeroize();
      model.zeroize();
      env.settle("chain flush, zeroize");
      env.check_state("chain flush, zeroize");
    endtask

    // The ring buffer, feed, fix bus, tag checks and ECC errors of the array's reads tie their
    // alarms to one chain too. Two such sources of one chain in a cycle still retry that chain
    // alone. Tied alarms of both chains in one cycle, or a tied alarm beside an untied one, flush
    // both.
    task automatic test_chain_sources();
      bus_e buses[5] = '{BUS_ARR, BUS_ARR, BUS_ARR, BUS_RESID, BUS_MEM};
      bit [3:0] sources[5] = '{
          `LKB_ASRC_RING,
          `LKB_ASRC_FEED,
          `LKB_ASRC_FIXBUS,
          `LKB_ASRC_RES_TAG,
          `LKB_ASRC_ECC
      };
      alarm_t al[$];
      bus_alarm_t list[$];
      int at;
      env.reset();
      env.job_start(16'h0C4C);

      for (int k = 0; k < 10; k++) begin
        bit chain = k[0];
        string what = $sformatf("tied source %0d on chain %0d", sources[k/2], chain);
        al.delete();
        al.push_back(mk(sources[k/2], chain, 0, 8'(k), 0, 16'(k + 1)));
        env.issue(0);
        env.issue(1);
        env.tick(2);
        env.vif.alarm_one[buses[k/2]] = 1;
        env.fire1(buses[k/2], al[0]);
        env.vif.alarm_one = 0;
        if (chain) begin
          env.end_op(0);
          env.tick(3);
          env.end_op(1, 1);
        end else begin
          env.end_op(1, 1);
          env.tick(5);
          env.end_op(0, 1);
        end
        env.pending.delete();
        model.chain_retry(al, chain);
        env.settle(what);
        env.issue(chain);
        env.tick(3);
        env.end_op(chain, 1);
        model.end_ok(chain);
        if (!chain) model.end_ok(1);
        env.settle({what, ", retried operation commits"});
        env.check_state(what);
      end

      // An ECC error and a feed parity error of chain 1 in one cycle
      al.delete();
      list.delete();
      al.push_back(mk(`LKB_ASRC_FEED, 1, 0, 8'd2));
      al.push_back(mk(`LKB_ASRC_ECC, 1, 0, 0, 0, 16'h2222));
      list.push_back('{BUS_ARR, al[0]});
      list.push_back('{BUS_MEM, al[1]});
      env.issue(0);
      env.issue(1);
      env.tick(2);
      env.vif.alarm_one[BUS_ARR] = 1;
      env.vif.alarm_one[BUS_MEM] = 1;
      env.fire(list, at);
      env.vif.alarm_one = 0;
      env.end_op(0);
      env.tick(2);
      env.end_op(1, 1);
      env.pending.delete();
      model.chain_retry(al, 1);
      env.settle("two tied sources of chain 1");
      env.issue(1);
      env.tick(2);
      env.end_op(1, 1);
      model.end_ok(1);
      env.settle("two tied sources of chain 1, retried operation commits");
      env.check_state("two tied sources of chain 1");

      // Tied alarms of both chains in one cycle
      list.delete();
      list.push_back('{BUS_ARR, mk(`LKB_ASRC_RING, 0, 0, 8'd4)});
      list.push_back('{BUS_MEM, mk(`LKB_ASRC_ECC, 1, 0, 0, 0, 16'h3333)});
      env.issue(0);
      env.issue(1);
      env.tick(2);
      env.vif.alarm_one[BUS_ARR] = 1;
      env.vif.alarm_one[BUS_MEM] = 1;
      env.fire(list, at);
      env.vif.alarm_one = 0;
      env.settle("tied alarms of both chains");
      env.issue(0);
      env.issue(1);
      env.end_op(0);
      env.end_op(1);
      env.settle("tied alarms of both chains, both commit");
      env.check_state("tied alarms of both chains");

      // An ECC error that its source does not tie, beside a tied alarm of the same chain
      list.delete();
      list.push_back('{BUS_RESID, mk(`LKB_ASRC_RES_TAG, 0, 0, 0, 0, 16'h0021)});
      list.push_back('{BUS_MEM, mk(`LKB_ASRC_ECC, 0, 0, 0, 0, 16'h4444)});
      env.issue(0);
      env.issue(1);
      env.tick(2);
      env.vif.alarm_one[BUS_RESID] = 1;
      env.fire(list, at);
      env.vif.alarm_one = 0;
      env.settle("tied and untied alarms of chain 0");
      env.issue(0);
      env.issue(1);
      env.end_op(0);
      env.end_op(1);
      env.settle("tied and untied alarms of chain 0, both commit");
      env.check_state("tied and untied alarms of chain 0");
    endtask

    task automatic test_end_fail();
      env.reset();
      env.job_start(16'h0D0D);
      env.issue(1);
      env.tick(4);
      env.end_fail(1, 0);
      env.settle("failed end check without alarm");
      env.check_state("failed end check without alarm");
    endtask

    task automatic test_reflush();
      int flushes;
      env.reset();
      env.min_drain = 10;
      env.max_drain = 10;
      env.job_start(16'h0E0E);
      env.issue(0);
      env.tick(2);
      env.fire1(BUS_FADD, mk(`LKB_ASRC_FADD, 0));
      env.tick(1);
      env.issue(1);
      model.alarms(env.pending);
      env.pending.delete();
      model.exp.insert(1, '{EV_FLUSH, 0, 0});
      env.settle("issue during flush");
      env.check_state("issue during flush");
      env.min_drain = 0;
      env.max_drain = 20;
    endtask

    task automatic test_reset_mid_job();
      env.reset();
      env.set_thresh(8);
      env.job_start(16'h0F0F);
      env.fire1(BUS_SEQ, mk(`LKB_ASRC_VERIFY, 0));
      env.settle("reset, abort first");
      env.job_start(16'h0F10);
      for (int attempt = 0; attempt < 2; attempt++) begin
        env.issue(0);
        env.tick(2);
        env.fire1(BUS_ARR, mk(`LKB_ASRC_PE_CSA, 0, pe_at(0), 8'd3));
        env.settle("reset, retire first");
      end
      env.check_state("reset, before");
      env.issue(0);
      env.issue(1);
      env.tick(2);
      env.fire1(BUS_ARR, mk(`LKB_ASRC_PE_CSA, 0, pe_at(1), 8'd3));
      env.tick(2);
      env.reset(2);
      env.check_state("reset, after");

      // First cycle after reset
      env.job_start(16'h0F11);
      env.issue(0);
      env.end_op(0);
      env.settle("reset, commit right after");
      env.check_state("reset, commit right after");
    endtask

    // Random transactions, each settled before the next
    task automatic test_random(int steps);
      int choice;
      bit chain;
      bus_alarm_t list[$];
      int at;
      bit [3:0] sources[] = '{
          `LKB_ASRC_PE_CSA,
          `LKB_ASRC_PE_REG,
          `LKB_ASRC_PE_QADD,
          `LKB_ASRC_PE_PASS,
          `LKB_ASRC_RING,
          `LKB_ASRC_FIXBUS,
          `LKB_ASRC_FADD,
          `LKB_ASRC_RES_MUL,
          `LKB_ASRC_RES_TAG,
          `LKB_ASRC_SEQ,
          `LKB_ASRC_ECC,
          `LKB_ASRC_ARR_CTL,
          `LKB_ASRC_VERIFY
      };
      env.reset();
      env.set_thresh(12);
      env.counts.delete();
      model.retirements = 0;
      model.locks = 0;
      for (int step = 0; step < steps; step++) begin
        if (model.locked) begin
          env.check_state("random, locked");
          env.reset();
          env.set_thresh($urandom_range(20, 4));
        end
        if (!model.job_active && $urandom_range(9, 0) != 0) env.job_start(16'($urandom));
        choice = $urandom_range(99, 0);
        chain  = 1'($urandom_range(1, 0));
        if (choice < 45) begin
          if (!model.inflight[chain]) env.issue(chain);
          else env.end_op(chain);
        end else if (choice < 75) begin
          list.delete();
          repeat ($urandom_range(
              2, 1
          )) begin
            bit [3:0] src;
            if ($urandom_range(1, 0) != 0) src = sources[$urandom_range(3, 0)];
            else src = sources[$urandom_range(sources.size()-1, 4)];
            if (src == `LKB_ASRC_VERIFY && $urandom_range(3, 0) != 0) src = `LKB_ASRC_FADD;
            list.push_back('{bus_e'($urandom_range(4, 0)),
                           mk
                           (
                               src,
                               1'(
                               $urandom_range(1, 0)
                               ),
                               pe_at
                               (
                                   $urandom_range(1, 0)
                               ),
                               8'(
                               $urandom_range(1, 0)
                               ),
                               8'(
                               $urandom
                               ),
                               16'(
                               $urandom)
                           )
                           });
          end
          // One alarm per bus in a cycle
          for (int i = list.size() - 1; i > 0; i--) if (list[i].bus == list[0].bus) list.delete(i);
          env.fire(list, at);
        end else if (choice < 85) begin
          if (model.inflight[chain]) env.end_fail(chain, 1'($urandom_range(1, 0)));
        end else if (choice < 95) begin
          if (!model.inflight[0] && !model.inflight[1]) env.job_end();
        end else if (choice < 97) begin
          env.zeroize();
          model.zeroize();
        end
        env.settle($sformatf("random step %0d", step), 0, 50);
        if (step % 25 == 0) env.check_state($sformatf("random step %0d", step));
      end
      env.check_state("random end");
      $display(
          "random: %0d steps, %0d commits, %0d retries, %0d aborts, %0d PEs retired, %0d locks",
          steps, env.counts[EV_COMMIT], env.counts[EV_RETRY], env.counts[EV_ABORT],
          model.retirements, model.locks);
    endtask
  endclass

endpackage
