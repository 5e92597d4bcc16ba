// Software-level driver of the engine: keys, inputs, jobs, completions

class lkb_env;
  virtual lkb_ctl_if ctl;
  lkb_axil_agent axil;
  lkb_axi_agent axi;
  lkb_model model;
  lkb_scoreboard board;
  int max_words;
  int max_bits;
  bit [31:0] int_en;
  int probe_percent = 3;
  int sweep_limit = 4000;

  function new(virtual lkb_ctl_if ctl, virtual lkb_axil_if axil_vif, virtual lkb_axi_if axi_vif,
               int max_words);
    this.ctl = ctl;
    axil = new(axil_vif);
    axi = new(axi_vif);
    model = new();
    board = new();
    this.max_words = max_words;
    max_bits = 32 * max_words;
  endfunction

  // Reset and sweep

  task reset(int cycles = 8);
    axil.idle();
    axi.idle();
    ctl.rst_n <= 0;
    repeat (cycles) @(ctl.cb);
    ctl.rst_n <= 1;
    board.flush();
    int_en = 0;
  endtask

  task wait_sweep();
    bit [31:0] status;
    int polls = 0;
    do begin
      read_reg(`LKB_REG_STATUS, status);
      polls++;
    end while (status[1] && polls < sweep_limit);
    lkb_report::check(!status[1], "sweep did not end");
  endtask

  // Outside the abort test a stray abort must not lock the engine and hide
  // the jobs after it, so the threshold goes to its maximum
  task start(bit keep_threshold = 0);
    reset();
    wait_sweep();
    if (!keep_threshold) write_reg(`LKB_REG_ABORT_THRESH, 255);
  endtask

  // Registers

  task reg_write(bit [7:0] offset, bit [31:0] data, output bit [1:0] resp);
    axil.write(offset, data, resp);
  endtask

  task reg_read(bit [7:0] offset, output bit [31:0] data, output bit [1:0] resp);
    axil.read(offset, data, resp);
  endtask

  task write_reg(bit [7:0] offset, bit [31:0] data);
    bit [1:0] resp;
    axil.write(offset, data, resp);
    if (resp != RESP_OKAY)
      lkb_report::check(0, $sformatf("register write 0x%02x = 0x%08x: resp %0d", offset, data, resp
                        ));
  endtask

  task read_reg(bit [7:0] offset, output bit [31:0] data);
    bit [1:0] resp;
    axil.read(offset, data, resp);
    if (resp != RESP_OKAY)
      lkb_report::check(0, $sformatf("register read 0x%02x: resp %0d", offset, resp));
  endtask

  task expect_reg(bit [7:0] offset, bit [31:0] mask, bit [31:0] value, string what);
    bit [31:0] data;
    read_reg(offset, data);
    lkb_report::check((data & mask) == value, $sformatf(
                      "%s: register 0x%02x reads 0x%08x, expected 0x%08x under mask 0x%08x",
                      what,
                      offset,
                      data,
                      value,
                      mask
                      ));
  endtask

  task set_int_en(bit [31:0] value);
    write_reg(`LKB_REG_INT_EN, value);
    int_en = value;
  endtask

  // Window, by 32-bit words; bursts of random length stay inside one 4 KiB page

  task window_write(int word_addr, word_q_t words, output bit all_ok);
    int row = 0;
    int rows;
    all_ok = 1;
    if (words.size() % 2 != 0) words.push_back(0);
    rows = words.size() / 2;
    while (row < rows) begin
      bit [63:0] data[$];
      bit [7:0] strobe[$];
      bit [1:0] resp;
      int byte_addr = 4 * word_addr + 8 * row;
      int beats = $urandom_range(1, 64);
      if ($urandom_range(9) == 0) beats = 256;
      if (beats > rows - row) beats = rows - row;
      if (beats > (4096 - byte_addr % 4096) / 8) beats = (4096 - byte_addr % 4096) / 8;
      for (int i = 0; i < beats; i++) begin
        data.push_back({words[2*(row+i)+1], words[2*(row+i)]});
        strobe.push_back(8'hFF);
      end
      axi.write_burst(16'(byte_addr), data, strobe, resp);
      if (resp != RESP_OKAY) all_ok = 0;
      row += beats;
    end
  endtask

  task window_read(int word_addr, int count, output word_q_t words, output bit [1:0] resp[$]);
    int row = 0;
    int rows = (count + 1) / 2;
    words.delete();
    resp.delete();
    while (row < rows) begin
      bit [63:0] data[$];
      bit [1:0] beat_resp[$];
      int byte_addr = 4 * word_addr + 8 * row;
      int beats = $urandom_range(1, 64);
      if (beats > rows - row) beats = rows - row;
      if (beats > (4096 - byte_addr % 4096) / 8) beats = (4096 - byte_addr % 4096) / 8;
      axi.read_burst(16'(byte_addr), beats, data, beat_resp);
      foreach (data[i]) begin
        words.push_back(data[i][31:0]);
        words.push_back(data[i][63:32]);
        resp.push_back(beat_resp[i]);
        resp.push_back(beat_resp[i]);
      end
      row += beats;
    end
    while (words.size() > count) begin
      void'(words.pop_back());
      void'(resp.pop_back());
    end
  endtask

  task write_value(int word_addr, string value, int count, string what);
    bit ok;
    window_write(word_addr, to_words(value, count), ok);
    lkb_report::check(ok, $sformatf("window write of %s refused", what));
  endtask

  // Words of a result, clipped to the output region
  static function int output_words(int nbits);
    if (nbits < 1) return 1;
    if (nbits > 32 * int'(`LKB_IO_OUT_WORDS)) return int'(`LKB_IO_OUT_WORDS);
    return words_of(nbits);
  endfunction

  static function int key_base(bit slot);
    return int'(`LKB_HB_KEY_BASE) + int'(`LKB_HB_KEY_STRIDE) * slot;
  endfunction

  static function int io_base(int slot);
    return int'(`LKB_HB_IO_BASE) + int'(`LKB_HB_IO_STRIDE) * slot;
  endfunction

  // Jobs

  task load_key(lkb_key key, bit slot);
    int base = key_base(slot);
    write_value(base + int'(`LKB_KEY_OFF_N), key.n, words_of(key.nbits), "N");
    write_value(base + int'(`LKB_KEY_OFF_E), key.e, words_of(key.ebits), "E");
    if (key.crt) begin
      int sp = words_of(key.pbits);
      write_value(base + int'(`LKB_KEY_OFF_P), key.p, sp, "p");
      write_value(base + int'(`LKB_KEY_OFF_Q), key.q, sp, "q");
      write_value(base + int'(`LKB_KEY_OFF_DP), key.dp, words_of(key.dbits), "dp");
      write_value(base + int'(`LKB_KEY_OFF_DQ), key.dq, words_of(key.dbits), "dq");
      write_value(base + int'(`LKB_KEY_OFF_QINV), key.qinv, sp, "qinv");
    end
  endtask

  task load_inputs(lkb_job job);
    int s = words_of(job.nbits > 0 ? job.nbits : 1);
    if (s > 128) s = 128;
    write_value(io_base(int'(job.io_slot)) + int'(`LKB_IO_OFF_A), job.a, s, "input A");
    if (job.opcode == `LKB_JOB_MONTMUL)
      write_value(io_base(int'(job.io_slot)) + int'(`LKB_IO_OFF_B), job.b, s, "input B");
  endtask

  task submit(lkb_job job, output bit [1:0] resp);
    for (int i = 0; i < 4; i++) write_reg(8'(`LKB_REG_JOB_DESC0 + 4 * i), job.descriptor(i));
    reg_write(`LKB_REG_JOB_SUBMIT, 32'd1, resp);
    if (resp == RESP_OKAY) board.submitted(job);
  endtask

  task submit_ok(lkb_job job);
    bit [1:0] resp;
    submit(job, resp);
    if (resp != RESP_OKAY) lkb_report::check(0, $sformatf("submit refused: %s", job.describe()));
  endtask

  // A random look at the window while a job runs
  task probe();
    word_q_t words;
    bit [1:0] resp[$];
    if ($urandom_range(1) != 0) begin
      bit slot = 1'($urandom);
      bit ok = 1;
      window_read(key_base(slot) + 2 * $urandom_range(0, 500), 2 * $urandom_range(1, 8), words,
                  resp);
      foreach (words[i]) if (words[i] != 0 || resp[i] != RESP_SLVERR) ok = 0;
      if (!ok) lkb_report::check(0, $sformatf("key slot %0d readable", slot));
    end else begin
      int slot = $urandom_range(3);
      if (board.slot_job[slot] != null)
        read_output(slot, output_words(board.slot_job[slot].nbits), "probe during a job");
    end
  endtask

  task wait_completion(output bit [31:0] head0, output bit [31:0] head1,
                       input int poll_limit = 2_000_000);
    int polls = 0;
    forever begin
      if (int_en[0]) begin
        if (ctl.cb.irq) begin
          read_reg(`LKB_REG_CQ_HEAD0, head0);
          lkb_report::check(head0[31], $sformatf("irq high with CQ_HEAD0 0x%08x", head0));
          break;
        end
        @(ctl.cb);
      end else begin
        read_reg(`LKB_REG_CQ_HEAD0, head0);
        if (head0[31]) break;
      end
      if ($urandom_range(99) < probe_percent) probe();
      polls++;
      if (polls > poll_limit) begin
        lkb_report::check(0, "no completion");
        head0 = 0;
        head1 = 0;
        return;
      end
    end
    read_reg(`LKB_REG_CQ_HEAD1, head1);
  endtask

  task pop_completion();
    bit [31:0] head0;
    bit [31:0] head1;
    wait_completion(head0, head1);
    if (!head0[31]) return;
    write_reg(`LKB_REG_CQ_POP, 32'd1);
    if (board.pending.size() != 0 && head0[23:16] != board.pending[0].exp_status) dump_error_log();
    board.completed(head0, head1);
  endtask

  task dump_error_log();
    bit [31:0] count;
    read_reg(`LKB_REG_ELOG_STATUS, count);
    for (int i = 0; i < count[4:0]; i++) begin
      bit [31:0] low;
      bit [31:0] high;
      write_reg(`LKB_REG_ELOG_SEL, i);
      read_reg(`LKB_REG_ELOG_DATA0, low);
      read_reg(`LKB_REG_ELOG_DATA1, high);
      $display(
          "  error log %0d: source %0d action %0d chain %0d PE %0d word %0d iter %0d detail 0x%04x tag 0x%04x",
          i, low[3:0], low[6:4], low[7], low[12:8], low[20:13], low[28:21], high[15:0],
          high[31:16]);
    end
  endtask

  task read_output(int slot, int count, string where);
    word_q_t words;
    bit [1:0] resp[$];
    window_read(io_base(slot) + int'(`LKB_IO_OFF_OUT), count, words, resp);
    board.check_output(slot, words, resp, where);
  endtask

  // Inputs of every job go in first, then the jobs are submitted and completed in order
  task run_batch(lkb_job jobs[$]);
    foreach (jobs[i]) begin
      model.predict(jobs[i]);
      load_inputs(jobs[i]);
    end
    foreach (jobs[i]) submit_ok(jobs[i]);
    repeat (board.pending.size()) pop_completion();
    foreach (jobs[i])
      read_output(int'(jobs[i].io_slot), output_words(jobs[i].nbits), jobs[i].describe());
  endtask

  task run_one(lkb_job job);
    lkb_job jobs[$];
    jobs.push_back(job);
    run_batch(jobs);
  endtask

  // Fault-free invariants
  task check_clean(string where);
    expect_reg(`LKB_REG_ELOG_STATUS, 32'h1F, 0, {where, ": ELOG_STATUS.COUNT"});
    expect_reg(`LKB_REG_ECC_CORR, 32'hFFFF_FFFF, 0, {where, ": ECC_CORR"});
    expect_reg(`LKB_REG_ECC_UNCORR, 32'hFFFF_FFFF, 0, {where, ": ECC_UNCORR"});
    expect_reg(`LKB_REG_ABORT_COUNT, 32'hFF, 0, {where, ": ABORT_COUNT"});
    expect_reg(`LKB_REG_RETIRED, 32'hFFFF_FFFF, 0, {where, ": RETIRED"});
  endtask
endclass
