// Tests, selected with +TEST=name

class lkb_tests;
  lkb_env env;
  string cases_dir;
  int unsigned next_tag = 'h100;

  function new(lkb_env env, string cases_dir);
    this.env = env;
    this.cases_dir = cases_dir;
  endfunction

  // Building blocks

  function lkb_key key(string name);
    lkb_key loaded = new();
    string  path = {cases_dir, "/key_", name, ".txt"};
    lkb_report::check(loaded.load(path), {"key file missing or unreadable: ", path});
    loaded.name = name;
    return loaded;
  endfunction

  function lkb_key modulus_key(int nbits, int ebits);
    lkb_key made = new();
    made.make_modulus(nbits, ebits);
    return made;
  endfunction

  function lkb_job job(bit [3:0] opcode, lkb_key key, bit key_slot, int io_slot);
    lkb_job made = new();
    made.opcode = opcode;
    made.tag = 16'(next_tag++);
    made.input_kind = 0;
    made.io_slot = 2'(io_slot);
    made.use_key(key, key_slot);
    made.fill_inputs();
    return made;
  endfunction

  function lkb_job crt_job(lkb_key key, bit key_slot, int io_slot, string message);
    lkb_job made = job(`LKB_JOB_RSA_CRT, key, key_slot, io_slot);
    made.a = message;
    return made;
  endfunction

  task run_key(lkb_key key, bit key_slot, int io_slot, string message);
    env.load_key(key, key_slot);
    env.run_one(crt_job(key, key_slot, io_slot, message));
  endtask

  task wait_busy();
    bit [31:0] status;
    int polls = 0;
    do begin
      env.read_reg(`LKB_REG_STATUS, status);
      polls++;
    end while (!status[0] && polls < 1000);
    lkb_report::check(status[0], "job never started (STATUS.BUSY)");
  endtask

  task target(string name, longint unsigned value, longint unsigned limit);
    $display("target %s %s: %0d cycles (limit %0d) %s", lkb_report::target_name, name, value,
             limit, value <= limit ? "met" : "MISSED");
    lkb_report::check(value <= limit, $sformatf(
                      "target %s: %0d cycles over the limit of %0d", name, value, limit));
  endtask

  // Same check, for subclasses where target names a fault target
  task cycle_target(string name, longint unsigned value, longint unsigned limit);
    target(name, value, limit);
  endtask

  // A target counts only on a job that completed OK
  task unmeasured(string name, lkb_job failed);
    $display("target %s %s: not measured, the job ended with status 0x%02x",
             lkb_report::target_name, name, failed.status);
    lkb_report::check(0, $sformatf("target %s not measured", name));
  endtask

  // Model against Python's pow, through the key files and vectors

  task test_model();
    string names[$] = '{
        "0006",
        "0064",
        "0095",
        "0160",
        "0256",
        "0384",
        "0512",
        "1024",
        "1056",
        "2048",
        "2080",
        "4096"
    };
    int fd;
    string line;
    foreach (names[i]) begin
      foreach (names[j]) begin
        lkb_key loaded;
        lkb_job signing;
        string  variant = j == 0 ? "_a" : "_b";
        if (j > 1) break;
        loaded  = key({names[i], variant});
        signing = crt_job(loaded, 0, 0, loaded.m);
        env.model.predict(signing);
        lkb_report::check(signing.exp_status == `LKB_STAT_OK && lkb_bn_cmp(
                          signing.exp_result, loaded.s) == 0, {
                          "model CRT signature differs from pow, key ", loaded.name});
        loaded.blind(64);
        signing = crt_job(loaded, 0, 0, loaded.m);
        env.model.predict(signing);
        lkb_report::check(
            lkb_bn_cmp(signing.exp_result, loaded.s) == 0, {
            "model CRT signature with blinded exponents differs from pow, key ", loaded.name});
        loaded.dp = lkb_bn_add(loaded.dp, "2");
        signing   = crt_job(loaded, 0, 0, loaded.m);
        env.model.predict(signing);
        lkb_report::check(signing.exp_status == `LKB_STAT_VERIFY, {
                          "model misses a bad dp, key ", loaded.name});
      end
    end
    fd = $fopen({cases_dir, "/model_vectors.txt"}, "r");
    lkb_report::check(fd != 0, "model_vectors.txt missing");
    if (fd == 0) return;
    while ($fgets(
        line, fd
    ) > 0) begin
      string kind;
      string x;
      string y;
      string n;
      string expected;
      int bits;
      if (line[0] == "#") continue;
      if ($sscanf(line, "%s %d %s %s %s %s", kind, bits, x, y, n, expected) != 6) begin
        lkb_report::check(0, {"unparsed vector line: ", line});
        continue;
      end
      if (kind == "montmul") begin
        lkb_report::check(lkb_bn_cmp(lkb_bn_montmul(x, y, n, words_of(bits)), expected) == 0,
                          $sformatf("model MONTMUL differs from pow at %0d bits", bits));
      end else begin
        lkb_report::check(lkb_bn_cmp(lkb_bn_modexp(x, y, n), expected) == 0, $sformatf(
                          "model MODEXP differs from pow at %0d bits", bits));
      end
    end
    $fclose(fd);
  endtask

  // Registers at reset and the register access rules

  task test_regs();
    bit [31:0] data;
    bit [ 1:0] resp;
    bit [ 7:0] unmapped [$] = '{8'h18, 8'h1C, 8'h34, 8'h3C, 8'h4C, 8'h6C, 8'h80, 8'hFC};
    bit [ 7:0] read_only[$];
    read_only.push_back(`LKB_REG_ID);
    read_only.push_back(`LKB_REG_STATUS);
    read_only.push_back(`LKB_REG_CQ_HEAD0);
    read_only.push_back(`LKB_REG_CQ_HEAD1);
    read_only.push_back(`LKB_REG_ABORT_COUNT);
    read_only.push_back(`LKB_REG_CYC_JOB);
    read_only.push_back(`LKB_REG_ELOG_STATUS);
    env.start(1);
    env.expect_reg(`LKB_REG_ID, 32'hFFFF_FFFF, `LKB_ID_VALUE, "ID");
    env.expect_reg(`LKB_REG_STATUS, 32'hFFFF, 0, "STATUS after the sweep");
    env.expect_reg(`LKB_REG_INT_EN, 32'hFFFF_FFFF, 0, "INT_EN reset");
    env.expect_reg(`LKB_REG_INT_STATUS, 32'hFFFF_FFFF, 0, "INT_STATUS reset");
    env.expect_reg(`LKB_REG_FLUSH, 32'hFFFF_FFFF, 0, "FLUSH reset");
    env.expect_reg(`LKB_REG_CQ_HEAD0, 32'hFFFF_FFFF, 0, "CQ_HEAD0 reset");
    env.expect_reg(`LKB_REG_CQ_HEAD1, 32'hFFFF_FFFF, 0, "CQ_HEAD1 reset");
    env.expect_reg(`LKB_REG_ABORT_THRESH, 32'hFFFF_FFFF, 4, "ABORT_THRESH reset");
    env.expect_reg(`LKB_REG_CYC_JOB, 32'hFFFF_FFFF, 0, "CYC_JOB reset");
    env.expect_reg(`LKB_REG_CYC_MUL, 32'hFFFF_FFFF, 0, "CYC_MUL reset");
    env.expect_reg(`LKB_REG_ELOG_DATA0, 32'hFFFF_FFFF, 0, "ELOG_DATA0 past COUNT");
    env.expect_reg(`LKB_REG_ELOG_DATA1, 32'hFFFF_FFFF, 0, "ELOG_DATA1 past COUNT");
    for (int i = 0; i < 4; i++)
      env.expect_reg(8'(`LKB_REG_JOB_DESC0 + 4 * i), 32'hFFFF_FFFF, 0, "JOB_DESC reset");
    env.check_clean("reset values");

    // Unmapped offsets
    foreach (unmapped[i]) begin
      env.reg_read(unmapped[i], data, resp);
      lkb_report::check(resp == RESP_SLVERR && data == 0, $sformatf(
                        "read of unmapped 0x%02x: resp %0d data 0x%08x", unmapped[i], resp, data));
      env.reg_write(unmapped[i], 32'hFFFF_FFFF, resp);
      lkb_report::check(resp == RESP_SLVERR, $sformatf(
                        "write of unmapped 0x%02x: resp %0d", unmapped[i], resp));
    end

    // Read-only registers refuse writes and keep their value
    foreach (read_only[i]) begin
      env.reg_write(read_only[i], 32'h5A5A_5A5A, resp);
      lkb_report::check(resp == RESP_SLVERR, $sformatf(
                        "write of read-only 0x%02x: resp %0d", read_only[i], resp));
    end
    env.expect_reg(`LKB_REG_ID, 32'hFFFF_FFFF, `LKB_ID_VALUE, "ID after a write");

    // Partial strobes change nothing
    env.axil.write(`LKB_REG_INT_EN, 32'h3, resp, 4'h1);
    lkb_report::check(resp == RESP_SLVERR, "INT_EN write with a partial strobe accepted");
    env.axil.write(`LKB_REG_JOB_DESC1, 32'h0ABC, resp, 4'h3);
    lkb_report::check(resp == RESP_SLVERR, "JOB_DESC1 write with a partial strobe accepted");
    env.expect_reg(`LKB_REG_INT_EN, 32'hFFFF_FFFF, 0, "INT_EN after a partial-strobe write");
    env.expect_reg(`LKB_REG_JOB_DESC1, 32'hFFFF_FFFF, 0, "JOB_DESC1 after a partial-strobe write");

    // Read-write fields
    env.write_reg(`LKB_REG_JOB_DESC0, 32'hBEEF_0063);
    env.expect_reg(`LKB_REG_JOB_DESC0, 32'hFFFF_007F, 32'hBEEF_0063, "JOB_DESC0 readback");
    env.write_reg(`LKB_REG_JOB_DESC2, 32'h0123_0456);
    env.expect_reg(`LKB_REG_JOB_DESC2, 32'h1FFF_1FFF, 32'h0123_0456, "JOB_DESC2 readback");
    env.write_reg(`LKB_REG_ELOG_SEL, 32'h7);
    env.expect_reg(`LKB_REG_ELOG_SEL, 32'hF, 7, "ELOG_SEL readback");
    env.expect_reg(`LKB_REG_ELOG_DATA0, 32'hFFFF_FFFF, 0, "ELOG_DATA0 of an empty entry");

    // ABORT_THRESH refuses zero
    env.reg_write(`LKB_REG_ABORT_THRESH, 0, resp);
    lkb_report::check(resp == RESP_SLVERR, "ABORT_THRESH = 0 accepted");
    env.expect_reg(`LKB_REG_ABORT_THRESH, 32'hFF, 4, "ABORT_THRESH after writing 0");
    env.write_reg(`LKB_REG_ABORT_THRESH, 9);
    env.expect_reg(`LKB_REG_ABORT_THRESH, 32'hFF, 9, "ABORT_THRESH readback");
    env.write_reg(`LKB_REG_ABORT_THRESH, 4);

    // Empty completion queue
    env.reg_write(`LKB_REG_CQ_POP, 1, resp);
    lkb_report::check(resp == RESP_SLVERR, "CQ_POP on an empty queue accepted");

    // INT_STATUS.CQ ignores writes
    env.write_reg(`LKB_REG_INT_STATUS, 32'h1);
    env.expect_reg(`LKB_REG_INT_STATUS, 32'h3, 0, "INT_STATUS after writing CQ");
  endtask

  // RSA_CRT end to end on every key of the build

  task test_crt(string names[$], int blind_bits);
    env.start();
    foreach (names[i]) begin
      lkb_key first = key({names[i], "_a"});
      lkb_key second = key({names[i], "_b"});
      if (blind_bits > 0) begin
        first.blind(blind_bits);
        second.blind(blind_bits);
      end
      run_key(first, 1'(i % 2), i % 4, first.m);
      run_key(second, 1'((i + 1) % 2), (i + 1) % 4, rand_below(second.n));
    end
    env.check_clean("RSA_CRT");
  endtask

  task test_rsa_target(string name, string key_name, longint unsigned limit);
    lkb_key first = key({key_name, "_a"});
    lkb_key second = key({key_name, "_b"});
    lkb_job signing;
    env.start();
    first.blind(64);
    second.blind(64);
    env.load_key(first, 0);
    signing = crt_job(first, 0, 0, first.m);
    env.run_one(signing);
    if (signing.status == `LKB_STAT_OK) target(name, longint'(signing.cycles), limit);
    else unmeasured(name, signing);

    // Same lengths, other values: same count (long runs only)
    if ($test$plusargs("LONG")) begin
      env.load_key(second, 1);
      env.run_one(crt_job(second, 1, 1, rand_below(second.n)));
    end
    env.check_clean(name);
  endtask

  // MONTMUL and MODEXP at the shortest and longest lengths

  task test_lengths();
    int widest = env.max_bits;
    int lengths[$] = '{2, 31, 32, 33, widest - 1, widest};
    bit long_runs = $test$plusargs("LONG");
    env.start();
    foreach (lengths[i]) begin
      int s = words_of(lengths[i]);
      lkb_key shortest = modulus_key(lengths[i], 1);
      lkb_key longest = modulus_key(lengths[i], 32 * s + 64);
      env.load_key(shortest, 0);
      env.load_key(longest, 1);
      env.run_one(job(`LKB_JOB_MONTMUL, shortest, 0, 0));
      env.run_one(job(`LKB_JOB_MODEXP, shortest, 0, 1));
      if (lengths[i] <= 64 || (lengths[i] == widest && (env.max_words <= 16 || long_runs)))
        env.run_one(job(`LKB_JOB_MODEXP, longest, 1, 2));
    end
    env.check_clean("lengths");
  endtask

  // Operand corners, exponent lengths and invalid descriptors

  task test_corners(string crt_names[$]);
    lkb_key modulus = modulus_key(env.max_bits - 40, 61);
    lkb_job batch[$];
    env.start();
    env.load_key(modulus, 0);

    // Base and operands 0, 1 and N-1
    for (int kind = 5; kind <= 7; kind++) begin
      lkb_job exp_job = job(`LKB_JOB_MODEXP, modulus, 0, kind - 5);
      lkb_job mul_job = job(`LKB_JOB_MONTMUL, modulus, 0, 3);
      exp_job.input_kind = 3'(kind);
      exp_job.fill_inputs();
      mul_job.input_kind = 3'(kind);
      mul_job.fill_inputs();
      batch.delete();
      batch.push_back(exp_job);
      batch.push_back(mul_job);
      env.run_batch(batch);
    end

    // Base above N, and a zero exponent
    begin
      lkb_job high = job(`LKB_JOB_MODEXP, modulus, 0, 1);
      lkb_key zero_exponent = modulus.copy();
      high.a = rand_bits(32 * words_of(modulus.nbits), 1);
      env.run_one(high);
      zero_exponent.e = "0";
      zero_exponent.ebits = 5;
      env.load_key(zero_exponent, 1);
      env.run_one(job(`LKB_JOB_MODEXP, zero_exponent, 1, 2));
    end

    // Messages 0, 1, N-1, N and 2^NBITS-1, both prime orders, dp and dq blinded
    foreach (crt_names[i]) begin
      lkb_key above = key({crt_names[i], "_a"});
      lkb_key below = key({crt_names[i], "_b"});
      string messages[$];
      above.blind(64);
      below.blind(64);
      messages = '{"0", "1", lkb_bn_sub(above.n, "1"), above.n, all_ones(above.nbits)};
      env.load_key(above, 0);
      env.load_key(below, 1);
      batch.delete();
      foreach (messages[m]) begin
        batch.push_back(crt_job(m % 2 != 0 ? below : above, 1'(m % 2), m % 4, messages[m]));
        if (batch.size() == 4) begin
          env.run_batch(batch);
          batch.delete();
        end
      end
      if (batch.size() != 0) env.run_batch(batch);
    end

    test_invalid(crt_names[0]);
    env.check_clean("corners");
  endtask

  task test_invalid(string crt_name);
    lkb_key signer = key({crt_name, "_a"});
    lkb_key modulus = modulus_key(64, 17);
    lkb_job bad[$];
    lkb_job opened;
    env.load_key(signer, 0);
    env.load_key(modulus, 1);

    // An open region must close when an invalid job names its slot
    opened = job(`LKB_JOB_MONTMUL, modulus, 1, 0);
    env.run_one(opened);
    for (int i = 0; i < 15; i++) begin
      lkb_job broken = i < 7 ? job(
          `LKB_JOB_MODEXP, modulus, 1, i % 4
      ) : crt_job(
          signer, 0, i % 4, "5"
      );
      case (i)
        0:  broken.opcode = 0;
        1:  broken.opcode = 4;
        2:  broken.opcode = 15;
        3:  broken.nbits = 1;
        4:  broken.nbits = 4097;
        5:  broken.ebits = 0;
        6:  broken.ebits = 32 * words_of(broken.nbits) + 65;
        7:  broken.qbits = broken.pbits + 1;
        8:  broken.nbits = broken.pbits + broken.qbits + 1;
        9:  broken.nbits = broken.pbits + broken.qbits - 2;
        10: broken.dbits = 0;
        11: broken.dbits = broken.pbits + 65;
        12: broken.ebits = 1;
        13: broken.ebits = 65;
        default: begin
          broken.pbits = 1;
          broken.qbits = 1;
        end
      endcase
      bad.push_back(broken);
      if (bad.size() == 4) begin
        env.run_batch(bad);
        bad.delete();
      end
    end
    if (bad.size() != 0) env.run_batch(bad);
  endtask

  // Constrained-random jobs in batches of one to four

  task test_random(int job_count, string crt_names[$]);
    int done = 0;
    env.start();
    while (done < job_count) begin
      lkb_key keys[2];
      lkb_job batch[$];
      int size = $urandom_range(1, 4);
      int slots[$] = '{0, 1, 2, 3};
      slots.shuffle();
      for (int k = 0; k < 2; k++) begin
        if ($urandom_range(2) == 0) begin
          keys[k] = key({crt_names[$urandom_range(crt_names.size()-1)],
                         $urandom_range(1) != 0 ? "_a" : "_b"});
          if ($urandom_range(1) != 0) keys[k].blind($urandom_range(1, 64));
        end else begin
          lkb_key_spec spec = new();
          spec.max_bits = env.max_bits;
          lkb_report::check(spec.randomize() == 1, "key spec randomize failed");
          keys[k] = modulus_key(spec.nbits, spec.ebits);
        end
        env.load_key(keys[k], k[0]);
      end
      for (int i = 0; i < size; i++) begin
        lkb_job made = new();
        bit slot = 1'($urandom);
        lkb_report::check(made.randomize() == 1, "job randomize failed");
        made.io_slot = 2'(slots[i]);
        made.use_key(keys[slot], slot);
        made.fill_inputs();
        batch.push_back(made);
      end
      if (1'($urandom_range(1)) != env.int_en[0]) env.set_int_en({31'd0, ~env.int_en[0]});
      env.axil.stall_percent = $urandom_range(0, 60);
      env.axi.stall_percent  = $urandom_range(0, 60);
      env.run_batch(batch);
      done += size;
    end
    env.check_clean("random");
  endtask

  // Job queue full with no completions read, then every record in order

  task test_queue();
    lkb_key modulus = modulus_key(64, 33);
    lkb_job jobs[$];
    bit [31:0] status;
    bit [1:0] resp;
    int accepted = 0;
    int refused = 0;
    env.start();
    env.load_key(modulus, 0);
    for (int slot = 0; slot < 4; slot++) begin
      lkb_job template = job(`LKB_JOB_MODEXP, modulus, 0, slot);
      env.model.predict(template);
      env.load_inputs(template);
      jobs.push_back(template);
    end

    // Submit until refused
    while (refused == 0 && accepted < 24) begin
      lkb_job copy = job(`LKB_JOB_MODEXP, modulus, 0, accepted % 4);
      copy.a = jobs[accepted%4].a;
      env.model.predict(copy);
      env.submit(copy, resp);
      if (resp == RESP_OKAY) accepted++;
      else refused++;
    end
    lkb_report::check(refused == 1 && accepted >= 8 && accepted <= 16, $sformatf(
                      "queue filled after %0d submissions (8 to 16 expected)", accepted));

    // Let everything that can run finish
    for (int polls = 0; polls < 100000; polls++) begin
      env.read_reg(`LKB_REG_STATUS, status);
      if (!status[0] && status[11:8] == 8) break;
    end
    lkb_report::check(status[11:8] == 8 && !status[0] && status[7:4] == 4'(accepted - 8), $sformatf(
                      "STATUS 0x%08x with %0d jobs accepted: CQ_LEVEL 8, JQ_LEVEL %0d, BUSY 0 expected",
                      status,
                      accepted,
                      accepted - 8
                      ));
    if (status[7:4] == 8) begin
      env.submit(job(`LKB_JOB_MODEXP, modulus, 0, 0), resp);
      lkb_report::check(resp == RESP_SLVERR, "submit to a full job queue accepted");
    end

    // Every record once, in order
    env.set_int_en(0);
    for (int i = 0; i < accepted; i++) env.pop_completion();
    env.expect_reg(`LKB_REG_CQ_HEAD0, 32'h8000_0000, 0, "CQ_HEAD0.VALID after the last pop");
    env.reg_write(`LKB_REG_CQ_POP, 1, resp);
    lkb_report::check(resp == RESP_SLVERR, "CQ_POP after the last record accepted");
    for (int slot = 0; slot < 4; slot++) env.read_output(slot, 2, "after the queue drained");
    env.check_clean("queue");
  endtask

  // Zeroize in mid-job with a full job queue

  task test_zeroize();
    lkb_key long_key = modulus_key(env.max_bits, 32 * env.max_words + 64);
    lkb_key short_key = modulus_key(64, 8);
    lkb_job first;
    lkb_job done_job;
    bit [31:0] head0;
    bit [31:0] head1;
    bit [31:0] flush;
    bit [1:0] resp;
    int queued = 0;
    env.start();
    env.load_key(short_key, 1);
    env.load_key(long_key, 0);

    // A finished job whose record stays unread
    done_job = job(`LKB_JOB_MONTMUL, short_key, 1, 3);
    env.model.predict(done_job);
    env.load_inputs(done_job);
    env.submit_ok(done_job);
    env.wait_completion(head0, head1);
    env.read_output(3, 2, "before the zeroize");

    // One job running, eight queued
    first = job(`LKB_JOB_MODEXP, long_key, 0, 0);
    env.model.predict(first);
    env.load_inputs(first);
    env.submit_ok(first);
    wait_busy();
    for (int i = 0; i < 9; i++) begin
      lkb_job queued_job = job(`LKB_JOB_MODEXP, long_key, 0, i % 3);
      queued_job.a = first.a;
      env.model.predict(queued_job);
      env.submit(queued_job, resp);
      if (resp == RESP_OKAY) queued++;
    end
    lkb_report::check(queued == 8, $sformatf(
                      "%0d jobs queued behind a running one, 8 expected", queued));
    env.expect_reg(`LKB_REG_STATUS, 32'h1, 1, "BUSY before the zeroize");

    env.write_reg(`LKB_REG_CTRL, 1);
    env.expect_reg(`LKB_REG_STATUS, 32'h2, 32'h2, "SWEEP after the zeroize");
    env.reg_write(`LKB_REG_JOB_SUBMIT, 1, resp);
    lkb_report::check(resp == RESP_SLVERR, "submit during the zeroize sweep accepted");

    // The records: the old one, then the cancelled job; the queued jobs are gone
    env.board.pending[1].exp_status = `LKB_STAT_CANCEL;
    while (env.board.pending.size() > 2) void'(env.board.pending.pop_back());
    env.pop_completion();
    env.pop_completion();
    env.board.flush();
    env.expect_reg(`LKB_REG_CQ_HEAD0, 32'h8000_0000, 0, "CQ after the two records");
    env.read_reg(`LKB_REG_FLUSH, flush);
    lkb_report::check(flush[31] && flush[4] && flush[3:0] == 4'(queued), $sformatf(
                      "FLUSH 0x%08x after a zeroize with %0d queued and one running", flush, queued
                      ));
    env.write_reg(`LKB_REG_FLUSH, 32'h8000_0000);
    env.expect_reg(`LKB_REG_FLUSH, 32'hFFFF_FFFF, 0, "FLUSH after clearing");

    // Regions closed and working memory swept
    env.wait_sweep();
    env.expect_reg(`LKB_REG_STATUS, 32'hF0F7, 0, "STATUS after the zeroize sweep");
    for (int slot = 0; slot < 4; slot++) env.read_output(slot, 2, "after the zeroize");
    check_inputs_zero(3, 4);

    // And the engine works again
    env.load_key(short_key, 1);
    env.run_one(job(`LKB_JOB_MONTMUL, short_key, 1, 2));
    expect_no_abort("zeroize");
  endtask

  task check_inputs_zero(int slot, int count);
    word_q_t words;
    bit [1:0] resp[$];
    bit ok = 1;
    env.window_read(lkb_env::io_base(slot), count, words, resp);
    foreach (words[i]) if (words[i] != 0 || resp[i] != RESP_OKAY) ok = 0;
    lkb_report::check(ok, $sformatf(
                      "input words of I/O slot %0d not zero (OKAY) after the sweep", slot));
  endtask

  task expect_no_abort(string where);
    env.expect_reg(`LKB_REG_ABORT_COUNT, 32'hFF, 0, {where, ": ABORT_COUNT"});
    env.expect_reg(`LKB_REG_ECC_UNCORR, 32'hFFFF_FFFF, 0, {where, ": ECC_UNCORR"});
    env.expect_reg(`LKB_REG_RETIRED, 32'hFFFF_FFFF, 0, {where, ": RETIRED"});
  endtask

  // Reset in mid-job, then accesses in the first cycle after reset and after the sweep

  task test_reset();
    lkb_key long_key = modulus_key(env.max_bits, 32 * env.max_words + 64);
    lkb_key short_key = modulus_key(64, 8);
    lkb_job invalid;
    longint unsigned released;
    longint unsigned accepted_at;
    bit [1:0] submit_resp;
    bit [31:0] status;
    word_q_t words;
    bit [1:0] resp[$];
    bit [1:0] spam_resp;
    int refused = 0;
    env.start();
    env.load_key(short_key, 1);
    env.load_key(long_key, 0);
    env.run_one(job(`LKB_JOB_MONTMUL, short_key, 1, 0));
    env.read_output(0, 2, "before the reset");
    begin
      lkb_job running = job(`LKB_JOB_MODEXP, long_key, 0, 1);
      env.model.predict(running);
      env.load_inputs(running);
      env.submit_ok(running);
    end
    wait_busy();
    repeat ($urandom_range(10, 400)) @(env.ctl.cb);

    // Reset, and every access presented in the first cycle after it
    env.axil.idle();
    env.axi.idle();
    env.ctl.rst_n <= 0;
    repeat (4) @(env.ctl.cb);
    env.board.flush();
    env.int_en = 0;
    env.axil.stall_percent = 0;
    env.axi.stall_percent = 0;
    env.ctl.rst_n <= 1;
    released = env.ctl.cycle + 1;
    fork
      env.reg_write(`LKB_REG_JOB_SUBMIT, 1, submit_resp);
      env.reg_read(`LKB_REG_STATUS, status, spam_resp);
      begin
        bit [63:0] data[$];
        bit [1:0] beat_resp[$];
        env.axi.read_burst(16'(4 * lkb_env::io_base(1)), 2, data, beat_resp);
        accepted_at = env.ctl.cycle;
        words.delete();
        foreach (data[i]) begin
          words.push_back(data[i][31:0]);
          words.push_back(data[i][63:32]);
          resp.push_back(beat_resp[i]);
        end
      end
    join_none
    #0;
    wait fork;
    lkb_report::check(submit_resp == RESP_SLVERR, "submit in the first cycle after reset accepted");
    lkb_report::check(status[1], $sformatf(
                      "STATUS 0x%08x read in the first cycle after reset: SWEEP clear", status));
    lkb_report::check(accepted_at >= released + 2048, $sformatf(
                      "window read presented after reset completed %0d cycles later, during the sweep",
                      accepted_at - released
                      ));
    begin
      bit ok = 1;
      foreach (words[i]) if (words[i] != 0) ok = 0;
      foreach (resp[i]) if (resp[i] != RESP_OKAY) ok = 0;
      lkb_report::check(ok, "input words not zero (OKAY) after the sweep that follows reset");
    end

    // Submissions across the end of the sweep: refused until it ends, then exactly one
    env.reset();
    invalid = job(`LKB_JOB_MONTMUL, short_key, 1, 2);
    invalid.opcode = 0;
    env.model.predict(invalid);
    for (int i = 0; i < 4; i++)
      env.write_reg(8'(`LKB_REG_JOB_DESC0 + 4 * i), invalid.descriptor(i));
    do begin
      env.reg_write(`LKB_REG_JOB_SUBMIT, 1, spam_resp);
      if (spam_resp != RESP_OKAY) refused++;
    end while (spam_resp != RESP_OKAY && refused < 5000);
    env.board.submitted(invalid);
    lkb_report::check(
        refused > 0 && spam_resp == RESP_OKAY, $sformatf(
        "submissions across the sweep end: %0d refused, last resp %0d", refused, spam_resp));
    env.pop_completion();
    env.expect_reg(`LKB_REG_CQ_HEAD0, 32'h8000_0000, 0, "one record for one accepted submission");
    env.axil.stall_percent = 30;
    env.axi.stall_percent  = 25;

    // Nothing of the job before the reset survives
    env.expect_reg(`LKB_REG_STATUS, 32'hF0F7, 0, "STATUS after reset");
    for (int slot = 0; slot < 4; slot++) env.read_output(slot, 2, "after reset");
    check_inputs_zero(1, 8);
    env.load_key(short_key, 1);
    env.run_one(job(`LKB_JOB_MONTMUL, short_key, 1, 3));
    env.check_clean("reset");
  endtask

  // Interrupt level against INT_EN and the completion queue

  task check_irq(bit expected, string what);
    repeat (3) @(env.ctl.cb);
    lkb_report::check(env.ctl.cb.irq == expected, $sformatf(
                      "irq %0d, expected %0d: %s", env.ctl.cb.irq, expected, what));
  endtask

  task test_irq();
    lkb_key modulus = modulus_key(96, 20);
    lkb_job first;
    lkb_job second;
    bit [31:0] head0;
    bit [31:0] head1;
    bit seen_high = 0;
    bit both_done = 0;
    env.start();
    env.load_key(modulus, 0);
    check_irq(0, "after reset");

    // Disabled: completions do not raise it
    first  = job(`LKB_JOB_MODEXP, modulus, 0, 0);
    second = job(`LKB_JOB_MONTMUL, modulus, 0, 1);
    env.model.predict(first);
    env.model.predict(second);
    env.load_inputs(first);
    env.load_inputs(second);
    fork
      begin
        env.submit_ok(first);
        env.submit_ok(second);
        do env.read_reg(`LKB_REG_STATUS, head0); while (head0[11:8] != 2);
        both_done = 1;
      end
      while (!both_done) begin
        @(env.ctl.cb);
        if (env.ctl.cb.irq) seen_high = 1;
      end
    join
    lkb_report::check(!seen_high, "irq raised with INT_EN = 0");
    env.expect_reg(`LKB_REG_INT_STATUS, 32'h3, 1, "INT_STATUS.CQ with two records");

    // Enabled: a level while records remain
    env.set_int_en(1);
    check_irq(1, "INT_EN.CQ set with two records");
    env.pop_completion();
    check_irq(1, "one record left");
    env.write_reg(`LKB_REG_INT_STATUS, 32'h1);
    check_irq(1, "INT_STATUS.CQ written");
    env.pop_completion();
    check_irq(0, "completion queue empty");
    env.expect_reg(`LKB_REG_INT_STATUS, 32'h3, 0, "INT_STATUS with an empty queue");

    // A completion raises it, masking drops it
    env.run_one(job(`LKB_JOB_MONTMUL, modulus, 0, 2));
    check_irq(0, "after the record was popped");
    first = job(`LKB_JOB_MONTMUL, modulus, 0, 3);
    env.model.predict(first);
    env.load_inputs(first);
    env.submit_ok(first);
    env.wait_completion(head0, head1);
    check_irq(1, "record waiting");
    env.set_int_en(2);
    check_irq(0, "INT_EN.CQ cleared with a record waiting");
    env.set_int_en(1);
    env.pop_completion();
    check_irq(0, "record popped");
    env.read_output(3, 3, "irq test");
    env.check_clean("irq");
  endtask

  // Window rules: bursts, strobes, regions, and the running job's slots

  task test_window();
    word_q_t pattern;
    word_q_t words;
    bit [1:0] resp[$];
    bit [1:0] write_resp;
    bit [63:0] data[$];
    bit [7:0] strobe[$];
    bit [63:0] beats[$];
    bit [1:0] beat_resp[$];
    bit ok;
    lkb_key long_key = modulus_key(env.max_bits, 32 * env.max_words + 64);
    lkb_job running;
    env.start();

    // A whole I/O slot in one 256-beat burst: the output beats are refused
    for (int i = 0; i < 512; i++) pattern.push_back($urandom);
    for (int i = 0; i < 256; i++) begin
      data.push_back({pattern[2*i+1], pattern[2*i]});
      strobe.push_back(8'hFF);
    end
    env.axi.write_burst(16'(4 * lkb_env::io_base(0)), data, strobe, write_resp);
    lkb_report::check(write_resp == RESP_SLVERR,
                      "256-beat write over a closed output region answered OKAY");
    env.axi.read_burst(16'(4 * lkb_env::io_base(0)), 256, beats, beat_resp);
    ok = 1;
    foreach (beats[i]) begin
      bit output_row = i >= 128 && i < 192;
      if (output_row && (beats[i] != 0 || beat_resp[i] != RESP_SLVERR)) ok = 0;
      if (!output_row && (beats[i] != data[i] || beat_resp[i] != RESP_OKAY)) ok = 0;
    end
    lkb_report::check(ok, "256-beat read of I/O slot 0 differs from what was written");

    // Key slots: writable, never readable
    env.write_value(lkb_env::key_base(1), rand_bits(256), 8, "key slot 1");
    env.window_read(lkb_env::key_base(1), 8, words, resp);
    ok = 1;
    foreach (words[i]) if (words[i] != 0 || resp[i] != RESP_SLVERR) ok = 0;
    lkb_report::check(ok, "key slot readable");

    // Past the end of HB
    data   = '{64'h1234};
    strobe = '{8'hFF};
    env.axi.write_burst(16'h4000, data, strobe, write_resp);
    lkb_report::check(write_resp == RESP_SLVERR, "write at 0x4000 accepted");
    env.axi.read_burst(16'hFFF8, 1, beats, beat_resp);
    lkb_report::check(beats[0] == 0 && beat_resp[0] == RESP_SLVERR, "read at 0xFFF8 answered");

    // FIXED and WRAP bursts, a narrow size and an unaligned address write nothing
    data = '{
        64'hDEAD_0001_DEAD_0002,
        64'hDEAD_0003_DEAD_0004,
        64'hDEAD_0005_DEAD_0006,
        64'hDEAD_0007_DEAD_0008
    };
    strobe = '{8'hFF, 8'hFF, 8'hFF, 8'hFF};
    env.axi.write_burst(16'(4 * lkb_env::io_base(2)), data, strobe, write_resp, 2'd0);
    lkb_report::check(write_resp == RESP_SLVERR, "FIXED write burst accepted");
    env.axi.write_burst(16'(4 * lkb_env::io_base(2)), data, strobe, write_resp, 2'd2);
    lkb_report::check(write_resp == RESP_SLVERR, "WRAP write burst accepted");
    env.axi.write_burst(16'(4 * lkb_env::io_base(2)), data, strobe, write_resp, 2'd1, 3'd2);
    lkb_report::check(write_resp == RESP_SLVERR, "4-byte write burst accepted");
    env.axi.write_burst(16'(4 * lkb_env::io_base(2) + 4), data, strobe, write_resp);
    lkb_report::check(write_resp == RESP_SLVERR, "unaligned write burst accepted");
    env.axi.read_burst(16'(4 * lkb_env::io_base(2)), 4, beats, beat_resp, 2'd2);
    ok = 1;
    foreach (beats[i]) if (beats[i] != 0 || beat_resp[i] != RESP_SLVERR) ok = 0;
    lkb_report::check(ok, "WRAP read burst answered");
    env.axi.read_burst(16'(4 * lkb_env::io_base(2)), 6, beats, beat_resp);
    ok = 1;
    foreach (beats[i]) if (beats[i] != 0 || beat_resp[i] != RESP_OKAY) ok = 0;
    lkb_report::check(ok, "a refused burst wrote I/O slot 2");

    // A partial-strobe beat is skipped, the others are written
    strobe = '{8'hFF, 8'h0F, 8'hFF, 8'hFF};
    env.axi.write_burst(16'(4 * lkb_env::io_base(2)), data, strobe, write_resp);
    lkb_report::check(write_resp == RESP_SLVERR, "burst with a partial-strobe beat answered OKAY");
    env.axi.read_burst(16'(4 * lkb_env::io_base(2)), 4, beats, beat_resp);
    lkb_report::check(
        beats[0] == data[0] && beats[1] == 0 && beats[2] == data[2] && beats[3] == data[3],
        "partial-strobe burst: wrong beats written");

    // While a job runs: its key slot and inputs are refused, the rest is open
    env.load_key(long_key, 0);
    running = job(`LKB_JOB_MODEXP, long_key, 0, 1);
    env.model.predict(running);
    env.load_inputs(running);
    env.submit_ok(running);
    wait_busy();
    env.window_write(lkb_env::key_base(0), to_words(rand_bits(64), 2), ok);
    lkb_report::check(!ok, "write to the running job's key slot accepted");
    env.window_write(lkb_env::key_base(0) + int'(`LKB_KEY_OFF_E), to_words(rand_bits(64), 2), ok);
    lkb_report::check(!ok, "write to the running job's exponent accepted");
    env.window_write(lkb_env::io_base(1), to_words(rand_bits(64), 2), ok);
    lkb_report::check(!ok, "write to the running job's input accepted");
    env.window_read(lkb_env::io_base(1), 2, words, resp);
    lkb_report::check(resp[0] == RESP_OKAY && from_words(words) == low_words(running.a, 2),
                      "running job's input unreadable or overwritten");
    env.window_write(lkb_env::io_base(1) + 384, to_words(rand_bits(64), 2), ok);
    lkb_report::check(ok, "write to unused words of the running job's I/O slot refused");
    env.window_write(lkb_env::key_base(1), to_words(rand_bits(64), 2), ok);
    lkb_report::check(ok, "write to the other key slot refused while a job runs");
    env.read_output(1, 4, "while its job runs");
    env.pop_completion();
    env.read_output(1, env.max_words, "after its job");
    env.check_clean("window");
  endtask

  // Jobs that end in an abort, and the lock

  task test_abort();
    lkb_key even = modulus_key(128, 9);
    lkb_key signer = key("0256_a");
    lkb_key wrong = signer.copy();
    lkb_job bad;
    bit [31:0] data;
    bit [31:0] flush;
    bit [1:0] resp;
    bit verify_logged = 0;
    env.start(1);
    even.n   = lkb_bn_sub(even.n, "1");
    wrong.dp = lkb_bn_add(wrong.dp, "2");
    env.load_key(even, 0);
    env.load_key(wrong, 1);
    env.set_int_en(3);

    // An even modulus faults, a bad dp fails verification; the regions stay closed
    env.run_one(job(`LKB_JOB_MONTMUL, even, 0, 0));
    env.run_one(crt_job(wrong, 1, 1, wrong.m));
    env.expect_reg(`LKB_REG_ABORT_COUNT, 32'hFF, 2, "ABORT_COUNT after FAULT and VERIFY");
    env.expect_reg(`LKB_REG_STATUS, 32'hF004, 0, "output regions and lock after two aborts");
    env.read_reg(`LKB_REG_ELOG_STATUS, data);
    for (int i = 0; i < data[4:0]; i++) begin
      bit [31:0] entry;
      env.write_reg(`LKB_REG_ELOG_SEL, i);
      env.read_reg(`LKB_REG_ELOG_DATA0, entry);
      if (entry[3:0] == `LKB_ASRC_VERIFY) verify_logged = 1;
    end
    lkb_report::check(verify_logged, "no VERIFY entry in the error log");

    // Third abort at a threshold of 3 locks, and the queued jobs are discarded
    env.write_reg(`LKB_REG_ABORT_THRESH, 3);
    env.load_key(signer, 0);
    bad = crt_job(wrong, 1, 2, rand_below(wrong.n));
    env.model.predict(bad);
    env.load_inputs(bad);
    env.submit_ok(bad);
    for (int i = 0; i < 2; i++) begin
      lkb_job behind = crt_job(signer, 0, i, signer.m);
      env.model.predict(behind);
      env.submit_ok(behind);
    end
    env.pop_completion();
    env.board.pending.delete();
    env.board.flush();
    repeat (50) @(env.ctl.cb);
    env.read_reg(`LKB_REG_STATUS, data);
    lkb_report::check(data[2], $sformatf("not locked after the third abort (STATUS 0x%08x)", data));
    env.expect_reg(`LKB_REG_INT_STATUS, 32'h2, 2, "INT_STATUS.LOCK");
    check_irq(1, "lock interrupt");

    // The aborted job kept its VERIFY record, so no CANCEL record follows and RUNNING is 0
    env.read_reg(`LKB_REG_FLUSH, flush);
    lkb_report::check(flush == 32'h8000_0002, $sformatf(
                      "FLUSH 0x%08x after the lock, expected 0x80000002", flush));
    env.expect_reg(`LKB_REG_CQ_HEAD0, 32'h8000_0000, 0, "a record after the aborted job's");
    env.reg_write(`LKB_REG_JOB_SUBMIT, 1, resp);
    lkb_report::check(resp == RESP_SLVERR, "submit while locked accepted");
    env.write_reg(`LKB_REG_INT_STATUS, 2);
    check_irq(0, "lock interrupt cleared");
    env.wait_sweep();
    env.write_reg(`LKB_REG_CTRL, 1);
    env.expect_reg(`LKB_REG_STATUS, 32'h6, 4, "zeroize while locked");
    env.reg_write(`LKB_REG_JOB_SUBMIT, 1, resp);
    lkb_report::check(resp == RESP_SLVERR, "submit while locked accepted after the sweep");
    for (int slot = 0; slot < 4; slot++) env.read_output(slot, 2, "locked");

    // Reset unlocks
    env.start(1);
    env.expect_reg(`LKB_REG_STATUS, 32'h4, 0, "LOCKED after reset");
    env.load_key(signer, 0);
    env.run_one(crt_job(signer, 0, 0, signer.m));
    env.check_clean("after the lock and reset");
  endtask

  // 2,048-bit multiplication time

  task test_mul_target();
    int sizes[$] = '{1024, 2048, 4096};
    env.start();
    foreach (sizes[i]) begin
      lkb_key modulus = modulus_key(sizes[i], 17);
      lkb_job product;
      bit [31:0] cycles;
      env.load_key(modulus, 0);
      product = job(`LKB_JOB_MONTMUL, modulus, 0, i);
      env.run_one(product);
      env.read_reg(`LKB_REG_CYC_MUL, cycles);
      if (product.status != `LKB_STAT_OK)
        unmeasured($sformatf("CYC_MUL %0d-bit", sizes[i]), product);
      else if (sizes[i] == 2048) target("CYC_MUL 2048-bit", longint'(cycles), 260);
      else
        $display(
            "measured %s CYC_MUL %0d-bit: %0d cycles", lkb_report::target_name, sizes[i], cycles
        );
    end
    env.check_clean("multiplication target");
  endtask

  // Operand traffic for the detection-coverage traces: MONTMUL at random lengths, two of them
  // chosen so that the fix pass lands in the recorded PE, and one short MODEXP

  task test_detect();
    int count = 4;
    int fix_words [$] = '{13, 14};
    void'($value$plusargs("DETECT_JOBS=%d", count));
    env.start();
    for (int i = 0; i < count + fix_words.size(); i++) begin
      int bits;
      lkb_key modulus;
      if (i < fix_words.size()) bits = 32 * fix_words[i] - $urandom_range(0, 31);
      else bits = $urandom_range(17 * 32, env.max_bits / 2);
      modulus = modulus_key(bits, 17);
      env.load_key(modulus, 0);
      env.run_one(job(`LKB_JOB_MONTMUL, modulus, 0, i % 4));
    end
    begin
      lkb_key modulus = modulus_key($urandom_range(17 * 32, 48 * 32), 6);
      env.load_key(modulus, 1);
      env.run_one(job(`LKB_JOB_MODEXP, modulus, 1, 0));
    end
    env.check_clean("detect");
  endtask

  // Short jobs on random operands for the lkb_fadd trace of the detection-coverage
  // run. The RSA_CRT job alone issues every opcode that MONTMUL and MODEXP use,
  // and the MONTMUL of two to four words adds multi-word passes. Lengths stay
  // small because the fault simulation replays every cycle for every fault.

  task test_detect_fadd();
    lkb_key wide = modulus_key($urandom_range(65, 128), 1);
    lkb_key narrow = modulus_key($urandom_range(2, 32), 1);
    lkb_key signer = key($urandom_range(1) != 0 ? "0006_a" : "0006_b");
    env.start();
    env.load_key(wide, 0);
    env.load_key(signer, 1);
    env.run_one(job(`LKB_JOB_MONTMUL, wide, 0, 0));
    env.run_one(crt_job(signer, 1, 1, rand_below(signer.n)));
    env.load_key(narrow, 0);
    env.run_one(job(`LKB_JOB_MONTMUL, narrow, 0, 2));
    env.check_clean("detect_fadd");
  endtask

  // Accesses across the end of a zeroize sweep and of a lock sweep. A window
  // read presented while the sweep runs waits for READY, is taken when the
  // sweep ends and returns the swept input words. AXI4-Lite reads run back to
  // back meanwhile, so that both ports see the cycles around each event.

  task read_across_sweep(string what);
    bit [31:0] status;
    bit [1:0] status_resp;
    bit [63:0] data[$];
    bit [1:0] beat_resp[$];
    longint unsigned presented;
    longint unsigned taken;
    longint unsigned sweep_seen_clear = 0;
    int polls = 0;
    bit ok = 1;
    env.read_reg(`LKB_REG_STATUS, status);
    lkb_report::check(status[1], $sformatf(
                      "%s: SWEEP clear right after it (STATUS 0x%08x)", what, status));
    presented = env.ctl.cycle;
    fork
      begin
        env.axi.read_burst(16'(4 * lkb_env::io_base(0)), 2, data, beat_resp);
        taken = env.ctl.cycle;
      end
      begin
        do begin
          env.reg_read(`LKB_REG_STATUS, status, status_resp);
          polls++;
        end while (status[1] && polls < 5000);
        sweep_seen_clear = env.ctl.cycle;
      end
    join
    foreach (data[i]) if (data[i] != 0 || beat_resp[i] != RESP_OKAY) ok = 0;
    lkb_report::check(
        ok && data.size() == 2, $sformatf(
        "%s: window read held over the sweep did not return zero input words (OKAY)", what));
    lkb_report::check(!status[1] && taken > presented + 100 && taken <= sweep_seen_clear + 8,
                      $sformatf(
                      "%s: window read presented at cycle %0d taken at %0d, SWEEP seen clear at %0d",
                      what,
                      presented,
                      taken,
                      sweep_seen_clear
                      ));
  endtask

  task test_first_access();
    lkb_key long_key = modulus_key(env.max_bits, 32 * env.max_words + 64);
    lkb_key even = modulus_key(96, 9);
    lkb_job running;
    lkb_job bad;
    bit [31:0] status;
    bit [1:0] resp;
    int polls = 0;
    env.start();
    env.axi.stall_percent  = 0;
    env.axil.stall_percent = 0;

    // Zeroize during a job
    env.load_key(long_key, 0);
    running = job(`LKB_JOB_MODEXP, long_key, 0, 1);
    env.model.predict(running);
    env.load_inputs(running);
    env.submit_ok(running);
    wait_busy();
    env.write_reg(`LKB_REG_CTRL, 1);
    read_across_sweep("zeroize");
    env.board.pending[0].exp_status = `LKB_STAT_CANCEL;
    env.pop_completion();
    env.board.flush();
    env.write_reg(`LKB_REG_FLUSH, 32'h8000_0000);

    // Zeroize with no job
    env.write_reg(`LKB_REG_CTRL, 1);
    read_across_sweep("zeroize with no job");

    // An abort at a threshold of one locks the engine
    even.n = lkb_bn_sub(even.n, "1");
    env.write_reg(`LKB_REG_ABORT_THRESH, 1);
    env.load_key(even, 1);
    bad = job(`LKB_JOB_MONTMUL, even, 1, 2);
    env.model.predict(bad);
    env.load_inputs(bad);
    env.submit_ok(bad);
    do begin
      env.reg_read(`LKB_REG_STATUS, status, resp);
      polls++;
    end while (!status[2] && polls < 100000);
    lkb_report::check(status[2], $sformatf(
                      "not locked after an abort at threshold 1 (STATUS 0x%08x)", status));
    read_across_sweep("lock");
    env.pop_completion();
    env.reg_write(`LKB_REG_JOB_SUBMIT, 1, resp);
    lkb_report::check(resp == RESP_SLVERR, "submit while locked accepted");

    // Reset unlocks, and the engine works again
    env.axi.stall_percent  = 25;
    env.axil.stall_percent = 30;
    env.start();
    env.expect_reg(`LKB_REG_STATUS, 32'h4, 0, "LOCKED after reset");
    env.load_key(long_key, 0);
    env.run_one(job(`LKB_JOB_MONTMUL, long_key, 0, 3));
    env.check_clean("first access");
  endtask

  // Exponent lengths and first-cycle accesses that the other tests leave out

  // MODEXP with EBITS equal to NBITS, and RSA_CRT with DBITS below PBITS and 1 to 63 bits
  // past it. DBITS may be below PBITS when dp and dq fit in it, so it is set to the
  // length of the longer of the two.
  task test_exp_lengths();
    lkb_key whole = modulus_key(160, 160);
    lkb_key part = modulus_key(97, 97);
    lkb_key short_key = key("0064_a");
    lkb_key blinded = key("0256_b");
    int fit = 1;
    env.start();
    env.load_key(whole, 0);
    env.load_key(part, 1);
    env.run_one(job(`LKB_JOB_MODEXP, whole, 0, 0));
    env.run_one(job(`LKB_JOB_MODEXP, part, 1, 1));

    while (lkb_bn_cmp(short_key.dp, all_ones(fit)) > 0 || lkb_bn_cmp(short_key.dq, all_ones(fit)) > 0)
    fit++;
    lkb_report::check(fit < short_key.pbits, $sformatf(
                      "dp and dq of key 0064_a need %0d bits, no fewer than PBITS", fit));
    short_key.dbits = fit;
    env.load_key(short_key, 0);
    env.run_one(crt_job(short_key, 0, 2, short_key.m));
    env.run_one(crt_job(short_key, 0, 3, rand_below(short_key.n)));

    blinded.blind(17);
    env.load_key(blinded, 1);
    env.run_one(crt_job(blinded, 1, 0, rand_below(blinded.n)));
    blinded.blind(63);
    env.load_key(blinded, 1);
    env.run_one(crt_job(blinded, 1, 1, blinded.m));
    env.check_clean("exponent lengths");
  endtask

  // A window read of a slot's input words around a sweep returns the pattern written there,
  // if it was taken before the sweep, or zero
  task check_around_sweep(string what, word_q_t pattern, bit [63:0] data[$], bit [1:0] resp[$]);
    bit ok = data.size() == 2;
    foreach (data[i]) begin
      bit [63:0] written = {pattern[2*i+1], pattern[2*i]};
      if (!((data[i] == written && resp[i] == RESP_OKAY) || data[i] == 0)) ok = 0;
    end
    lkb_report::check(ok, {what, ": window read around the sweep returned neither the input words nor zero"});
  endtask

  // Input words of I/O slot 3 are zero after a sweep
  task check_swept(string what);
    word_q_t words;
    bit [1:0] resp[$];
    bit ok = 1;
    env.window_read(lkb_env::io_base(3), 4, words, resp);
    foreach (words[i]) if (words[i] != 0 || resp[i] != RESP_OKAY) ok = 0;
    lkb_report::check(ok, {what, ": input words of I/O slot 3 not swept to zero"});
  endtask

  // A register and a window read presented on the cycles after a zeroize command, at each
  // delay from 0 to 5 cycles after the command's write is presented, and accesses on both
  // ports back to back while an abort locks the engine. Every access must be answered,
  // a register read with OKAY, and a window read with the words written before or with zero.
  // Window writes to the slot's B words run beside the reads while the engine locks, and their
  // responses are not checked, because a beat that meets the start of the sweep is refused.
  task test_first_cycle();
    word_q_t pattern;
    lkb_key even = modulus_key(96, 9);
    bit [31:0] status;
    bit [1:0] resp;
    env.start();
    env.axi.stall_percent  = 0;
    env.axil.stall_percent = 0;
    for (int i = 0; i < 4; i++) pattern.push_back($urandom | 32'h1);

    for (int delay = 0; delay < 6; delay++) begin
      bit [63:0] data[$];
      bit [1:0] beat_resp[$];
      bit [1:0] reg_resp;
      string what = $sformatf("zeroize, accesses %0d cycles after the write", delay);
      env.write_value(lkb_env::io_base(3), from_words(pattern), 4, "input words of slot 3");
      fork
        env.write_reg(`LKB_REG_CTRL, 1);
        begin
          repeat (delay) @(env.ctl.cb);
          env.axi.read_burst(16'(4 * lkb_env::io_base(3)), 2, data, beat_resp);
        end
        begin
          repeat (delay) @(env.ctl.cb);
          env.reg_read(`LKB_REG_STATUS, status, reg_resp);
        end
      join
      lkb_report::check(reg_resp == RESP_OKAY, {what, ": STATUS read not OKAY"});
      check_around_sweep(what, pattern, data, beat_resp);
      env.wait_sweep();
      check_swept(what);
    end

    // The engine locks at the first abort. An even modulus aborts MONTMUL at once.
    even.n = lkb_bn_sub(even.n, "1");
    for (int round = 0; round < 8; round++) begin
      lkb_job bad;
      bit locked = 0;
      int polls = 0;
      string what = $sformatf("lock %0d", round);
      env.start(1);
      env.axi.stall_percent  = 0;
      env.axil.stall_percent = 0;
      env.write_reg(`LKB_REG_ABORT_THRESH, 1);
      env.load_key(even, 1);
      env.write_value(lkb_env::io_base(3), from_words(pattern), 4, "input words of slot 3");
      bad = job(`LKB_JOB_MONTMUL, even, 1, 2);
      env.model.predict(bad);
      env.load_inputs(bad);
      env.submit_ok(bad);
      fork
        while (!locked && polls < 100000) begin
          env.reg_read(`LKB_REG_STATUS, status, resp);
          lkb_report::check(resp == RESP_OKAY, {what, ": STATUS read not OKAY"});
          locked = status[2];
          polls++;
        end
        begin
          // Each round starts a cycle later than the last, so that the lock meets its accesses at
          // every phase
          repeat (round) @(env.ctl.cb);
          while (!locked && polls < 100000) begin
            bit [63:0] data[$];
            bit [1:0] beat_resp[$];
            env.axi.read_burst(16'(4 * lkb_env::io_base(3)), 2, data, beat_resp);
            check_around_sweep(what, pattern, data, beat_resp);
          end
        end
        // Writes to the B words of the same slot, which the sweep checks below leave out
        begin
          repeat (round) @(env.ctl.cb);
          while (!locked && polls < 100000) begin
            bit [63:0] data[$];
            bit [7:0] strobe[$] = '{8'hFF, 8'hFF};
            bit [1:0] write_resp;
            data = '{{pattern[1], pattern[0]}, {pattern[3], pattern[2]}};
            env.axi.write_burst(16'(4 * (lkb_env::io_base(3) + int'(`LKB_IO_OFF_B))), data, strobe,
                                write_resp);
          end
        end
      join
      lkb_report::check(locked, $sformatf("%s: not locked after an abort at threshold 1", what));
      env.wait_sweep();
      check_swept(what);
      env.pop_completion();
    end

    env.axi.stall_percent  = 25;
    env.axil.stall_percent = 30;
    env.start();
    env.check_clean("first cycle");
  endtask

  task run(string name);
    string reduced[$] = '{"0006", "0064", "0095", "0160", "0256", "0384", "0512"};
    int job_count = 24;
    void'($value$plusargs("JOBS=%d", job_count));
    case (name)
      "model": test_model();
      "regs": test_regs();
      "regmap": begin
        lkb_regmap_test regmap = new(env);
        string path = "regmap.txt";
        void'($value$plusargs("REGMAP=%s", path));
        regmap.run(path);
      end
      "crt": test_crt(reduced, 0);
      "crt_blind": test_crt(reduced, 64);
      "lengths": test_lengths();
      "corners": test_corners('{"0064", "0095", "0512"});
      "random": test_random(job_count, reduced);
      "queue": test_queue();
      "zeroize": test_zeroize();
      "reset": test_reset();
      "irq": test_irq();
      "window": test_window();
      "abort": test_abort();
      "first_access": test_first_access();
      "exp_lengths": test_exp_lengths();
      "first_cycle": test_first_cycle();
      "rsa1024": test_crt('{"1024"}, 64);
      "crt_full": test_crt('{"1024", "1056", "2080"}, 64);
      "corners_full": test_corners('{"1056"});
      "mul_target": test_mul_target();
      "detect": test_detect();
      "rsa2048": test_rsa_target("RSA-2048 CRT", "2048", 360_000);
      "rsa4096": test_rsa_target("RSA-4096 CRT", "4096", 1_450_000);
      "detect_fadd": test_detect_fadd();
      default: lkb_report::check(0, {"unknown test ", name});
    endcase
  endtask
endclass
