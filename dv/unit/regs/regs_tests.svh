// Test sequences of the lkb_regs unit testbench, included in tb_regs

// Accesses waiting in reset are taken in the first cycle after it
task automatic test_first_cycle_after_reset();
  int        wait_cycles;
  bit [31:0] data;
  $display("test: access in the first cycle after reset");
  apply_reset(1);
  @(negedge clk);
  eif.rst_n    = 0;

  // AR for STATUS and a window AR are held through reset
  axil.arvalid = 1;
  axil.araddr  = R_STATUS;
  axil.rready  = 1;
  axi.arvalid  = 1;
  axi.arid     = 4'h5;
  axi.araddr   = 16'h2000;
  axi.arlen    = 0;
  axi.arsize   = 3;
  axi.arburst  = 2'b01;
  axi.rready   = 1;
  cycles(3);
  eif.rst_n = 1;
  #3;
  check(axil.arready, "AXI4-Lite AR not taken in the first cycle after reset");
  check(!axi.arready, "window AR taken in the first cycle after reset");
  @(negedge clk);
  axil.arvalid   = 0;
  eif.sweep_busy = 1;
  #3;
  check(axil.rvalid, "STATUS read not answered in the second cycle");
  data = axil.rdata;
  check(data[1] == 1'b1 && data[0] == 1'b0 && data[15:4] == 0, $sformatf(
        "STATUS in the first cycle after reset = %08h", data));

  // The window AR waits for the end of the sweep and is taken in its first free cycle
  wait_cycles = 0;
  for (int cycle = 0; cycle < SWEEP_CYCLES - 2; cycle++) begin
    @(negedge clk);
    axil.rready = 1;
    #3;
    if (axi.arready) wait_cycles++;
  end
  check(wait_cycles == 0, "window AR ready during the sweep");
  @(negedge clk);
  eif.sweep_busy = 0;
  st.sweep = 0;
  #3;
  check(axi.arready, "window AR not taken in the first cycle after the sweep");
  @(negedge clk);
  axi.arvalid = 0;
  for (int cycle = 0; cycle < 10 && !(axi.rvalid && axi.rready); cycle++) begin
    @(negedge clk);
    #3;
  end
  check(axi.rvalid && axi.rid == 4'h5 && axi.rresp == OKAY && axi.rlast && axi.rdata == 0,
        "window read after the sweep");
  @(negedge clk);
  lite.idle();
  win.idle();
endtask

// A submission in the first cycle after reset is refused
task automatic test_submit_after_reset();
  bit [1:0] resp;
  $display("test: submit in the first cycles after reset");
  @(negedge clk);
  eif.rst_n = 0;
  axil.awvalid = 1;
  axil.awaddr = R_SUBMIT;
  axil.wvalid = 1;
  axil.wdata = 0;
  axil.wstrb = 4'hF;
  axil.bready = 1;
  cycles(3);
  st.reset();
  model.reset();
  st.sweep  = 1;
  eif.rst_n = 1;
  @(negedge clk);
  axil.awvalid = 0;
  axil.wvalid = 0;
  eif.sweep_busy = 1;
  hb.zero();
  foreach (exp_mem[i]) exp_mem[i] = 0;
  #3;
  while (!axil.bvalid) begin
    @(negedge clk);
    #3;
  end
  resp = axil.bresp;
  check(resp == SLVERR, "submit right after reset accepted");
  @(negedge clk);
  axil.bready = 0;
  cycles(SWEEP_CYCLES - 4);
  eif.sweep_busy = 0;
  st.sweep = 0;
  reg_read(R_STATUS, "after refused submit");
endtask

