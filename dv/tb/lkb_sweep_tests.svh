// Sweeps that meet window bursts and the end of a job, and resets of one cycle

class lkb_sweep_tests extends lkb_retry_tests;
  localparam int HANDSHAKE_LIMIT = 10_000;

  // Window burst held open across a sweep
  bit [3:0] held_id;
  bit [63:0] held_data[$];
  longint unsigned held_taken[$];
  int held_received;
  bit [31:0] polled_status;

  function new(lkb_env env, string cases_dir);
    super.new(env, cases_dir);
  endfunction

  // Helpers

  // No random stalls and no probes, so that every access lands on the cycle the test picks
  function void exact_timing();
    env.axi.stall_percent = 0;
    env.axil.stall_percent = 0;
    env.probe_percent = 0;
  endfunction

  function void random_timing();
    env.axi.stall_percent = 25;
    env.axil.stall_percent = 30;
    env.probe_percent = 3;
  endfunction

  static function bit [15:0] io_byte(int slot, int word);
    return 16'(4 * (lkb_env::io_base(slot) + word));
  endfunction

  static function bit [63:0] random_row();
    return {$urandom, $urandom} | 64'h1;
  endfunction

  static function string resp_name(bit [1:0] resp);
    case (resp)
      RESP_OKAY: return "OKAY";
      RESP_SLVERR: return "SLVERR";
      default: return $sformatf("resp %0d", resp);
    endcase
  endfunction

  static function string status_name(bit [7:0] status);
    case (status)
      `LKB_STAT_OK: return "OK";
      `LKB_STAT_FAULT: return "FAULT";
      `LKB_STAT_VERIFY: return "VERIFY";
      `LKB_STAT_CANCEL: return "CANCEL";
      `LKB_STAT_INVALID: return "INVALID";
      default: return $sformatf("0x%02x", status);
    endcase
  endfunction

  task wait_cycles(int count);
    repeat (count) @(env.ctl.cb);
  endtask

  // STATUS polled back to back until every bit of mask is set; returns the cycle of the
  // read that showed it
  task poll_status(bit [31:0] mask, output bit seen, output longint unsigned seen_at,
                   input int limit = 100_000);
    bit [31:0] status;
    bit [1:0] resp;
    int polls = 0;
    seen = 0;
    do begin
      env.reg_read(`LKB_REG_STATUS, status, resp);
      polls++;
    end while ((status & mask) != mask && polls < limit);
    seen = (status & mask) == mask;
    seen_at = env.ctl.cycle;
    polled_status = status;
  endtask

  task clear_flush();
    env.write_reg(`LKB_REG_FLUSH, 32'h8000_0000);
  endtask

  // Pattern rows in I/O slot 1, words 0 to 255 (input A and B)
  task write_pattern(output bit [63:0] rows[$]);
    word_q_t words;
    rows.delete();
    for (int i = 0; i < 128; i++) begin
      rows.push_back(random_row());
      words.push_back(rows[i][31:0]);
      words.push_back(rows[i][63:32]);
    end
    begin
      bit ok;
      env.window_write(lkb_env::io_base(1), words, ok);
      lkb_report::check(ok, "pattern write to I/O slot 1 refused");
    end
  endtask

  // Rows of the window that must read as zero with OKAY
  task expect_rows_zero(int word_addr, int rows, string what);
    word_q_t words;
    bit [1:0] resp[$];
    bit ok = 1;
    string first_bad = "";
    env.window_read(word_addr, 2 * rows, words, resp);
    foreach (words[i]) begin
      if (words[i] != 0 || resp[i] != RESP_OKAY) begin
        if (ok)
          first_bad = $sformatf(
              "word 0x%03x reads 0x%08x (%s)", word_addr + i, words[i], resp_name(resp[i])
          );
        ok = 0;
      end
    end
    lkb_report::check(ok, $sformatf("%s: rows not zero after the sweep, %s", what, first_bad));
  endtask

  // Window write driven beat by beat, so that a test can hold its W beats across a sweep

  task send_held_beat(int index, output bit taken);
    virtual lkb_axi_if vif = env.axi.vif;
    int waited = 0;
    vif.wdata  <= held_data[index];
    vif.wstrb  <= 8'hFF;
    vif.wlast  <= index == held_data.size() - 1;
    vif.wvalid <= 1;
    do begin
      @(vif.cb);
      waited++;
    end while (!vif.cb.wready && waited < HANDSHAKE_LIMIT);
    taken = vif.cb.wready;
    vif.wvalid <= 0;
    vif.wlast  <= 0;
    held_taken.push_back(env.ctl.cycle);
  endtask

  // AW and the first beats of a burst; the others wait for held_write_close
  task held_write_open(bit [15:0] addr, int beats, int early, output bit ok);
    virtual lkb_axi_if vif = env.axi.vif;
    int waited = 0;
    env.axi.write_lock.get();
    held_id = 4'($urandom);
    held_data.delete();
    held_taken.delete();
    for (int i = 0; i < beats; i++) held_data.push_back(random_row());
    vif.awid    <= held_id;
    vif.awaddr  <= addr;
    vif.awlen   <= 8'(beats - 1);
    vif.awsize  <= 3'd3;
    vif.awburst <= 2'd1;
    vif.awvalid <= 1;
    do begin
      @(vif.cb);
      waited++;
    end while (!vif.cb.awready && waited < HANDSHAKE_LIMIT);
    ok = vif.cb.awready;
    vif.awvalid <= 0;
    for (int i = 0; i < early && ok; i++) send_held_beat(i, ok);
  endtask

  task held_write_close(output bit [1:0] resp, output bit ok);
    virtual lkb_axi_if vif = env.axi.vif;
    int waited = 0;
    ok = 1;
    for (int i = held_taken.size(); i < held_data.size() && ok; i++) send_held_beat(i, ok);
    vif.bready <= 1;
    do begin
      @(vif.cb);
      waited++;
    end while (!vif.cb.bvalid && waited < HANDSHAKE_LIMIT);
    vif.bready <= 0;
    resp = vif.cb.bresp;
    if (!vif.cb.bvalid) ok = 0;
    else if (vif.cb.bid != held_id)
      lkb_report::check(0, $sformatf("held write: BID %0d, AWID %0d", vif.cb.bid, held_id));
    env.axi.write_lock.put();
  endtask

  // Window read whose R beats are taken only after held_read_close starts

  task held_read_open(bit [15:0] addr, int beats, output longint unsigned taken_at, output bit ok);
    virtual lkb_axi_if vif = env.axi.vif;
    int waited = 0;
    env.axi.read_lock.get();
    held_id = 4'($urandom);
    held_received = 0;
    vif.arid    <= held_id;
    vif.araddr  <= addr;
    vif.arlen   <= 8'(beats - 1);
    vif.arsize  <= 3'd3;
    vif.arburst <= 2'd1;
    vif.arvalid <= 1;
    do begin
      @(vif.cb);
      waited++;
    end while (!vif.cb.arready && waited < HANDSHAKE_LIMIT);
    ok = vif.cb.arready;
    taken_at = env.ctl.cycle;
    vif.arvalid <= 0;
  endtask

  task held_read_close(int beats, output bit [63:0] data[$], output bit [1:0] resp[$],
                       output bit ok);
    virtual lkb_axi_if vif = env.axi.vif;
    bit framing_ok = 1;
    ok = 1;
    data.delete();
    resp.delete();
    vif.rready <= 1;
    for (int i = 0; i < beats && ok; i++) begin
      int waited = 0;
      do begin
        @(vif.cb);
        waited++;
      end while (!vif.cb.rvalid && waited < HANDSHAKE_LIMIT);
      if (!vif.cb.rvalid) begin
        ok = 0;
        break;
      end
      data.push_back(vif.cb.rdata);
      resp.push_back(vif.cb.rresp);
      if (vif.cb.rid != held_id || vif.cb.rlast != (i == beats - 1)) framing_ok = 0;
      held_received++;
    end
    vif.rready <= 0;
    lkb_report::check(framing_ok, "held read: RID or RLAST wrong");
    env.axi.read_lock.put();
  endtask

  // Write beats held across a sweep

  // One burst to words of the window, with early beats taken before CTRL.ZEROIZE and the
  // rest presented delay cycles after its response. A STATUS read beside them tells which
  // beats were surely taken after the sweep had started. Those must be refused, so the
  // burst is answered SLVERR. Nothing of the burst survives the sweep either way.
  task zeroize_write_run(bit [15:0] addr, int beats, int early, int delay, bit rows_readable,
                         string what);
    bit [31:0] status;
    bit [31:0] flush;
    bit [1:0] status_resp;
    bit [1:0] bresp;
    bit ok;
    bit write_ok;
    bit judged = 0;
    longint unsigned ctrl_done;
    longint unsigned status_done;
    held_write_open(addr, beats, early, ok);
    if (!ok) begin
      lkb_report::check(0, {what, ": AW or an early beat was not taken"});
      env.axi.write_lock.put();
      return;
    end
    env.write_reg(`LKB_REG_CTRL, 1);
    ctrl_done = env.ctl.cycle;
    fork
      begin
        env.reg_read(`LKB_REG_STATUS, status, status_resp);
        status_done = env.ctl.cycle;
      end
      begin
        wait_cycles(delay);
        held_write_close(bresp, write_ok);
      end
    join
    lkb_report::check(status[1], $sformatf(
                      "%s: STATUS 0x%08x right after CTRL.ZEROIZE, no sweep", what, status));
    lkb_report::check(write_ok, {what, ": a held beat or the B response never came"});
    for (int i = early; i < held_taken.size(); i++)
      if (status[1] && held_taken[i] >= status_done) judged = 1;
    if (judged)
      lkb_report::check(bresp == RESP_SLVERR, $sformatf(
                        "%s: BRESP %s, expected SLVERR because the held beats were taken after the sweep started",
                        what,
                        resp_name(
                            bresp
                        )
                        ));
    $display("%s: BRESP %s, held beats taken %0d to %0d cycles after the CTRL response", what,
             resp_name(bresp), held_taken[early] - ctrl_done,
             held_taken[held_taken.size()-1] - ctrl_done);
    if (!judged)
      $display("%s: BRESP not judged, a held beat was taken before SWEEP was seen", what);
    env.wait_sweep();
    env.read_reg(`LKB_REG_FLUSH, flush);
    lkb_report::check(
        flush == 32'h8000_0000, $sformatf(
        "%s: FLUSH 0x%08x after a zeroize with no job, 0x80000000 expected", what, flush));
    clear_flush();
    env.board.flush();
    if (rows_readable) expect_rows_zero(int'(addr) / 4, beats, what);
  endtask

  task test_sweep_write_zeroize();
    lkb_key modulus = modulus_key(96, 64);
    int exponent_delays[$] = '{1, 4, 9, 14, 20};
    int run = 0;
    env.start();
    exact_timing();

    // Unused words of I/O slot 0, every length against every count of early beats
    for (int beats = 1; beats <= 8; beats++) begin
      for (int early = 0; early <= 3 && early < beats; early++) begin
        int delay = 1 + run % 20;
        zeroize_write_run(io_byte(0, 384 + 16 * (run % 8)), beats, early, delay, 1, $sformatf(
                          "zeroize, %0d beats, %0d before, delay %0d", beats, early, delay));
        run++;
      end
    end

    // E of key slot 0: the next MODEXP must see the swept exponent, zero, and return 1
    foreach (exponent_delays[i]) begin
      lkb_job exponent_job;
      string  what = $sformatf("zeroize, E of key slot 0, delay %0d", exponent_delays[i]);
      zeroize_write_run(16'(4 * (lkb_env::key_base(0) + int'(`LKB_KEY_OFF_E))), 1, 0,
                        exponent_delays[i], 0, what);
      modulus.e = "0";
      env.write_value(lkb_env::key_base(0) + int'(`LKB_KEY_OFF_N), modulus.n, words_of(modulus.nbits
                      ), "N");
      exponent_job = job(`LKB_JOB_MODEXP, modulus, 0, 1);
      env.run_one(exponent_job);
      $display("%s: MODEXP status %s, model result %s", what, status_name(exponent_job.status),
               exponent_job.exp_result);
    end
    expect_no_abort("sweep_write_zeroize");
  endtask

  // The same burst held across the sweep of a lock. An even modulus aborts a MONTMUL at
  // threshold 1; the burst is opened while that job runs and its held beats go out once
  // STATUS shows the lock and its sweep.
  task test_sweep_write_lock();
    lkb_key even = modulus_key(96, 9);
    int run = 0;
    even.n = lkb_bn_sub(even.n, "1");
    for (int beats = 1; beats <= 8; beats++) begin
      for (int early = 0; early <= 3 && early < beats; early++) begin
        int delay = 1 + (run * 7) % 20;
        string what = $sformatf("lock, %0d beats, %0d before, delay %0d", beats, early, delay);
        bit [15:0] addr = io_byte(0, 384 + 16 * (run % 8));
        lkb_job bad;
        bit ok;
        bit write_ok;
        bit locked;
        bit early_in_time = 1;
        bit [1:0] bresp;
        longint unsigned locked_at;
        env.start(1);
        exact_timing();
        env.write_reg(`LKB_REG_ABORT_THRESH, 1);
        env.load_key(even, 1);
        bad = job(`LKB_JOB_MONTMUL, even, 1, 2);
        prepare(bad);
        env.submit_ok(bad);
        held_write_open(addr, beats, early, ok);
        if (!ok) begin
          lkb_report::check(0, {what, ": AW or an early beat was not taken"});
          env.axi.write_lock.put();
          return;
        end
        poll_status(32'h6, locked, locked_at);
        lkb_report::check(locked, {what, ": no lock and sweep after an abort at threshold 1"});
        foreach (held_taken[i]) if (held_taken[i] >= locked_at) early_in_time = 0;
        lkb_report::check(early_in_time, {
                          what, ": the early beats were not all taken before the lock (test setup)"
                          });
        wait_cycles(delay);
        held_write_close(bresp, write_ok);
        lkb_report::check(write_ok, {what, ": a held beat or the B response never came"});
        lkb_report::check(bresp == RESP_SLVERR, $sformatf(
                          "%s: BRESP %s, expected SLVERR because the held beats were taken after the lock sweep started",
                          what,
                          resp_name(
                              bresp
                          )
                          ));
        $display("%s: BRESP %s, held beats taken %0d to %0d cycles after the lock was seen", what,
                 resp_name(bresp), held_taken[early] - locked_at,
                 held_taken[held_taken.size()-1] - locked_at);
        env.pop_completion();
        env.wait_sweep();
        env.board.flush();
        expect_rows_zero(int'(addr) / 4, beats, what);
        run++;
      end
    end
    random_timing();
    env.start();
    env.check_clean("sweep_write_lock");
  endtask

  // Read beats met by a sweep

  // Every beat returns the pattern with OKAY or zero with SLVERR, and once one is refused the
  // rest are. HB takes at most one host beat a cycle, so no more than bound beats can have
  // reached it between the AR handshake and the STATUS read that showed the sweep.
  function void check_read_across(string what, bit [63:0] pattern[$], bit [63:0] data[$],
                                  bit [1:0] resp[$], int beats, longint unsigned bound);
    int okay = 0;
    bit refused = 0;
    bit ok = data.size() == beats;
    string first_bad = "";
    if (!ok) first_bad = $sformatf("%0d of %0d beats returned", data.size(), beats);
    foreach (data[i]) begin
      string bad = "";
      if (resp[i] == RESP_OKAY) begin
        if (refused) bad = $sformatf("beat %0d OKAY after a refused beat", i);
        else if (data[i] != pattern[i])
          bad = $sformatf("beat %0d reads 0x%016x, expected 0x%016x", i, data[i], pattern[i]);
        okay++;
      end else if (resp[i] == RESP_SLVERR) begin
        refused = 1;
        if (data[i] != 0) bad = $sformatf("beat %0d SLVERR with data 0x%016x", i, data[i]);
      end else bad = $sformatf("beat %0d answered %s", i, resp_name(resp[i]));
      if (bad != "" && ok) first_bad = bad;
      if (bad != "") ok = 0;
    end
    if (ok && longint'(okay) > bound) begin
      ok = 0;
      first_bad = $sformatf(
          "%0d beats OKAY with data, but at most %0d can have reached HB before the sweep",
          okay,
          bound
      );
    end
    $display("%s: %0d of %0d beats OKAY, %0d SLVERR (at most %0d may be OKAY)", what, okay,
             data.size(), data.size() - okay, bound);
    lkb_report::check(ok, {what, ": ", first_bad});
  endfunction

  task zeroize_read_run(int beats, int offset, int delay, int after_beats, bit past_sweep,
                        string what);
    bit [63:0] pattern[$];
    bit [63:0] data[$];
    bit [1:0] resp[$];
    bit [31:0] status;
    bit [1:0] status_resp;
    bit ok;
    bit read_ok;
    longint unsigned ar_at;
    longint unsigned status_done;
    write_pattern(pattern);
    held_read_open(io_byte(1, 0), beats, ar_at, ok);
    if (!ok) begin
      lkb_report::check(0, {what, ": AR not taken"});
      env.axi.read_lock.put();
      return;
    end
    fork
      begin
        if (after_beats > 0) begin
          while (held_received < after_beats && env.ctl.cycle < ar_at + longint'(HANDSHAKE_LIMIT))
          @(env.ctl.cb);
        end else wait_cycles(offset);
        env.write_reg(`LKB_REG_CTRL, 1);
        env.reg_read(`LKB_REG_STATUS, status, status_resp);
        status_done = env.ctl.cycle;
      end
      begin
        if (after_beats == 0) begin
          wait_cycles(offset);
          while (status_done == 0) @(env.ctl.cb);
          if (past_sweep) env.wait_sweep();
          wait_cycles(delay);
        end
        held_read_close(beats, data, resp, read_ok);
      end
    join
    lkb_report::check(status[1], $sformatf(
                      "%s: STATUS 0x%08x right after CTRL.ZEROIZE, no sweep", what, status));
    lkb_report::check(read_ok, {what, ": read beats missing"});
    check_read_across(what, pattern, data, resp, beats, status_done - ar_at);
    env.wait_sweep();
    clear_flush();
    env.board.flush();
  endtask

  task test_sweep_read();
    int lengths[$] = '{1, 2, 4, 8, 32, 128};
    int arrivals[$] = '{1, 8, 40, 100};
    int lead[$] = '{80, 40, 16, 6};
    int run = 0;
    lkb_key even = modulus_key(96, 9);
    lkb_job bad;
    int to_record;
    int to_count;
    env.start();
    exact_timing();

    // AR taken, RREADY low, then CTRL.ZEROIZE 0 to 2 cycles later. RREADY rises during
    // the sweep, or only once STATUS shows it ended.
    foreach (lengths[i]) begin
      for (int offset = 0; offset <= 3; offset++) begin
        int delay = 1 + (run * 7) % 20;
        bit past_sweep = offset == 3;
        string event_name = "SWEEP was seen";
        if (past_sweep) event_name = "the sweep";
        zeroize_read_run(lengths[i], offset % 3, delay, 0, past_sweep, $sformatf(
                         "zeroize, read of %0d beats held, CTRL %0d cycles after AR, RREADY %0d after %s",
                         lengths[i],
                         offset % 3,
                         delay,
                         event_name
                         ));
        run++;
      end
    end

    // RREADY high throughout, CTRL.ZEROIZE once some beats have arrived
    foreach (arrivals[i]) begin
      zeroize_read_run(128, 0, 0, arrivals[i], 0, $sformatf(
                       "zeroize, read of 128 beats running, CTRL after %0d beats", arrivals[i]));
    end

    // The lock: the FAULT job is timed first, then the AR goes out that many cycles before
    // ABORT_COUNT showed its abort, and RREADY stays low until the lock is seen, or until
    // the lock's sweep has ended. STATUS is polled from the submission on, so the lock is
    // seen within a few cycles.
    even.n = lkb_bn_sub(even.n, "1");
    env.load_key(even, 1);
    time_job(job(`LKB_JOB_MONTMUL, even, 1, 2), to_record, to_count);
    lkb_report::check(to_count > 0, "sweep_read: the FAULT job was not counted in ABORT_COUNT");
    for (int round = 0; round < 2 * lead.size(); round++) begin
      int i = round / 2;
      bit past_sweep = round % 2 == 1;
      string event_name = "LOCKED was seen";
      string what;
      bit [63:0] pattern[$];
      bit [63:0] data[$];
      bit [1:0] resp[$];
      bit ok;
      bit locked;
      bit read_ok = 0;
      longint unsigned submitted;
      longint unsigned ar_at = 0;
      longint unsigned locked_at = 0;
      if (past_sweep) event_name = "the sweep";
      what = $sformatf(
          "lock, read of 128 beats held, AR %0d cycles before the abort was counted, RREADY after %s",
          lead[i],
          event_name
      );
      env.start(1);
      exact_timing();
      env.write_reg(`LKB_REG_ABORT_THRESH, 1);
      env.load_key(even, 1);
      write_pattern(pattern);
      bad = job(`LKB_JOB_MONTMUL, even, 1, 2);
      prepare(bad);
      env.submit_ok(bad);
      submitted = env.ctl.cycle;
      fork
        begin
          poll_status(32'h4, locked, locked_at);
          lkb_report::check(locked, {what, ": no lock after an abort at threshold 1"});
        end
        begin
          wait_cycles(to_count - lead[i]);
          held_read_open(io_byte(1, 0), 128, ar_at, ok);
          if (ok) begin
            while (locked_at == 0 && env.ctl.cycle < ar_at + 400_000) @(env.ctl.cb);
            if (past_sweep) env.wait_sweep();
            wait_cycles(1 + i * 6);
            held_read_close(128, data, resp, read_ok);
          end else env.axi.read_lock.put();
        end
      join
      lkb_report::check(ok && read_ok, {what, ": AR not taken or read beats missing"});
      $display(
          "%s: AR taken %0d cycles after the submission, lock seen %0d cycles after it (STATUS 0x%08x)",
          what, ar_at - submitted, locked_at - submitted, polled_status);
      if (ok && read_ok && ar_at < locked_at)
        check_read_across(what, pattern, data, resp, 128, locked_at - ar_at);
      else lkb_report::check(0, {what, ": the AR was not taken before the lock, nothing to judge"});
      env.pop_completion();
      env.wait_sweep();
    end
    random_timing();
    env.start();
    env.check_clean("sweep_read");
  endtask

  // Job end against a flush

  // Cycles from the submission's response to the completion interrupt, and to the first
  // ABORT_COUNT read that shows the job's abort (or -1). The job completes as the model says.
  task time_job(lkb_job timed, output int to_record, output int to_count);
    bit [31:0] count_before;
    longint unsigned submitted;
    longint unsigned recorded = 0;
    longint unsigned counted = 0;
    bit done = 0;
    env.read_reg(`LKB_REG_ABORT_COUNT, count_before);
    prepare(timed);
    env.set_int_en(1);
    env.submit_ok(timed);
    submitted = env.ctl.cycle;
    fork
      begin
        int waited = 0;
        while (!env.ctl.cb.irq && waited < 1_000_000) begin
          @(env.ctl.cb);
          waited++;
        end
        recorded = env.ctl.cycle;
        lkb_report::check(env.ctl.cb.irq, {"no completion interrupt: ", timed.describe()});
        done = 1;
      end
      begin
        bit [31:0] count;
        bit [ 1:0] resp;
        do begin
          env.reg_read(`LKB_REG_ABORT_COUNT, count, resp);
          if (count[7:0] != count_before[7:0] && counted == 0) counted = env.ctl.cycle;
        end while (counted == 0 && !(done && env.ctl.cycle > recorded + 20));
      end
    join
    env.pop_completion();
    env.set_int_en(0);
    to_record = int'(recorded - submitted);
    to_count  = counted == 0 ? -1 : int'(counted - submitted);
    $display("timed %s: status %s, record after %0d cycles, ABORT_COUNT seen after %0d",
             timed.describe(), status_name(timed.status), to_record, to_count);
  endtask

  task time_to_record(lkb_job timed, output int to_record);
    int to_count;
    time_job(timed, to_record, to_count);
  endtask

  // One job, and CTRL.ZEROIZE presented offset cycles after the submission's response.
  // Returns the record's status, FLUSH and the change of ABORT_COUNT.
  task zeroize_at(lkb_key key, bit [3:0] opcode, int offset, output bit [7:0] status,
                  output bit [31:0] flush, output int counted, output bit ok);
    lkb_job running = job(opcode, key, 0, 1);
    bit [31:0] count_before;
    bit [31:0] count_after;
    bit [31:0] head0;
    bit [31:0] head1;
    int polls = 0;
    ok = 1;
    env.load_key(key, 0);
    env.read_reg(`LKB_REG_ABORT_COUNT, count_before);
    prepare(running);
    env.submit_ok(running);
    wait_cycles(offset);
    env.write_reg(`LKB_REG_CTRL, 1);
    do begin
      env.read_reg(`LKB_REG_CQ_HEAD0, head0);
      polls++;
    end while (!head0[31] && polls < 100_000);
    env.read_reg(`LKB_REG_CQ_HEAD1, head1);
    env.write_reg(`LKB_REG_CQ_POP, 1);
    status = head0[23:16];
    if (!head0[31] || head0[15:0] != running.tag) begin
      lkb_report::check(0, $sformatf(
                        "zeroize %0d cycles after the submission: CQ_HEAD0 0x%08x, tag 0x%04x expected",
                        offset,
                        head0,
                        running.tag
                        ));
      ok = 0;
    end
    env.expect_reg(`LKB_REG_CQ_HEAD0, 32'h8000_0000, 0, $sformatf(
                   "zeroize %0d cycles after the submission: a second record", offset));
    env.read_reg(`LKB_REG_FLUSH, flush);
    env.read_reg(`LKB_REG_ABORT_COUNT, count_after);
    counted = int'(count_after[7:0]) - int'(count_before[7:0]);
    env.wait_sweep();
    clear_flush();
    env.board.flush();
    env.read_output(1, lkb_env::output_words(key.nbits), $sformatf(
                    "zeroize %0d cycles after the submission", offset));
  endtask

  // Sweeps CTRL.ZEROIZE over the cycles from first to last after the submission. The
  // record and FLUSH must agree in every run: the job's own status with RUNNING 0 and,
  // for an abort, one more in ABORT_COUNT, or CANCEL with RUNNING 1 and no count.
  // Once the job's own status is seen, later runs must see it too, and the window
  // must hold both outcomes.
  task zeroize_window(lkb_key key, bit [3:0] opcode, bit [7:0] own_status, int first, int last,
                      string name);
    bit seen_own = 0;
    bit seen_cancel = 0;
    for (int offset = first; offset <= last; offset++) begin
      bit [7:0] status;
      bit [31:0] flush;
      int counted;
      bit ok;
      string what = $sformatf("%s, zeroize %0d cycles after the submission", name, offset);
      zeroize_at(key, opcode, offset, status, flush, counted, ok);
      $display("%s: record %s, FLUSH 0x%08x, ABORT_COUNT change %0d", what, status_name(status),
               flush, counted);
      if (!ok) continue;
      if (status == own_status) begin
        seen_own = 1;
        lkb_report::check(flush == 32'h8000_0000 && counted == (own_status == `LKB_STAT_OK ? 0 : 1),
                          $sformatf(
                          "%s: record %s with FLUSH 0x%08x and ABORT_COUNT change %0d, expected FLUSH 0x80000000 and change %0d",
                          what,
                          status_name(
                              status
                          ),
                          flush,
                          counted,
                          own_status == `LKB_STAT_OK ? 0 : 1
                          ));
      end else if (status == `LKB_STAT_CANCEL) begin
        seen_cancel = 1;
        lkb_report::check(flush == 32'h8000_0010 && counted == 0, $sformatf(
                          "%s: record CANCEL with FLUSH 0x%08x and ABORT_COUNT change %0d, expected FLUSH 0x80000010 and change 0",
                          what,
                          flush,
                          counted
                          ));
        lkb_report::check(
            !seen_own, $sformatf(
            "%s: CANCEL after a run with an earlier zeroize saw %s", what, status_name(own_status)
            ));
      end else begin
        lkb_report::check(0, $sformatf(
                          "%s: record %s, expected %s or CANCEL",
                          what,
                          status_name(
                              status
                          ),
                          status_name(
                              own_status
                          )
                          ));
      end
    end
    lkb_report::check(seen_own && seen_cancel, $sformatf(
                      "%s: the window %0d to %0d did not cross the job's end (%s seen %0d, CANCEL seen %0d)",
                      name,
                      first,
                      last,
                      status_name(
                          own_status
                      ),
                      seen_own,
                      seen_cancel
                      ));
  endtask

  task test_flush_job_end();
    lkb_key modulus = modulus_key(256, 17);
    int to_record;
    env.start();
    exact_timing();
    env.load_key(modulus, 0);
    time_to_record(job(`LKB_JOB_MONTMUL, modulus, 0, 1), to_record);
    zeroize_window(modulus, `LKB_JOB_MONTMUL, `LKB_STAT_OK, to_record - 16, to_record + 6,
                   "MONTMUL");
    env.expect_reg(`LKB_REG_ABORT_COUNT, 32'hFF, 0, "flush_job_end: ABORT_COUNT");
    random_timing();
  endtask

  task test_flush_abort_end();
    lkb_key even = modulus_key(96, 9);
    int to_record;
    int to_count;
    int first;
    env.start();
    exact_timing();
    even.n = lkb_bn_sub(even.n, "1");
    env.load_key(even, 0);
    time_job(job(`LKB_JOB_MONTMUL, even, 0, 1), to_record, to_count);
    lkb_report::check(to_count >= 0,
                      "flush_abort_end: the FAULT job was not counted in ABORT_COUNT");
    first = (to_count >= 0 && to_count < to_record ? to_count : to_record) - 12;
    zeroize_window(even, `LKB_JOB_MONTMUL, `LKB_STAT_FAULT, first, to_record + 6, "even MONTMUL");
    random_timing();
  endtask

  // An abort at threshold 1 with nothing else queued: the job keeps its abort status, and
  // the lock's flush leaves no CANCEL record behind it, so RUNNING stays 0
  task abort_then_lock(lkb_job bad, int queued_behind, string what);
    bit [31:0] flush;
    bit locked;
    longint unsigned locked_at;
    env.write_reg(`LKB_REG_ABORT_THRESH, 1);
    prepare(bad);
    env.submit_ok(bad);
    for (int i = 0; i < queued_behind; i++) begin
      lkb_job waiting = job(bad.opcode, bad.key, bad.key_slot, int'(bad.io_slot) + 1 + i);
      waiting.a = bad.a;
      env.model.predict(waiting);
      env.submit_ok(waiting);
    end
    env.pop_completion();
    env.board.pending.delete();
    poll_status(32'h4, locked, locked_at);
    lkb_report::check(locked, {what, ": not locked after an abort at threshold 1"});
    env.read_reg(`LKB_REG_FLUSH, flush);
    $display("%s: record %s, FLUSH 0x%08x after the lock", what, status_name(bad.status), flush);
    lkb_report::check(flush == (32'h8000_0000 | 32'(queued_behind)), $sformatf(
                      "%s: FLUSH 0x%08x after the lock, expected 0x%08x (no CANCEL record follows)",
                      what,
                      flush,
                      32'h8000_0000 | 32'(queued_behind)
                      ));
    env.expect_reg(`LKB_REG_ABORT_COUNT, 32'hFF, 1, {what, ": ABORT_COUNT"});
    env.expect_reg(`LKB_REG_CQ_HEAD0, 32'h8000_0000, 0, {what, ": a record after the aborted job's"
                   });
    env.expect_reg(`LKB_REG_INT_STATUS, 32'h2, 2, {what, ": INT_STATUS.LOCK"});
    env.wait_sweep();
    env.board.flush();
    for (int slot = 0; slot < 4; slot++) env.read_output(slot, 2, {what, ", locked"});
  endtask

  task test_flush_abort();
    lkb_key even = modulus_key(128, 9);
    lkb_key signer = key("0256_a");
    lkb_job bad;
    even.n = lkb_bn_sub(even.n, "1");
    signer.dp = lkb_bn_add(signer.dp, "1");

    env.start(1);
    env.load_key(even, 0);
    abort_then_lock(job(`LKB_JOB_MONTMUL, even, 0, 0), 0, "even MONTMUL");

    env.start(1);
    env.load_key(signer, 1);
    bad = crt_job(signer, 1, 1, rand_below(signer.n));
    env.model.predict(bad);
    lkb_report::check(bad.exp_status == `LKB_STAT_VERIFY,
                      "model: dp + 1 does not fail verification");
    abort_then_lock(bad, 0, "RSA_CRT with dp + 1");

    env.start(1);
    env.load_key(signer, 1);
    abort_then_lock(crt_job(signer, 1, 0, rand_below(signer.n)), 2,
                    "RSA_CRT with dp + 1, two jobs queued");

    env.start();
    env.check_clean("flush_abort");
  endtask

  // The job that reaches ABORT_THRESH completes before the engine locks, so no STATUS read
  // may show LOCKED while that job is busy or before its record is in the completion queue
  // LOCKED shows two cycles before the aborted job's record enters the completion queue
  // (interface, abort that reaches ABORT_THRESH). STATUS is polled back to back, so the record
  // must show within those two cycles plus one polling period of the first read with LOCKED.
  task lock_after_record(lkb_job bad, string what);
    localparam int LockToRecord = 2;
    bit [31:0] status;
    bit [31:0] first_locked;
    bit [1:0] resp;
    int polls = 0;
    longint unsigned read_at = env.ctl.cycle;
    longint unsigned period = 0;
    longint unsigned locked_at;
    env.write_reg(`LKB_REG_ABORT_THRESH, 1);
    prepare(bad);
    env.submit_ok(bad);
    do begin
      env.reg_read(`LKB_REG_STATUS, status, resp);
      period  = env.ctl.cycle - read_at;
      read_at = env.ctl.cycle;
      polls++;
    end while (!status[2] && polls < 100_000);
    first_locked = status;
    locked_at = env.ctl.cycle;
    while (status[11:8] == 0 && polls < 100_000) begin
      env.reg_read(`LKB_REG_STATUS, status, resp);
      polls++;
    end
    $display("%s: first STATUS with LOCKED 0x%08x, the record in CQ %0d cycles later", what,
             first_locked, env.ctl.cycle - locked_at);
    lkb_report::check(
        status[2] && status[11:8] == 1 && env.ctl.cycle - locked_at <= LockToRecord + period,
        $sformatf(
        "%s: record in CQ %0d cycles after LOCKED, polled every %0d cycles",
        what,
        env.ctl.cycle - locked_at,
        period
        ));
    env.pop_completion();
    env.wait_sweep();
  endtask

  task test_lock_order();
    lkb_key even = modulus_key(128, 9);
    lkb_key signer = key("0256_a");
    even.n = lkb_bn_sub(even.n, "1");
    signer.dp = lkb_bn_add(signer.dp, "1");
    env.start(1);
    exact_timing();
    env.load_key(even, 0);
    lock_after_record(job(`LKB_JOB_MONTMUL, even, 0, 0), "even MONTMUL");
    env.start(1);
    exact_timing();
    env.load_key(signer, 1);
    lock_after_record(crt_job(signer, 1, 1, rand_below(signer.n)), "RSA_CRT with dp + 1");
    random_timing();
    env.start();
    env.check_clean("lock_order");
  endtask

  // Resets of one cycle

  // rst_n low at exactly one rising edge. The accesses of first_cycle_accesses then go out
  // in the first cycle after it.
  task pulse_reset();
    env.axil.idle();
    env.axi.idle();
    env.ctl.rst_n <= 0;
    @(env.ctl.cb);
    env.ctl.rst_n <= 1;
    env.board.flush();
    env.int_en = 0;
  endtask

  // Accesses presented in the first cycle after reset: a submission (refused), STATUS
  // (SWEEP set), a window write and read (held until the sweep ends, then the write lands
  // and the read returns swept zeros), then CTRL.ZEROIZE (ignored) and ABORT_THRESH
  // (taken) during the sweep
  task first_cycle_accesses(string what);
    bit [1:0] submit_resp;
    bit [1:0] status_resp;
    bit [1:0] ctrl_resp;
    bit [1:0] thresh_resp;
    bit [1:0] late_resp;
    bit [1:0] write_resp;
    bit [31:0] status;
    bit [31:0] late_status;
    bit [63:0] rows[$];
    bit [7:0] strobe[$];
    bit [63:0] data[$];
    bit [1:0] beat_resp[$];
    longint unsigned released = env.ctl.cycle;
    longint unsigned write_done;
    longint unsigned read_done;
    bit ok = 1;
    exact_timing();
    for (int i = 0; i < 4; i++) begin
      rows.push_back(random_row());
      strobe.push_back(8'hFF);
    end
    fork
      begin
        env.reg_write(`LKB_REG_JOB_SUBMIT, 1, submit_resp);
        env.reg_write(`LKB_REG_CTRL, 1, ctrl_resp);
        env.reg_write(`LKB_REG_ABORT_THRESH, 7, thresh_resp);
        env.reg_read(`LKB_REG_STATUS, late_status, late_resp);
      end
      env.reg_read(`LKB_REG_STATUS, status, status_resp);
      begin
        env.axi.write_burst(io_byte(2, 384), rows, strobe, write_resp);
        write_done = env.ctl.cycle;
      end
      begin
        env.axi.read_burst(io_byte(2, 0), 4, data, beat_resp);
        read_done = env.ctl.cycle;
      end
      begin
        @(env.ctl.cb);
        lkb_report::check(env.ctl.cb.rst_n, {what, ": rst_n low for more than one cycle"});
      end
    join_none
    #0;
    wait fork;
    lkb_report::check(
        submit_resp == RESP_SLVERR, $sformatf(
        "%s: submission in the first cycle after reset answered %s", what, resp_name(submit_resp)));
    lkb_report::check(status_resp == RESP_OKAY && status[1] && (status & 32'hF0F5) == 0, $sformatf(
                      "%s: STATUS 0x%08x (%s) in the first cycle after reset, SWEEP alone expected",
                      what,
                      status,
                      resp_name(
                          status_resp
                      )
                      ));
    lkb_report::check(ctrl_resp == RESP_OKAY && thresh_resp == RESP_OKAY && late_status[1],
                      $sformatf(
                      "%s: CTRL %s and ABORT_THRESH %s during the sweep, STATUS 0x%08x after them",
                      what,
                      resp_name(
                          ctrl_resp
                      ),
                      resp_name(
                          thresh_resp
                      ),
                      late_status
                      ));
    lkb_report::check(write_resp == RESP_OKAY, $sformatf(
                      "%s: window write presented in the first cycle after reset answered %s",
                      what,
                      resp_name(
                          write_resp
                      )
                      ));
    foreach (data[i]) if (data[i] != 0 || beat_resp[i] != RESP_OKAY) ok = 0;
    lkb_report::check(
        ok && data.size() == 4, {
        what, ": window read presented in the first cycle after reset: not zero (OKAY)"});
    $display("%s: window write done %0d and read done %0d cycles after reset", what,
             write_done - released, read_done - released);

    check_after_reset(what, rows);
  endtask

  // The state once the sweep after a reset has ended: nothing of before, the rows written
  // in the first cycle, and the registers written during the sweep
  task check_after_reset(string what, bit [63:0] rows[$]);
    word_q_t words;
    bit [1:0] resp[$];
    bit ok = 1;
    env.wait_sweep();
    env.expect_reg(`LKB_REG_STATUS, 32'hF0F7, 0, {what, ": STATUS after the sweep"});
    env.expect_reg(`LKB_REG_FLUSH, 32'hFFFF_FFFF, 0, {what, ": FLUSH (ZEROIZE during the sweep)"});
    env.expect_reg(`LKB_REG_CQ_HEAD0, 32'hFFFF_FFFF, 0, {what, ": CQ_HEAD0"});
    env.expect_reg(`LKB_REG_INT_STATUS, 32'hFFFF_FFFF, 0, {what, ": INT_STATUS"});
    env.expect_reg(`LKB_REG_ABORT_THRESH, 32'hFFFF_FFFF, 7, {
                   what, ": ABORT_THRESH written during the sweep"});
    env.check_clean(what);
    env.window_read(lkb_env::io_base(2) + 384, 8, words, resp);
    foreach (rows[i])
      if (words[2*i] != rows[i][31:0] || words[2*i+1] != rows[i][63:32] || resp[2*i] != RESP_OKAY)
        ok = 0;
    lkb_report::check(ok, {what, ": rows written in the first cycle after reset not read back"});
    for (int slot = 0; slot < 4; slot++) env.read_output(slot, 4, {what, ", after the sweep"});
    check_inputs_zero(1, 8);
    expect_rows_zero(lkb_env::io_base(3) + 384, 64, {what, ", unused words of I/O slot 3"});
    env.write_reg(`LKB_REG_ABORT_THRESH, 255);
  endtask

  // Jobs of every kind after a reset, against the model
  task jobs_after_reset(string what);
    lkb_key modulus = modulus_key(env.max_bits - 7, 70);
    lkb_key signer = key("0064_a");
    lkb_job batch[$];
    random_timing();
    env.load_key(modulus, 0);
    env.load_key(signer, 1);
    batch.push_back(job(`LKB_JOB_MONTMUL, modulus, 0, 0));
    batch.push_back(job(`LKB_JOB_MODEXP, modulus, 0, 1));
    batch.push_back(crt_job(signer, 1, 3, rand_below(signer.n)));
    env.run_batch(batch);
    env.check_clean({what, ", jobs after the reset"});
  endtask

  // Agents killed in mid-transfer may hold their locks
  function void release_agents();
    env.axi.write_lock  = new(1);
    env.axi.read_lock   = new(1);
    env.axil.write_lock = new(1);
    env.axil.read_lock  = new(1);
  endfunction

  task test_short_reset();
    string what = "reset of one cycle from power-up";
    pulse_reset();
    first_cycle_accesses(what);
    jobs_after_reset(what);
  endtask

  // A job running and one queued, window bursts and register reads in flight, then a reset
  // of one cycle at a random point
  task test_short_reset_busy();
    lkb_key long_key = modulus_key(env.max_bits, 32 * env.max_words + 64);
    lkb_key signer = key("0256_a");
    env.start();
    for (int round = 0; round < 4; round++) begin
      string what = $sformatf("reset of one cycle in mid-traffic, round %0d", round);
      int traffic_cycles = $urandom_range(5, 600);
      bit [7:0] in_flight;
      lkb_job running;
      lkb_job queued;
      random_timing();
      env.load_key(long_key, 0);
      env.load_key(signer, 1);
      running = round % 2 == 0 ? job(`LKB_JOB_MODEXP, long_key, 0, 1) :
          crt_job(signer, 1, 1, rand_below(signer.n));
      queued = job(`LKB_JOB_MONTMUL, long_key, 0, 0);
      prepare(running);
      prepare(queued);
      env.submit_ok(running);
      env.submit_ok(queued);
      wait_busy();
      fork
        begin
          fork
            forever begin
              bit [63:0] data[$];
              bit [7:0] strobe[$];
              bit [1:0] resp;
              int beats = $urandom_range(1, 16);
              for (int i = 0; i < beats; i++) begin
                data.push_back(random_row());
                strobe.push_back(8'hFF);
              end
              env.axi.write_burst(io_byte(3, 384 + 2 * $urandom_range(0, 40)), data, strobe, resp);
            end
            forever begin
              bit [63:0] data[$];
              bit [ 1:0] resp[$];
              env.axi.read_burst(io_byte(1, 2 * $urandom_range(0, 40)), $urandom_range(1, 16), data,
                                 resp);
            end
            forever begin
              bit [31:0] status;
              bit [ 1:0] resp;
              env.reg_read(`LKB_REG_STATUS, status, resp);
            end
            wait_cycles(traffic_cycles);
          join_any
          disable fork;
        end
      join
      in_flight = {
        env.axi.vif.awvalid,
        env.axi.vif.wvalid,
        env.axi.vif.bready,
        env.axi.vif.arvalid,
        env.axi.vif.rready,
        env.axil.vif.arvalid,
        env.axil.vif.rready,
        1'b0
      };
      $display(
          "%s: reset at cycle %0d, %0d cycles into the traffic, AW W B AR R valid or ready %05b, AXI4-Lite AR R %02b",
          what, env.ctl.cycle, traffic_cycles, in_flight[7:3], in_flight[2:1]);
      release_agents();
      pulse_reset();
      first_cycle_accesses(what);
      jobs_after_reset(what);
    end
  endtask

  task run(string name);
    case (name)
      "sweep_write_zeroize": test_sweep_write_zeroize();
      "sweep_write_lock": test_sweep_write_lock();
      "sweep_read": test_sweep_read();
      "flush_abort": test_flush_abort();
      "flush_job_end": test_flush_job_end();
      "flush_abort_end": test_flush_abort_end();
      "lock_order": test_lock_order();
      "short_reset": test_short_reset();
      "short_reset_busy": test_short_reset_busy();
      default: super.run(name);
    endcase
  endtask
endclass