// Submission lands in the first cycle after the sweep ends
task automatic test_submit_at_sweep_end();
  bit [1:0] resp;
  desc_t    d;
  $display("test: submit at the end of the sweep");
  seq.enabled = 0;
  d = random_desc();
  reg_write(R_DESC0, d.d0);
  reg_write(R_DESC1, d.d1);
  reg_write(R_DESC2, d.d2);
  reg_write(R_DESC3, d.d3);
  for (int early = 1; early >= 0; early--) begin
    @(negedge clk);
    sweep_on();
    cycles(20);

    // AW and W are taken in the handshake cycle and the register write follows one cycle later
    axil.awvalid = 1;
    axil.awaddr  = R_SUBMIT;
    axil.wvalid  = 1;
    axil.wdata   = 0;
    axil.wstrb   = 4'hF;
    axil.bready  = 1;
    if (early == 0) begin
      #3;
      @(negedge clk);
      axil.awvalid = 0;
      axil.wvalid = 0;
      eif.sweep_busy = 0;
      st.sweep = 0;
    end else begin
      #3;
      @(negedge clk);
      axil.awvalid = 0;
      axil.wvalid  = 0;
      @(negedge clk);
      eif.sweep_busy = 0;
      st.sweep = 0;
    end
    while (!(axil.bvalid && axil.bready)) begin
      #3;
      if (axil.bvalid) break;
      @(negedge clk);
    end
    resp = axil.bresp;
    @(negedge clk);
    axil.bready = 0;
    if (early == 0) begin
      check(resp == OKAY, "submit in the first cycle after the sweep refused");
      st.jobs.push_back({model.desc[3], model.desc[2], model.desc[1], model.desc[0]});
    end else begin
      check(resp == SLVERR, "submit in the last cycle of the sweep accepted");
    end
  end
  reg_read(R_STATUS, "after sweep-edge submits");
  seq.enabled = 1;
  wait_quiet();
  drain_completions();
endtask

task automatic drain_completions();
  bit got;
  int guard = 0;
  while ((st.cpls.size() != 0 || st.busy || st.jobs.size() != 0) && guard < 2000) begin
    pop_completion(got);
    if (!got) cycles(5);
    guard++;
  end
  check(st.cpls.size() == 0 && st.jobs.size() == 0, "queues did not drain");
endtask

task automatic test_reset_values();
  $display("test: reset values");
  reset_block();
  read_all("reset");
  reg_read(8'h01, "unaligned");
  reg_read(8'h02, "unaligned");
  reg_read(8'h83, "unmapped");
  reg_read(8'hFC, "unmapped");
  check(eif.abort_thresh == 8'd4, "abort_thresh port after reset");
  check(!eif.irq, "irq after reset");
endtask

// Every offset written with ones, then with partial strobes
task automatic test_access_types();
  $display("test: access types");
  seq.enabled = 0;
  for (int offset = 0; offset < 256; offset += 4) begin
    if (offset == R_CTRL) reg_write(8'(offset), 32'hFFFF_FFFE, 4'hF, "ones");
    else reg_write(8'(offset), 32'hFFFF_FFFF, 4'hF, "ones");
  end
  read_all("after ones");
  check(eif.abort_thresh == 8'hFF && eif.elog_sel == 4'hF, "threshold and selector ports");

  for (int offset = 0; offset < 256; offset += 4) begin
    bit [3:0] strb;
    strb = 4'($urandom_range(14));
    reg_write(8'(offset), $urandom, strb, "partial strobe");
  end
  read_all("after partial strobes");

  reg_write(R_ABORT_THRESH, 32'h0000_0100, 4'hF, "threshold zero low byte");
  reg_write(R_ABORT_THRESH, 32'h0000_0000, 4'hF, "threshold zero");
  reg_write(R_ABORT_THRESH, 32'h0000_0007, 4'hF, "threshold seven");
  reg_read(R_ABORT_THRESH);
  check(eif.abort_thresh == 8'd7, "abort_thresh port follows the register");
  reg_write(R_CQ_POP, 0, 4'hF, "pop of an empty queue");
  reg_write(R_INT_STATUS, 32'h1, 4'hF, "INT_STATUS.CQ write ignored");
  reg_read(R_INT_STATUS);

  // Clean up the job the ones pattern submitted
  seq.enabled = 1;
  wait_quiet();
  drain_completions();
endtask

// Job queue full, then sweep and lock
task automatic test_job_queue_full();
  int taken_before;
  $display("test: job queue full, sweep and lock");
  seq.enabled = 0;
  cycles(5);
  for (int job = 0; job < QUEUE_DEPTH; job++) submit_expect(random_desc(), 0, "filling");
  reg_read(R_STATUS, "eight queued");
  submit_expect(random_desc(), 1, "ninth");
  reg_read(R_STATUS, "after ninth");
  read_all("full queue");
  seq.enabled = 1;
  wait_quiet();
  drain_completions();

  // Sweep alone
  seq.enabled = 0;
  for (int job = 0; job < 3; job++) submit_expect(random_desc(), 0, "before sweep");
  @(negedge clk);
  sweep_on();
  seq.enabled  = 1;
  taken_before = st.jobs_taken;
  submit_expect(random_desc(), 1, "during sweep");
  reg_read(R_STATUS, "queued during sweep");
  cycles(50);
  check(st.jobs_taken == taken_before, "job started during the sweep");
  reg_read(R_STATUS, "still queued during sweep");
  @(negedge clk);
  sweep_off();
  wait_quiet();
  drain_completions();

  // Locked alone
  seq.enabled = 0;
  for (int job = 0; job < 3; job++) submit_expect(random_desc(), 0, "before lock");
  @(negedge clk);
  eif.locked = 1;
  st.locked = 1;
  model.int_lock = 1;
  seq.enabled = 1;
  taken_before = st.jobs_taken;
  submit_expect(random_desc(), 1, "while locked");
  cycles(50);
  check(st.jobs_taken == taken_before, "job started while locked");
  reg_read(R_STATUS, "queued while locked");
  reg_read(R_INT_STATUS, "lock edge");
  @(negedge clk);
  eif.locked = 0;
  st.locked  = 0;
  wait_quiet();
  drain_completions();
  reg_write(R_INT_STATUS, 32'h2, 4'hF, "clear lock");
  reg_read(R_INT_STATUS, "lock cleared");
endtask

// Completion queue full with no reads, then reads
task automatic test_cq_full();
  int pushed_before;
  int taken_before;
  bit got;
  int popped = 0;
  $display("test: completion queue full, then reads");
  seq.enabled   = 1;
  seq.run_min   = 2;
  seq.run_max   = 12;
  pushed_before = st.cpls_pushed;
  for (int job = 0; job < QUEUE_DEPTH; job++) submit_expect(random_desc(), 0, "first eight");
  wait_quiet();
  cycles(30);
  check(st.cpls.size() == QUEUE_DEPTH, $sformatf("completion queue holds %0d", st.cpls.size()));
  reg_read(R_STATUS, "completion queue full");
  for (int job = 0; job < QUEUE_DEPTH; job++) submit_expect(random_desc(), 0, "second eight");
  taken_before = st.jobs_taken;
  cycles(200);
  check(st.jobs_taken == taken_before, "job started with the completion queue full");
  reg_read(R_STATUS, "both queues full");
  while (popped < 2 * QUEUE_DEPTH) begin
    pop_completion(got);
    if (got) popped++;
    else cycles(3);
  end
  wait_quiet();
  check(st.cpls_pushed - pushed_before == 2 * QUEUE_DEPTH, "completions pushed");
  check(st.cpls.size() == 0 && st.jobs.size() == 0, "queues empty at the end");
  reg_read(R_STATUS, "drained");
  reg_read(R_CYC_JOB, "last job cycles");
endtask

// Random submissions and reads against the sequencer stand-in
task automatic test_random_jobs(int rounds);
  bit [1:0] resp;
  bit       got;
  int       accepted = 0;
  int       refused = 0;
  int       pushed_before;
  int       read_back = 0;
  $display("test: random job traffic");
  seq.enabled   = 1;
  seq.run_min   = 1;
  seq.run_max   = 40;
  pushed_before = st.cpls_pushed;
  for (int round = 0; round < rounds; round++) begin
    if ($urandom_range(99) < 55) begin
      submit(random_desc(), resp);
      if (resp == OKAY) accepted++;
      else refused++;
    end else begin
      pop_completion(got);
      if (got) read_back++;
    end
  end
  wait_quiet();
  while (st.cpls.size() != 0 || st.jobs.size() != 0 || st.busy) begin
    pop_completion(got);
    if (got) read_back++;
    else cycles(5);
  end
  check(read_back == st.cpls_pushed - pushed_before, $sformatf(
        "read %0d completions of %0d", read_back, st.cpls_pushed - pushed_before));
  check(accepted == st.cpls_pushed - pushed_before, $sformatf(
        "%0d jobs accepted, %0d completed", accepted, st.cpls_pushed - pushed_before));
  $display("  %0d accepted, %0d refused", accepted, refused);
endtask

task automatic test_interrupts();
  bit got;
  $display("test: interrupt");
  seq.enabled = 1;
  reg_write(R_INT_EN, 0);
  submit_expect(random_desc(), 0, "irq job");
  wait_quiet();
  check(!eif.irq, "irq with INT_EN clear");
  reg_read(R_INT_STATUS, "CQ pending");
  reg_write(R_INT_EN, 1);
  cycles(2);
  check(eif.irq, "irq with CQ enabled and a record pending");
  pop_completion(got);
  cycles(2);
  check(!eif.irq, "irq after the last record is popped");
  reg_write(R_INT_EN, 2);
  lock_engine();
  cycles(2);
  check(eif.irq == model.irq(), "irq on lock");
  check(eif.irq, "irq high after lock");
  reg_read(R_INT_STATUS, "locked");
  reg_read(R_STATUS, "locked");
  reg_write(R_INT_STATUS, 32'h2);
  cycles(2);
  check(!eif.irq, "irq after clearing LOCK");
  cycles(20);
  check(!eif.irq, "LOCK set again without a new edge");
  reg_read(R_INT_STATUS, "cleared while still locked");
  reg_write(R_CTRL, 1, 4'hF, "zeroize while locked");
  cycles(5);
  check(st.zeroize_seen == st.zeroize_expected, "zeroize command while locked");
  reset_block();
endtask

// Zeroize with a running job and queued jobs
task automatic test_zeroize_flush();
  $display("test: zeroize and flush");
  seq.enabled = 1;
  seq.run_min = 400;
  seq.run_max = 500;
  submit_expect(random_desc(), 0, "running job");
  while (!st.busy) @(negedge clk);
  seq.enabled = 0;
  for (int job = 0; job < 5; job++) submit_expect(random_desc(), 0, "queued");
  reg_read(R_STATUS, "before zeroize");
  reg_write(R_CTRL, 1, 4'hF, "zeroize");
  cycles(4);
  check(st.zeroize_seen == st.zeroize_expected, $sformatf(
        "zeroize command pulses %0d, expected %0d", st.zeroize_seen, st.zeroize_expected));
  reg_read(R_FLUSH, "after cancel");
  reg_read(R_STATUS, "during zeroize sweep");
  reg_write(R_CTRL, 1, 4'hF, "zeroize during sweep");
  cycles(4);
  check(st.zeroize_seen == st.zeroize_expected, "zeroize during the sweep ignored");
  submit_expect(random_desc(), 1, "submit during zeroize sweep");
  wait_quiet();
  reg_read(R_CQ_HEAD0, "cancelled record");
  reg_write(R_FLUSH, 32'h0000_001F, 4'hF, "FLUSH without bit 31");
  reg_read(R_FLUSH, "flush kept");
  reg_write(R_FLUSH, 32'h8000_0000, 4'hF, "FLUSH clear");
  reg_read(R_FLUSH, "flush cleared");
  seq.enabled = 1;
  seq.run_min = 3;
  seq.run_max = 20;
  drain_completions();
endtask

task automatic test_passthrough();
  $display("test: counters, error log and cycle registers");
  @(negedge clk);
  st.abort_count = 8'($urandom);
  st.retired = 6'($urandom);
  st.ecc_corr = $urandom;
  st.ecc_uncorr = $urandom;
  st.elog_count = 5'd5;
  eif.abort_count = st.abort_count;
  eif.retired_mask = st.retired;
  eif.ecc_corr_count = st.ecc_corr;
  eif.ecc_uncorr_count = st.ecc_uncorr;
  eif.elog_count = st.elog_count;
  for (int entry = 0; entry < 16; entry++) begin
    st.elog[entry]  = {$urandom, $urandom};
    elog_mem[entry] = st.elog[entry];
  end
  eif.mul_cyc_valid = 1;
  eif.mul_cyc = $urandom;
  model.cyc_mul = eif.mul_cyc;
  @(negedge clk);
  eif.mul_cyc_valid = 0;
  eif.mul_cyc = $urandom;
  for (int entry = 0; entry < 16; entry++) begin
    reg_write(R_ELOG_SEL, 32'(entry));
    check(eif.elog_sel == 4'(entry), "elog_sel port");
    reg_read(R_ELOG_DATA0, "elog");
    reg_read(R_ELOG_DATA1, "elog");
  end
  read_all("passthrough");
endtask

// Beat rules of the window, one region at a time
task automatic test_window_rules();
  bit [15:0] addr;
  $display("test: window rules");
  seq.enabled  = 0;
  hb.hold_mode = 1;

  // Idle engine
  window_write(4'h1, 16'h0000, 16, 3, 2'b01, 0, "key 0 idle");
  window_write(4'h2, 16'h1FF0, 2, 3, 2'b01, 0, "key 1 top idle");
  window_read(4'h3, 16'h0000, 16, 3, 2'b01, "key 0 read");
  window_read(4'h4, 16'h1000, 4, 3, 2'b01, "key 1 read");
  for (int slot = 0; slot < 4; slot++) begin
    addr = 16'h2000 + 16'(slot * 16'h800);
    window_write(4'(slot), addr, 32, 3, 2'b01, 0, "input");
    window_write(4'(slot), addr + 16'h03F8, 2, 3, 2'b01, 0, "input top");
    window_write(4'(slot), addr + 16'h0600, 8, 3, 2'b01, 0, "unused");
    window_read(4'(slot), addr, 32, 3, 2'b01, "input read");
    window_read(4'(slot), addr + 16'h0600, 8, 3, 2'b01, "unused read");
  end

  // Output regions
  preload(1024 + 1 * 256 + 128, 64);
  window_read(4'h6, 16'h2800 + 16'h0400, 8, 3, 2'b01, "closed output read");
  window_write(4'h6, 16'h2800 + 16'h0400, 4, 3, 2'b01, 0, "closed output write");
  open_slot(1);
  window_read(4'h7, 16'h2800 + 16'h0400, 64, 3, 2'b01, "open output read");
  window_write(4'h7, 16'h2800 + 16'h0400, 4, 3, 2'b01, 0, "open output write");
  window_read(4'h8, 16'h27F0, 6, 3, 2'b01, "across into slot 1 output");
  reg_read(R_STATUS, "slot 1 open");
  close_slot(1);
  window_read(4'h9, 16'h2800 + 16'h0400, 4, 3, 2'b01, "output read after close");
  open_slot(3);
  open_slot(2);
  reg_read(R_STATUS, "slots 2 and 3 open");

  // Running job
  set_busy(1, 1, 2);
  window_write(4'hA, 16'h1000, 8, 3, 2'b01, 0, "running key slot");
  window_write(4'hA, 16'h0100, 8, 3, 2'b01, 0, "other key slot");
  window_write(4'hB, 16'h3000, 8, 3, 2'b01, 0, "running input A");
  window_write(4'hB, 16'h3200, 8, 3, 2'b01, 0, "running input B");
  window_write(4'hB, 16'h33F8, 2, 3, 2'b01, 0, "running input to output");
  window_write(4'hB, 16'h3600, 8, 3, 2'b01, 0, "running unused");
  window_write(4'hC, 16'h3800, 8, 3, 2'b01, 0, "other input");
  window_read(4'hD, 16'h3000, 8, 3, 2'b01, "running input read");
  window_read(4'hD, 16'h1000, 2, 3, 2'b01, "running key read");
  set_busy(0, 0, 0);

  // Strobes, burst types, sizes, alignment and range
  window_write(4'hE, 16'h2100, 16, 3, 2'b01, 1, "partial strobes");
  window_write(4'hE, 16'h2200, 16, 3, 2'b01, 2, "some partial strobes");
  window_write(4'hF, 16'h2300, 4, 3, 2'b00, 0, "FIXED write");
  window_write(4'hF, 16'h2300, 4, 3, 2'b10, 0, "WRAP write");
  window_write(4'hF, 16'h2300, 4, 2, 2'b01, 0, "size 4 write");
  window_write(4'hF, 16'h2304, 4, 3, 2'b01, 0, "unaligned write");
  window_read(4'h1, 16'h2300, 4, 3, 2'b00, "FIXED read");
  window_read(4'h1, 16'h2300, 4, 3, 2'b10, "WRAP read");
  window_read(4'h1, 16'h2300, 4, 2, 2'b01, "size 4 read");
  window_read(4'h1, 16'h2301, 4, 3, 2'b01, "unaligned read");
  window_read(4'h2, 16'h2300, 4, 3, 2'b01, "untouched after bad bursts");
  window_write(4'h3, 16'h3FE0, 8, 3, 2'b01, 0, "write across the top");
  window_read(4'h3, 16'h3FE0, 8, 3, 2'b01, "read across the top");
  window_read(4'h3, 16'h8000, 4, 3, 2'b01, "read far out of range");
  window_write(4'h3, 16'hFFF8, 3, 3, 2'b01, 0, "write past 0xFFFF");

  // Double-bit error on one beat
  hb.poison[1024+40] = 1;
  window_read(4'h4, 16'h2000 + 16'(38 * 8), 4, 3, 2'b01, "ECC error beat");
  hb.poison[1024+40] = 0;
  compare_memory("after window rules");
  hb.hold_mode = 0;
endtask

// Long INCR bursts with IDs, reads and writes at once, engine holding HB
task automatic test_bursts(int rounds);
  $display("test: INCR bursts with backpressure and engine priority");
  seq.enabled = 0;
  set_busy(0, 0, 0);
  for (int round = 0; round < rounds; round++) begin
    int        read_beats;
    int        write_beats;
    bit [15:0] read_addr;
    bit [15:0] write_addr;
    bit        reads_low;
    hb.hold_mode  = $urandom_range(2);
    win.ready_pct = $urandom_range(100, 20);
    win.valid_pct = $urandom_range(100, 30);
    read_beats    = $urandom_range(256, 1);
    write_beats   = $urandom_range(256, 1);
    reads_low     = round[0];

    // Reads and writes use opposite halves of the I/O area so their order never matters
    read_addr     = (reads_low ? 16'h2000 : 16'h3000) + 16'(8 * $urandom_range(256 - read_beats));
    write_addr    = (reads_low ? 16'h3000 : 16'h2000) + 16'(8 * $urandom_range(256 - write_beats));
    if ($urandom_range(1)) write_addr += 16'h0400;
    fork
      window_write(4'($urandom), write_addr, write_beats, 3, 2'b01, 0, "random burst");
      window_read(4'($urandom), read_addr, read_beats, 3, 2'b01, "random burst");
    join
  end
  compare_memory("after random bursts");
  $display("  longest host wait %0d cycles", hb.max_wait);
  check(hb.max_wait >= 20, "engine never held the host off for long");
  hb.hold_mode  = 0;
  win.ready_pct = 60;
  win.valid_pct = 70;
endtask

// A 256-beat read with no backpressure runs at one beat per cycle
task automatic test_throughput();
  $display("test: burst throughput");
  hb.hold_mode  = 0;
  win.ready_pct = 100;
  win.valid_pct = 100;
  preload(1024, 256);
  window_read(4'h9, 16'h2000, 256, 3, 2'b01, "full-rate read");
  $display("  256-beat read took %0d cycles", win.read_cycles);
  check(win.read_cycles <= 256 + 8, $sformatf("256-beat read took %0d cycles", win.read_cycles));
  win.ready_pct = 60;
  win.valid_pct = 70;
endtask

// A sweep starting in the middle of a read burst turns the rest of it into SLVERR
task automatic test_sweep_mid_read();
  bit ok;
  int first_error;
  int bad;
  $display("test: sweep in the middle of a read burst");
  preload(1024 + 2 * 256 + 128, 64);
  open_slot(2);
  win.ready_pct = 30;
  fork
    win.read_burst(4'h2, 16'h3000 + 16'h0400, 8'd63, 3, 2'b01, ok);
    begin
      cycles(25);
      sweep_on();
      cycles(200);
      sweep_off();
    end
  join
  check(ok, "read burst across the sweep cut short");
  first_error = -1;
  bad = 0;
  for (int beat = 0; beat < win.rdata_q.size(); beat++) begin
    if (win.rresp_q[beat] == OKAY) begin
      if (first_error >= 0 || win.rdata_q[beat] != exp_mem[1024+2*256+128+beat]) bad++;
    end else begin
      if (first_error < 0) first_error = beat;
      if (win.rdata_q[beat] != 0) bad++;
    end
  end
  check(first_error > 0 && first_error < 64, $sformatf("first SLVERR beat %0d", first_error));
  check(bad == 0, $sformatf("%0d beats wrong around the sweep", bad));
  reg_read(R_STATUS, "after the sweep");
  win.ready_pct = 60;
  foreach (exp_mem[i]) exp_mem[i] = hb.mem[i];
endtask

// A write burst that meets a sweep is refused to its last beat, also for the beats
// that the master sends after the sweep, and the next burst is written again
task automatic test_sweep_mid_write();
  int sent = 0;
  bit b_seen = 0;
  $display("test: sweep in the middle of a write burst");
  set_busy(0, 0, 0);
  preload(1024 + 192, 4);
  @(negedge clk);
  axi.awvalid = 1;
  axi.awid = 4'h3;
  axi.awaddr = 16'h2600;
  axi.awlen = 8'd3;
  axi.awsize = 3;
  axi.awburst = 2'b01;
  axi.wvalid = 0;
  axi.bready = 0;
  #3;
  while (!axi.awready) begin
    @(negedge clk);
    #3;
  end
  @(negedge clk);
  axi.awvalid = 0;

  // One beat before the sweep
  axi.wvalid = 1;
  axi.wdata = {$urandom, $urandom};
  axi.wstrb = 8'hFF;
  axi.wlast = 0;
  #3;
  while (!axi.wready) begin
    @(negedge clk);
    #3;
  end
  @(negedge clk);
  axi.wvalid = 0;
  sent = 1;

  // The rest are offered during the sweep and taken after it
  sweep_on();
  hb.zero();
  foreach (exp_mem[i]) exp_mem[i] = 0;
  cycles(3);
  axi.wvalid = 1;
  axi.wdata = {$urandom, $urandom};
  axi.wlast = 0;
  fork
    begin
      cycles(40);
      sweep_off();
    end
    while (sent < 4) begin
      #3;
      check(!(axi.wready && eif.sweep_busy), "W beat taken during the sweep");
      if (axi.wready) begin
        sent++;
        @(negedge clk);
        axi.wdata = {$urandom, $urandom};
        axi.wlast = (sent == 3);
        axi.wvalid = (sent < 4);
      end else begin
        @(negedge clk);
      end
    end
  join
  axi.bready = 1;
  for (int guard = 0; guard < 100 && !b_seen; guard++) begin
    #3;
    if (axi.bvalid) begin
      b_seen = 1;
      check(axi.bresp == SLVERR && axi.bid == 4'h3, $sformatf(
            "burst across the sweep answered %0d, SLVERR expected", axi.bresp));
    end
    @(negedge clk);
  end
  axi.bready = 0;
  check(b_seen, "no B response for the burst across the sweep");
  compare_memory("write burst across the sweep");

  // The flag goes with the next burst
  window_write(4'h4, 16'h2600, 4);
  compare_memory("write burst after the sweep");
endtask

// A read burst whose beats wait for RREADY over a whole sweep returns SLVERR and zero
// on every beat that was not issued before the sweep
task automatic test_sweep_read_stalled();
  bit [63:0] preloaded[16];
  bit [63:0] data[$];
  bit [1:0] resp[$];
  int first_error = -1;
  int bad = 0;
  $display("test: sweep under a read burst that waits for RREADY");
  set_busy(0, 0, 0);
  preload(1024 + 192, 16);
  for (int i = 0; i < 16; i++) preloaded[i] = exp_mem[1024+192+i];
  @(negedge clk);
  axi.arvalid = 1;
  axi.arid = 4'h5;
  axi.araddr = 16'h2600;
  axi.arlen = 8'd15;
  axi.arsize = 3;
  axi.arburst = 2'b01;
  axi.rready = 0;
  #3;
  while (!axi.arready) begin
    @(negedge clk);
    #3;
  end
  @(negedge clk);
  axi.arvalid = 0;
  cycles(40);
  sweep_on();
  hb.zero();
  foreach (exp_mem[i]) exp_mem[i] = 0;
  cycles(40);
  sweep_off();
  cycles(3);
  axi.rready = 1;
  while (data.size() < 16) begin
    #3;
    if (axi.rvalid) begin
      data.push_back(axi.rdata);
      resp.push_back(axi.rresp);
    end
    @(negedge clk);
  end
  axi.rready = 0;
  foreach (data[beat]) begin
    if (resp[beat] == OKAY) begin
      if (first_error >= 0 || data[beat] != preloaded[beat]) bad++;
    end else begin
      if (first_error < 0) first_error = beat;
      if (resp[beat] != SLVERR || data[beat] != 0) bad++;
    end
  end
  check(first_error > 0 && first_error <= 8, $sformatf("first SLVERR beat %0d", first_error));
  check(bad == 0, $sformatf("%0d beats wrong around the sweep with RREADY low", bad));
endtask

// Reset in the middle of bursts and register traffic
task automatic test_reset_mid_traffic();
  int resets_before;
  $display("test: reset in mid-traffic");
  seq.enabled   = 1;
  seq.run_min   = 5;
  seq.run_max   = 60;
  hb.hold_mode  = 1;
  resets_before = reset_count;
  fork
    begin
      bit [1:0] resp;
      for (int job = 0; job < 20 && reset_count == resets_before; job++)
      submit(random_desc(), resp);
    end
    begin
      bit [1:0] resp;
      bit       ok;
      win.wdata_q.delete();
      win.wstrb_q.delete();
      for (int beat = 0; beat < 256; beat++) begin
        win.wdata_q.push_back({$urandom, $urandom});
        win.wstrb_q.push_back(8'hFF);
      end
      win.write_burst(4'h1, 16'h2000, 8'd255, 3, 2'b01, resp, ok);
      check(!ok, "write burst finished across reset");
    end
    begin
      bit ok;
      win.read_burst(4'h2, 16'h3000, 8'd255, 3, 2'b01, ok);
      check(!ok, "read burst finished across reset");
    end
    begin
      cycles($urandom_range(150, 60));
      apply_reset(3);
      finish_reset_sweep(0);
    end
  join
  cycles(SWEEP_CYCLES - 200);
  sweep_off();
  hb.hold_mode = 0;
  read_all("after reset in traffic");
  window_write(4'h3, 16'h2000, 8, 3, 2'b01, 0, "after reset");
  window_read(4'h3, 16'h2000, 8, 3, 2'b01, "after reset");
  submit_expect(random_desc(), 0, "after reset");
  wait_quiet();
  drain_completions();
endtask

// A second AR waits while the first read data is still held by the master
task automatic test_axil_overlap();
  int early = 0;
  $display("test: AXI4-Lite read while a response is pending");
  @(negedge clk);
  axil.arvalid = 1;
  axil.araddr  = R_ID;
  axil.rready  = 0;
  #3;
  while (!axil.arready) begin
    @(negedge clk);
    #3;
  end
  @(negedge clk);
  axil.araddr = R_ABORT_THRESH;
  for (int cycle = 0; cycle < 6; cycle++) begin
    #3;
    if (axil.arready) early++;
    @(negedge clk);
  end
  check(early == 0, "second AR taken while the first R was pending");
  check(axil.rvalid && axil.rdata == 32'h4C4B_4101, "first read data lost behind a second AR");
  axil.rready = 1;
  #3;
  @(negedge clk);
  while (!axil.arready) begin
    #3;
    if (axil.arready) break;
    @(negedge clk);
  end
  @(negedge clk);
  axil.arvalid = 0;
  while (!axil.rvalid) @(negedge clk);
  check(axil.rdata == {24'd0, model.thresh}, "second read data");
  @(negedge clk);
  axil.rready = 0;
endtask

// W data of a later burst is not taken before its AW
task automatic test_axi_early_wdata();
  int early = 0;
  bit aw_done = 0;
  bit w_done = 0;
  $display("test: AXI4 write data ahead of its burst");
  set_busy(0, 0, 0);
  hb.hold_mode = 3;
  @(negedge clk);
  axi.awvalid = 1;
  axi.awid = 4'h6;
  axi.awaddr = 16'h2040;
  axi.awlen = 0;
  axi.awsize = 3;
  axi.awburst = 2'b01;
  axi.wvalid = 1;
  axi.wdata = {$urandom, $urandom};
  axi.wstrb = 8'hFF;
  axi.wlast = 1;
  axi.bready = 0;
  exp_mem[1024+8] = axi.wdata;
  while (!(aw_done && w_done)) begin
    #3;
    if (axi.awvalid && axi.awready) aw_done = 1;
    if (axi.wvalid && axi.wready) w_done = 1;
    @(negedge clk);
    if (aw_done) axi.awvalid = 0;
    if (w_done) axi.wvalid = 0;
  end

  // The next burst's data arrives while the engine still holds HB
  @(negedge clk);
  axi.wvalid = 1;
  axi.wdata = {$urandom, $urandom};
  exp_mem[1024+9] = axi.wdata;
  for (int cycle = 0; cycle < 10; cycle++) begin
    #3;
    if (axi.wready) early++;
    @(negedge clk);
  end
  check(early == 0, "W beat taken with no burst open");
  hb.hold_mode = 0;
  axi.bready   = 1;
  #3;
  while (!axi.bvalid) begin
    @(negedge clk);
    #3;
  end
  check(axi.bresp == OKAY && axi.bid == 4'h6, "first burst response");
  @(negedge clk);
  axi.bready = 0;

  // Its AW follows and the waiting beat goes with it
  axi.awvalid = 1;
  axi.awid = 4'h7;
  axi.awaddr = 16'h2048;
  aw_done = 0;
  w_done = 0;
  while (!(aw_done && w_done)) begin
    #3;
    if (axi.awvalid && axi.awready) aw_done = 1;
    if (axi.wvalid && axi.wready) w_done = 1;
    @(negedge clk);
    if (aw_done) axi.awvalid = 0;
    if (w_done) axi.wvalid = 0;
  end
  axi.bready = 1;
  #3;
  while (!axi.bvalid) begin
    @(negedge clk);
    #3;
  end
  check(axi.bresp == OKAY && axi.bid == 4'h7, "second burst response");
  @(negedge clk);
  axi.bready = 0;
  compare_memory("early W");
endtask

task automatic run_tests();
  test_first_cycle_after_reset();
  test_submit_after_reset();
  test_reset_values();
  test_access_types();
  test_submit_at_sweep_end();
  test_job_queue_full();
  test_cq_full();
  test_random_jobs(300);
  test_interrupts();
  test_zeroize_flush();
  test_passthrough();
  test_window_rules();
  test_bursts(40);
  test_throughput();
  test_sweep_mid_read();
  test_sweep_mid_write();
  test_sweep_read_stalled();
  test_axil_overlap();
  test_axi_early_wdata();
  test_reset_mid_traffic();
  test_random_jobs(200);
endtask
