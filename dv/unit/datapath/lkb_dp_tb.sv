// Datapath unit testbench: lkb_mmarray, lkb_fadd and lkb_resid against the reference model

`include "lkb_defs.vh"

module lkb_dp_tb;
  import lkb_dp_pkg::*;

  import "DPI-C" function void lkb_dp_exit(input int code);

  localparam int NUM_PE = `LKB_NUM_PE;
  localparam int MAX_WORDS = `LKB_MAX_WORDS;
  localparam int NRD = `LKB_NUM_RD;
  localparam int SW = `LKB_SIDE_W;
  localparam int FLUSH_LIMIT = 40;
  localparam longint RUN_LIMIT = 64'd30_000_000;

  // Clock, reset and cycle count
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  always #5 clk = ~clk;

  // Stand-ins for lkb_seq and lkb_fmgr
  logic op_issue = 1'b0;
  logic [`LKB_OP_W-1:0] op_desc = '0;
  logic fmgr_flush = 1'b0;
  logic tb_flush = 1'b0;
  logic sb_commit = 1'b0;
  logic sb_commit_chain = 1'b0;

  // The chain retry test runs the real lkb_fmgr in place of the stand-in
  bit use_fmgr = 1'b0;
  wire fm_commit;
  wire fm_commit_chain;
  wire fm_flush;
  wire dp_flush = use_fmgr ? fm_flush : (fmgr_flush | tb_flush);
  wire op_commit = use_fmgr ? fm_commit : sb_commit;
  wire commit_chain = use_fmgr ? fm_commit_chain : sb_commit_chain;
  logic tags_clear = 1'b0;
  logic sweep_busy = 1'b1;
  logic [NUM_PE-1:0] retired_mask = '0;

  // Datapath wiring, named as in lkb_top
  wire arr_ready;
  wire fadd_ready;
  wire arr_idle;
  wire fadd_idle;
  wire resid_idle;
  wire [NRD-1:0] rd_valid;
  wire [NRD*`LKB_DWORD_W-1:0] rd_data;
  wire [NRD*SW-1:0] rd_side_out;
  wire wr_req;
  wire [`LKB_BANK_W-1:0] wr_bank;
  wire [`LKB_ROW_W-1:0] wr_row;
  wire [`LKB_DWORD_W-1:0] wr_data;
  wire [SW-1:0] wr_side;
  wire res_valid;
  wire [`LKB_CSW_W-1:0] res_word;
  wire res_chain;
  wire res_first;
  wire res_last;
  wire q_valid;
  wire [`LKB_WORD_W-1:0] q_data;
  wire q_chain;
  wire qf_valid;
  wire [`LKB_WORD_W-1:0] qf_data;
  wire qf_chain;
  wire [2*`LKB_RES_W-1:0] ctx_res_b;
  wire [2*`LKB_RES_W-1:0] ctx_res_nt;
  wire fadd_done;
  wire fadd_done_chain;
  wire flag_lt;
  wire flag_eq;
  wire flag_neg;
  wire op_end;
  wire op_end_chain;
  wire op_end_ok;
  wire arr_alarm_valid;
  wire [`LKB_ALARM_W-1:0] arr_alarm;
  wire fadd_alarm_valid;
  wire [`LKB_ALARM_W-1:0] fadd_alarm;
  wire resid_alarm_valid;
  wire [`LKB_ALARM_W-1:0] resid_alarm;
  wire arr_alarm_one;
  wire arr_alarm2_valid;
  wire [`LKB_ALARM_W-1:0] arr_alarm2;
  wire fadd_alarm_one;
  wire resid_alarm_one;
  wire [3:0] arr_rd_req;
  wire [4*`LKB_BANK_W-1:0] arr_rd_bank;
  wire [4*`LKB_ROW_W-1:0] arr_rd_row;
  wire [4*SW-1:0] arr_rd_side;
  wire [2:0] fadd_rd_req;
  wire [3*`LKB_BANK_W-1:0] fadd_rd_bank;
  wire [3*`LKB_ROW_W-1:0] fadd_rd_row;
  wire [3*SW-1:0] fadd_rd_side;

  // SEQ_E is not used by the datapath
  wire [NRD-1:0] rd_req = {1'b0, fadd_rd_req, arr_rd_req};
  wire [NRD*`LKB_BANK_W-1:0] rd_bank = {{`LKB_BANK_W{1'b0}}, fadd_rd_bank, arr_rd_bank};
  wire [NRD*`LKB_ROW_W-1:0] rd_row = {{`LKB_ROW_W{1'b0}}, fadd_rd_row, arr_rd_row};
  wire [NRD*SW-1:0] rd_side = {{SW{1'b0}}, fadd_rd_side, arr_rd_side};

  lkb_mmarray #(
      .NUM_PE   (NUM_PE),
      .MAX_WORDS(MAX_WORDS)
  ) u_mmarray (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_issue    (op_issue),
      .op_desc     (op_desc),
      .ready       (arr_ready),
      .flush       (dp_flush),
      .idle        (arr_idle),
      .retired_mask(retired_mask),
      .ctx_res_b   (ctx_res_b),
      .ctx_res_nt  (ctx_res_nt),
      .rd_req      (arr_rd_req),
      .rd_bank     (arr_rd_bank),
      .rd_row      (arr_rd_row),
      .rd_side     (arr_rd_side),
      .rd_valid    (rd_valid[3:0]),
      .rd_data     (rd_data[4*`LKB_DWORD_W-1:0]),
      .res_valid   (res_valid),
      .res_word    (res_word),
      .res_chain   (res_chain),
      .res_first   (res_first),
      .res_last    (res_last),
      .q_valid     (q_valid),
      .q_data      (q_data),
      .q_chain     (q_chain),
      .qf_valid    (qf_valid),
      .qf_data     (qf_data),
      .qf_chain    (qf_chain),
      .alarm_valid (arr_alarm_valid),
      .alarm       (arr_alarm),
      .alarm_one   (arr_alarm_one),
      .alarm2_valid(arr_alarm2_valid),
      .alarm2      (arr_alarm2)
  );

  // Residue of every engine write as the memory stores it, one cycle after the request
  wire                        vec_branch;
  wire [      `LKB_RES_W-1:0] vec_high;
  reg                         mem_wr_valid;
  reg                         mem_wr_chain;
  reg  [    2*`LKB_RES_W-1:0] mem_wr_res;

  always @(posedge clk) begin
    mem_wr_valid <= rst_n && wr_req;
    mem_wr_chain <= wr_side[`LKB_SIDE_CHAIN];
    mem_wr_res[`LKB_RES_W-1:0] <= wr_side[0] ? 16'(wr_data[31:0] % 32'd65535) : 16'd0;
    mem_wr_res[2*`LKB_RES_W-1:`LKB_RES_W] <= wr_side[1] ? 16'(wr_data[63:32] % 32'd65535) : 16'd0;
  end

  lkb_fadd u_fadd (
      .clk        (clk),
      .rst_n      (rst_n),
      .op_issue   (op_issue),
      .op_desc    (op_desc),
      .ready      (fadd_ready),
      .flush      (dp_flush),
      .idle       (fadd_idle),
      .rd_req     (fadd_rd_req),
      .rd_bank    (fadd_rd_bank),
      .rd_row     (fadd_rd_row),
      .rd_side    (fadd_rd_side),
      .rd_valid   (rd_valid[6:4]),
      .rd_data    (rd_data[7*`LKB_DWORD_W-1:4*`LKB_DWORD_W]),
      .wr_req     (wr_req),
      .wr_bank    (wr_bank),
      .wr_row     (wr_row),
      .wr_data    (wr_data),
      .wr_side    (wr_side),
      .res_valid  (res_valid),
      .res_word   (res_word),
      .res_chain  (res_chain),
      .res_first  (res_first),
      .res_last   (res_last),
      .done       (fadd_done),
      .done_chain (fadd_done_chain),
      .flag_lt    (flag_lt),
      .flag_eq    (flag_eq),
      .flag_neg   (flag_neg),
      .vec_branch (vec_branch),
      .vec_high   (vec_high),
      .alarm_valid(fadd_alarm_valid),
      .alarm      (fadd_alarm),
      .alarm_one  (fadd_alarm_one)
  );

  lkb_resid u_resid (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_issue    (op_issue),
      .op_desc     (op_desc),
      .flush       (dp_flush),
      .idle        (resid_idle),
      .tags_clear  (tags_clear),
      .sweep_busy  (sweep_busy),
      .rd_valid    (rd_valid),
      .rd_data     (rd_data),
      .rd_side     (rd_side_out),
      .wr_req      (wr_req),
      .wr_data     (wr_data),
      .wr_side     (wr_side),
      .q_valid     (q_valid),
      .q_data      (q_data),
      .q_chain     (q_chain),
      .qf_valid    (qf_valid),
      .qf_data     (qf_data),
      .qf_chain    (qf_chain),
      .ctx_res_b   (ctx_res_b),
      .ctx_res_nt  (ctx_res_nt),
      .vec_branch  (vec_branch),
      .vec_high    (vec_high),
      .mem_wr_valid(mem_wr_valid),
      .mem_wr_chain(mem_wr_chain),
      .mem_wr_res  (mem_wr_res),
      .fadd_done   (fadd_done),
      .fadd_chain  (fadd_done_chain),
      .op_end      (op_end),
      .op_end_chain(op_end_chain),
      .op_end_ok   (op_end_ok),
      .commit      (op_commit),
      .commit_chain(commit_chain),
      .alarm_valid (resid_alarm_valid),
      .alarm       (resid_alarm),
      .alarm_one   (resid_alarm_one)
  );

  // Fault manager for the chain retry tests. The testbench stands in for lkb_opmem's ECC alarm.
  logic fm_job_start = 1'b0;
  logic ecc_alarm_valid = 1'b0;
  logic [`LKB_ALARM_W-1:0] ecc_alarm = '0;
  logic ecc_alarm_one = 1'b0;
  wire fm_retry;
  wire fm_abort;
  wire fm_retry_one;
  wire [NUM_PE-1:0] fm_retired_mask;
  wire [`LKB_ELOG_W-1:0] fm_elog_data;
  wire [4:0] fm_elog_count;
  wire fm_sweep_req;
  wire fm_seq_stop;
  wire fm_cancel;
  wire fm_locked;
  wire [7:0] fm_abort_count;

  lkb_fmgr #(
      .NUM_PE(NUM_PE)
  ) u_fmgr (
      .clk              (clk),
      .rst_n            (rst_n && use_fmgr),
      .arr_alarm_valid  (arr_alarm_valid),
      .arr_alarm        (arr_alarm),
      .arr_alarm_one    (arr_alarm_one),
      .arr_alarm2_valid (arr_alarm2_valid),
      .arr_alarm2       (arr_alarm2),
      .fadd_alarm_valid (fadd_alarm_valid),
      .fadd_alarm       (fadd_alarm),
      .fadd_alarm_one   (fadd_alarm_one),
      .resid_alarm_valid(resid_alarm_valid),
      .resid_alarm      (resid_alarm),
      .resid_alarm_one  (resid_alarm_one),
      .seq_alarm_valid  (1'b0),
      .seq_alarm        ('0),
      .mem_alarm_valid  (ecc_alarm_valid),
      .mem_alarm        (ecc_alarm),
      .mem_alarm_one    (ecc_alarm_one),
      .op_issue         (op_issue),
      .op_desc          (op_desc),
      .op_end           (op_end),
      .op_end_chain     (op_end_chain),
      .op_end_ok        (op_end_ok),
      .job_start        (fm_job_start),
      .job_end          (1'b0),
      .job_tag          (16'h0001),
      .arr_idle         (arr_idle),
      .fadd_idle        (fadd_idle),
      .resid_idle       (resid_idle),
      .op_commit        (fm_commit),
      .op_retry         (fm_retry),
      .op_abort         (fm_abort),
      .commit_chain     (fm_commit_chain),
      .retry_one        (fm_retry_one),
      .dp_flush         (fm_flush),
      .retired_mask     (fm_retired_mask),
      .zeroize_cmd      (1'b0),
      .abort_thresh     (8'hFF),
      .sweep_busy       (1'b0),
      .sweep_req        (fm_sweep_req),
      .seq_stop         (fm_seq_stop),
      .cancel           (fm_cancel),
      .locked           (fm_locked),
      .abort_count      (fm_abort_count),
      .elog_sel         (4'd0),
      .elog_data        (fm_elog_data),
      .elog_count       (fm_elog_count)
  );

  // What the fault manager did, per chain
  int fm_commits[2] = '{0, 0};
  longint fm_commit_cycle[2];
  int fm_retries_one[2] = '{0, 0};
  int fm_retries_all = 0;
  int fm_aborts = 0;
  int fm_flushes = 0;
  always @(posedge clk) begin
    if (rst_n && use_fmgr) begin
      if (fm_commit) begin
        fm_commits[fm_commit_chain]++;
        fm_commit_cycle[fm_commit_chain] = cycle;
      end
      if (fm_retry && fm_retry_one) fm_retries_one[fm_commit_chain]++;
      if (fm_retry && !fm_retry_one) fm_retries_all++;
      if (fm_abort) fm_aborts++;
      if (fm_flush) fm_flushes++;
      if (trace_flags && (arr_alarm_valid || fadd_alarm_valid || resid_alarm_valid || op_end ||
                          fm_flush || fm_retry || fm_commit))
        $display(
            "trace %0d: alarms %b%b%b one %b%b%b chain %b%b%b end %b/%b/%b flush %b retry %b/%b commit %b/%b state %0d",
            cycle, arr_alarm_valid, fadd_alarm_valid, resid_alarm_valid, arr_alarm_one,
            fadd_alarm_one, resid_alarm_one, arr_alarm[`LKB_AL_CHAIN], fadd_alarm[`LKB_AL_CHAIN],
            resid_alarm[`LKB_AL_CHAIN], op_end, op_end_chain, op_end_ok, fm_flush, fm_retry,
            fm_retry_one, fm_commit, fm_commit_chain, u_fmgr.state_reg);
    end
  end

  lkb_dp_mem u_mem (
      .clk        (clk),
      .rst_n      (rst_n),
      .rd_req     (rd_req),
      .rd_bank    (rd_bank),
      .rd_row     (rd_row),
      .rd_side    (rd_side),
      .rd_valid   (rd_valid),
      .rd_data    (rd_data),
      .rd_side_out(rd_side_out),
      .wr_req     (wr_req),
      .wr_bank    (wr_bank),
      .wr_row     (wr_row),
      .wr_data    (wr_data),
      .wr_side    (wr_side)
  );

  // Scoreboard and model
  lkb_dp_score score = new;
  lkb_rng rng;
  string test_name;
  int seed;

  // Alarm record as seen at the unit outputs
  typedef struct {
    longint cycle;
    string unit;
    bit [`LKB_ALARM_W-1:0] alarm;
  } alarm_rec_t;

  alarm_rec_t alarms[$];

  // A force needs a module-level source, so faults take their value from here
  logic fault_bit = 1'b0;
  logic [`LKB_WORD_W-1:0] fault_word = '0;
  logic [`LKB_RES_W-1:0] fault_res = '0;
  logic [NRD*`LKB_DWORD_W-1:0] fault_rows = '0;
  bit expect_alarms = 1'b0;
  bit alarm_pending = 1'b0;

  // Per-chain completion counters kept by the fault manager stand-in
  int ends[2] = '{0, 0};
  int commits[2] = '{0, 0};
  int failed_ends[2] = '{0, 0};
  int flushes = 0;
  longint end_cycle[2];

  // Quotient streams, per chain
  bit [31:0] q_seen[2][$];
  bit [31:0] qf_seen[2][$];

  function automatic string alarm_text(bit [`LKB_ALARM_W-1:0] a);
    return $sformatf(
        "src=%0d pe=%0d word=%0d iter=%0d chain=%0d detail=%04h",
        a[`LKB_AL_SRC],
        a[`LKB_AL_PE],
        a[`LKB_AL_WORD],
        a[`LKB_AL_ITER],
        a[`LKB_AL_CHAIN],
        a[`LKB_AL_DETAIL]
    );
  endfunction

  // Fault manager stand-in: commit at op_end when nothing alarmed, else flush
  int flush_wait = -1;
  always @(posedge clk) begin
    if (!rst_n) begin
      sb_commit       <= 1'b0;
      sb_commit_chain <= 1'b0;
      alarm_pending <= 1'b0;
      flush_wait = -1;
    end else begin
      sb_commit <= 1'b0;

      if (arr_alarm_valid) alarms.push_back('{cycle, "mmarray", arr_alarm});
      if (fadd_alarm_valid) alarms.push_back('{cycle, "fadd", fadd_alarm});
      if (resid_alarm_valid) alarms.push_back('{cycle, "resid", resid_alarm});
      if ((arr_alarm_valid || fadd_alarm_valid || resid_alarm_valid) && !expect_alarms) begin
        if (arr_alarm_valid)
          score.check(0, {"alarm on a fault-free run, mmarray ", alarm_text(arr_alarm)});
        if (fadd_alarm_valid)
          score.check(0, {"alarm on a fault-free run, fadd ", alarm_text(fadd_alarm)});
        if (resid_alarm_valid)
          score.check(0, {"alarm on a fault-free run, resid ", alarm_text(resid_alarm)});
      end
      // A flush from the test itself stands for the fault manager's own, so it also drops the
      // alarms seen so far
      // With the real lkb_fmgr in charge the stand-in follows no alarms, so that its own commit
      // count still serves the operations the test runs around the faulted pairs.
      if (tb_flush || use_fmgr) alarm_pending <= 1'b0;
      else if (arr_alarm_valid || fadd_alarm_valid || resid_alarm_valid) alarm_pending <= 1'b1;

      if (q_valid) q_seen[q_chain].push_back(q_data);
      if (qf_valid) qf_seen[qf_chain].push_back(qf_data);

      if (op_end) begin
        ends[op_end_chain]++;
        end_cycle[op_end_chain] = cycle;
        if (op_end_ok && (use_fmgr || (!alarm_pending && !arr_alarm_valid && !fadd_alarm_valid &&
                                       !resid_alarm_valid))) begin
          sb_commit       <= 1'b1;
          sb_commit_chain <= op_end_chain;
          commits[op_end_chain]++;
        end else begin
          failed_ends[op_end_chain]++;
          if (!use_fmgr) flush_wait = 0;
        end
      end

      // Idle check after a flush
      if (flush_wait >= 0) begin
        if (flush_wait > 1 && arr_idle && fadd_idle && resid_idle) begin
          flush_wait = -1;
          flushes++;
          alarm_pending <= 1'b0;
        end else if (flush_wait > FLUSH_LIMIT + 1) begin
          score.check(0, $sformatf("datapath not idle %0d cycles after dp_flush", FLUSH_LIMIT));
          flush_wait = -1;
          flushes++;
          alarm_pending <= 1'b0;
        end else flush_wait++;
      end
    end
    cycle <= cycle + 1;
  end

  // The fault manager pulses dp_flush in the cycle after it decides
  always @(posedge clk)
    fmgr_flush <= rst_n && op_end && !(op_end_ok && !alarm_pending &&
                                   !arr_alarm_valid && !fadd_alarm_valid && !resid_alarm_valid);

  // Flag trace for debugging
  bit trace_flags = 1'b0;
  always @(posedge clk)
    if (trace_flags && fadd_done)
      $display(
          "trace %0d: done chain=%b lt=%b eq=%b neg=%b",
          cycle,
          fadd_done_chain,
          flag_lt,
          flag_eq,
          flag_neg
      );

  // Watchdog
  always @(posedge clk)
    if (cycle > RUN_LIMIT) begin
      score.check(0, $sformatf("watchdog: run passed %0d cycles", RUN_LIMIT));
      finish_test();
    end

  // Quotient loop probe: the cycle each PE resolves its quotient
  longint resolve_cycles[NUM_PE][$];
  for (genvar k = 0; k < NUM_PE; k++) begin : g_probe
    always @(posedge clk)
      if (rst_n && u_mmarray.g_pe[k].u_pe.resolve_valid)
        resolve_cycles[k].push_back(cycle);
  end

  function automatic void finish_test();
    if (u_mem.conflicts != 0) begin
      score.failed++;
      $display("FAIL %0d cycles with two requests on one bank", u_mem.conflicts);
      u_mem.conflicts = 0;
    end
    $display("%s: %0d cycles, %0d row reads, %0d row writes", test_name, cycle, u_mem.reads,
             u_mem.writes);
    $display("%0d passed, %0d failed", score.passed, score.failed);
    lkb_dp_exit((score.failed == 0 && score.passed > 0) ? 0 : 1);
  endfunction

  // Extra idle cycles before every issue (+gap=N), to tell timing from data
  int issue_gap = 0;

  int sizes_all[] = '{1, 2, 3, 16, 17, 32, 33, 64, 127, 128};
  int sizes[$];

  // Test procedures. They live in a class so that Verilator compiles each one
  // as its own coroutine instead of inlining every call into one process.
  class lkb_dp_test;

    //--------------------------------------------------------------------------
    // Sequencer stand-in
    //--------------------------------------------------------------------------

    // The testbench drives and samples on the falling edge to stay clear of the DUT
    task automatic tick();
      @(negedge clk);
    endtask

    task automatic wait_cycles(int n);
      repeat (n) tick();
    endtask

    longint issue_cycle[2];
    int issue_commits[2];
    int issue_fails[2];

    task automatic issue(lkb_dp_op op);
      int waited = 0;
      wait_cycles(issue_gap);
      while (!(op.is_array() ? arr_ready : fadd_ready)) begin
        tick();
        waited++;
        if (waited > 100_000) begin
          score.check(0, {"watchdog: never ready for ", op.describe()});
          finish_test();
        end
      end
      if (op.is_array()) begin
        q_seen[op.chain].delete();
        qf_seen[op.chain].delete();
      end
      issue_commits[op.chain] = commits[op.chain];
      issue_fails[op.chain] = failed_ends[op.chain];
      op_issue = 1'b1;
      op_desc = op.pack();
      issue_cycle[op.chain] = cycle;
      tick();
      op_issue = 1'b0;
      op_desc  = '0;
    endtask

    // Wait for the end of an operation on a chain; 1 when it committed
    task automatic wait_end(input lkb_dp_op op, input int limit, output bit committed);
      int commit_start = issue_commits[op.chain];
      int fail_start = issue_fails[op.chain];
      int waited = 0;
      while (commits[op.chain] == commit_start && failed_ends[op.chain] == fail_start) begin
        tick();
        waited++;
        if (waited > limit) begin
          score.check(0, $sformatf(
                      "watchdog: no op_end within %0d cycles for %s", limit, op.describe()));
          finish_test();
        end
      end
      committed = commits[op.chain] != commit_start;
      // Let the commit pulse and any flush settle
      tick();
      while (flush_wait >= 0) tick();
    endtask

    function automatic int op_limit(lkb_dp_op op);
      int active = NUM_PE - $countones(retired_mask);
      int m = op.len_a + 2;
      if (op.is_array()) return 2000 + (m / active + 2) * (op.len_n + op.len_b + 16) * 4;
      return 2000 + 8 * (op.len_a + op.len_b + op.len_n + op.len_d);
    endfunction

    task automatic run_op(input lkb_dp_op op, output bit committed);
      issue(op);
      wait_end(op, op_limit(op), committed);
    endtask

    // Memory backdoor
    function automatic big_t mem_read(int bank, int addr, int words);
      big_t v = 0;
      for (int i = 0; i < words; i++) v[32*i+:32] = u_mem.peek(bank, addr + i);
      return v;
    endfunction

    function automatic void mem_write(int bank, int addr, big_t v, int words);
      for (int i = 0; i < words; i++) u_mem.poke(bank, addr + i, word_of(v, i));
    endfunction

    // Host bank staging area for COPY, reused round robin
    int hb_next = 0;
    function automatic int hb_stage(big_t v, int words);
      int addr;
      if (hb_next + words + 2 > `LKB_BANK_WORDS) hb_next = 0;
      addr = hb_next;
      hb_next = (hb_next + words + 2) & ~1;
      mem_write(BANK_HB, addr, v, words);
      return addr;
    endfunction

    // Put a value into a slot through COPY from HB, so that its tag is committed
    task automatic load_slot(int bank, int addr, int slot, big_t v, int words, int len_n = 1,
                             bit chain = 0, int ctx = 0);
      lkb_dp_op op = new;
      bit committed;
      op.name  = "load";
      op.opc   = `LKB_OP_COPY;
      op.chain = chain;
      op.ctx   = ctx;
      op.len_a = words;
      op.len_b = 0;
      op.len_n = len_n;
      op.len_d = words;
      op.src_a = new(BANK_HB, hb_stage(v, words), `LKB_SLOT_HB);
      op.src_b = new(BANK_HB, 0, `LKB_SLOT_HB);
      op.dst   = new(bank, addr, slot);
      run_op(op, committed);
      score.check(committed, {"load did not commit: ", op.describe()});
      score.check_value({"load ", op.describe()}, v, mem_read(bank, addr, words), words, hex_words(
                        v, words > 8 ? 8 : words));
    endtask

    // Modulus context: N, N tilde and N' in MD at the context base
    big_t ctx_n  [3];
    int   ctx_len[3];

    task automatic load_ctx(int ctx, big_t n, int len_n);
      int   base = ctx * 1024;
      int   slot = `LKB_SLOT_MOD + 3 * ctx;
      big_t np = big_t'(lkb_dp_ref::nprime(n));
      ctx_n[ctx]   = n;
      ctx_len[ctx] = len_n;
      load_slot(BANK_MD, base + 0, slot + 0, n, len_n, len_n, 0, ctx);
      load_slot(BANK_MD, base + 256, slot + 1, lkb_dp_ref::ntilde(n), len_n, len_n, 0, ctx);
      load_slot(BANK_MD, base + 512, slot + 2, np, 2, len_n, 0, ctx);
    endtask

    //--------------------------------------------------------------------------
    // Array operations
    //--------------------------------------------------------------------------

    // Slots of the two chains: A and B share the chain's first bank, D goes to the second
    function automatic lkb_dp_op mm_op(bit chain, int ctx, int len_a);
      lkb_dp_op op = new;
      int bank_in = chain ? BANK_W2 : BANK_W0;
      int bank_out = chain ? BANK_W3 : BANK_W1;
      op.name  = "MM";
      op.opc   = `LKB_OP_MM;
      op.chain = chain;
      op.ctx   = ctx;
      op.len_a = len_a;
      op.len_n = ctx_len[ctx];
      op.len_b = ctx_len[ctx] + 1;
      op.len_d = ctx_len[ctx] + 1;
      op.src_a = new(bank_in, 0, bank_in * 4 + 0);
      op.src_b = new(bank_in, 2048, bank_in * 4 + 2);
      op.dst   = new(bank_out, 0, bank_out * 4 + 0);
      return op;
    endfunction

    task automatic load_operands(lkb_dp_op op, big_t a, big_t b);
      load_slot(op.src_a.bank, op.src_a.addr, op.src_a.slot, a, op.len_a, op.len_n, op.chain,
                op.ctx);
      load_slot(op.src_b.bank, op.src_b.addr, op.src_b.slot, b, op.len_b, op.len_n, op.chain,
                op.ctx);
    endtask

    function automatic string mm_inputs(lkb_dp_op op, big_t a, big_t b);
      int active = NUM_PE - $countones(retired_mask);
      string n_text = hex_words(ctx_n[op.ctx], op.len_n > 6 ? 6 : op.len_n);
      string a_text = hex_words(a, op.len_a > 6 ? 6 : op.len_a);
      string b_text = hex_words(b, op.len_b > 6 ? 6 : op.len_b);
      return $sformatf(
          "%s seed=%0d active=%0d N(low)=%s A(low)=%s B(low)=%s",
          op.describe(),
          seed,
          active,
          n_text,
          a_text,
          b_text
      );
    endfunction

    // Result, quotient stream and the model's own consistency for one MM
    function automatic void check_mm(lkb_dp_op op, big_t a, big_t b, lkb_mm_result r);
      big_t seen = mem_read(op.dst.bank, op.dst.addr, op.len_d);
      string inputs = mm_inputs(op, a, b);
      bit q_ok = q_seen[op.chain].size() == r.q.size();
      score.check(lkb_dp_ref::mm_consistent(a, op.len_a, b, ctx_n[op.ctx], r.d), {
                  "model MM not congruent: ", inputs});
      score.check_value({"MM result ", op.describe()}, r.d, seen, op.len_d, inputs);
      if (q_ok) foreach (r.q[i]) if (q_seen[op.chain][i] != r.q[i]) q_ok = 0;
      score.check(q_ok, $sformatf(
                  "MM quotient stream: expected %0d words, seen %0d, %s",
                  r.q.size(),
                  q_seen[op.chain].size(),
                  inputs
                  ));
      score.check(
          qf_seen[op.chain].size() == 2 && {qf_seen[op.chain][1], qf_seen[op.chain][0]} == r.qf,
          $sformatf(
          "MM q_f: expected %016h, seen %0d words, %s", r.qf, qf_seen[op.chain].size(), inputs));
    endfunction

    task automatic one_mm(int ctx, int len_a, big_t a, big_t b, output longint cycles);
      lkb_dp_op op = mm_op(0, ctx, len_a);
      lkb_mm_result r = lkb_dp_ref::mm(a, len_a, b, ctx_n[ctx]);
      bit committed;
      load_operands(op, a, b);
      run_op(op, committed);
      cycles = end_cycle[0] - issue_cycle[0];
      score.check(committed, {"MM did not commit: ", mm_inputs(op, a, b)});
      if (committed) check_mm(op, a, b, r);
      else show_uncommitted(op, r);
    endtask

    // What the datapath produced for an operation that was not committed
    function automatic void show_uncommitted(lkb_dp_op op, lkb_mm_result r);
      string q_text = "";
      int words = op.len_d > 8 ? 8 : op.len_d;
      foreach (q_seen[op.chain][i]) q_text = {q_text, $sformatf(" %08h", q_seen[op.chain][i])};
      $display("  written  %s", hex_words(mem_read(op.dst.bank, op.dst.addr, words), words));
      $display("  expected %s", hex_words(r.d, words));
      $display("  q seen  %s", q_text);
      q_text = "";
      foreach (r.q[i]) q_text = {q_text, $sformatf(" %08h", r.q[i])};
      $display("  q model %s, q_f %016h", q_text, r.qf);
      foreach (alarms[i])
      $display(
          "  alarm from %s at cycle %0d, %s",
          alarms[i].unit,
          alarms[i].cycle,
          alarm_text(
              alarms[i].alarm
          )
      );
    endfunction

    // Retirement patterns: all active, one retired, two left
    function automatic bit [NUM_PE-1:0] pe_mask(int active);
      bit [NUM_PE-1:0] mask = '0;
      if (active == NUM_PE) return mask;
      if (active == NUM_PE - 1) begin
        mask[NUM_PE>4?5 : 1] = 1'b1;
        return mask;
      end
      if (NUM_PE > 8 && active == NUM_PE - 4) begin
        for (int k = 0; k < 4; k++) mask[5+6*k] = 1'b1;
        return mask;
      end
      mask = '1;
      mask[NUM_PE>4?3 : 0] = 1'b0;
      mask[NUM_PE>4?17%NUM_PE : 2] = 1'b0;
      return mask;
    endfunction

    task automatic set_retired(bit [NUM_PE-1:0] mask);
      int waited = 0;
      while (!(arr_idle && fadd_idle && resid_idle)) begin
        tick();
        if (++waited > 10_000) begin
          score.check(0, "watchdog: datapath never idle before a retirement change");
          finish_test();
        end
      end
      retired_mask = mask;
      wait_cycles(2);
    endtask

    function automatic big_t rand_a(int len_a);
      big_t a = rng.big(len_a);
      case (rng.below(
          8
      ))
        0: a = 0;
        1: a = word_mask(len_a);
        default: ;
      endcase
      return a;
    endfunction

    function automatic big_t rand_b(big_t n, int len_n);
      big_t b = rng.big_below(n << 1, len_n + 1);
      case (rng.below(
          8
      ))
        0: b = (n << 1) - 1;
        1: b = 0;
        2: b = n;
        default: ;
      endcase
      return b;
    endfunction

    // Two active PEs at full size is below the four retirements that lkb_fmgr
    // allows, so the largest sizes with two PEs run only in the mmfew test
    task automatic test_mm(bit long_a, bit few_only = 0);
      int actives[3] = '{NUM_PE, NUM_PE - 1, 2};
      longint cycles;
      foreach (actives[c]) begin
        if (c > 0 && actives[c] == actives[c-1]) continue;
        if (few_only && actives[c] != 2) continue;
        set_retired(pe_mask(actives[c]));
        foreach (sizes[i]) begin
          int   s = sizes[i];
          int   len_a = long_a ? 2 * s : s + 1;
          big_t n;
          bit   beyond = actives[c] < NUM_PE - 4 && s > 64;
          if (len_a > MAX_WORDS + 2) continue;
          if (few_only ? i < sizes.size() - 2 : beyond) continue;
          n = rng.modulus(s);
          load_ctx(`LKB_CTX_N, n, s);
          for (int k = 0; k < (s > 64 ? 2 : 4); k++) begin
            one_mm(`LKB_CTX_N, len_a, rand_a(len_a), rand_b(n, s), cycles);
            if (k == 0)
              $display(
                  "MM s=%0d len_a=%0d active=%0d: %0d cycles issue to op_end",
                  s,
                  len_a,
                  actives[c],
                  cycles
              );
          end
        end
      end
      set_retired('0);
    endtask

    // PROD and PRODNT
    task automatic test_prod();
      foreach (sizes[i]) begin
        int s = sizes[i];
        for (int k = 0; k < 3; k++) begin
          lkb_dp_op op = mm_op(0, `LKB_CTX_N, 0);
          big_t a, b, expected, seen;
          bit committed;
          bit nt = k > 0;
          int len_b = s + (k == 2 ? 0 : rng.below(2));
          int len_a = nt ? 2 + rng.below(3) : s + rng.below(3) - 1;
          if (len_a < 1) len_a = 1;
          if (len_a > MAX_WORDS) len_a = MAX_WORDS;

          // len_d is an 8-bit field
          if (len_a + len_b > 255) len_a = 255 - len_b;
          b = rng.big(len_b);
          b[0] = nt ? 1'b1 : b[0];
          if (nt) begin
            // A = -B^-1 mod 2^64 plus a random upper part, so A·B ends in 64 ones
            a = big_t'(lkb_dp_ref::nprime(b)) | (rng.big(len_a) & ~word_mask(2));
            if (k == 2) begin
              a = big_t'(lkb_dp_ref::nprime(b));
              len_a = 2;
            end
          end else a = rng.big(len_a);
          op.name  = nt ? "PRODNT" : "PROD";
          op.opc   = nt ? `LKB_OP_PRODNT : `LKB_OP_PROD;
          op.len_a = len_a;
          op.len_b = len_b;
          op.len_n = s;
          op.len_d = nt ? len_a + len_b - 2 : len_a + len_b;
          load_operands(op, a, b);
          run_op(op, committed);
          expected = nt ? lkb_dp_ref::prodnt(a, b) : lkb_dp_ref::prod(a, b);
          if (nt)
            score.check(((a * b) & word_mask(2)) == word_mask(2), "PRODNT operands not 64 ones");
          score.check(committed, {op.name, " did not commit: ", op.describe()});
          seen = mem_read(op.dst.bank, op.dst.addr, op.len_d);
          if (committed)
            score.check_value({op.name, " ", op.describe()}, expected, seen, op.len_d, $sformatf(
                              "seed=%0d A(low)=%s B(low)=%s", seed, hex_words(a, 4), hex_words(b, 4)
                              ));
        end
      end

      // N'·N of setup gives N tilde
      foreach (sizes[i]) begin
        int s = sizes[i];
        lkb_dp_op op = mm_op(0, `LKB_CTX_N, 2);
        big_t n = rng.modulus(s);
        big_t np = big_t'(lkb_dp_ref::nprime(n));
        bit committed;
        op.name  = "PRODNT N'N";
        op.opc   = `LKB_OP_PRODNT;
        op.len_b = s;
        op.len_n = s;
        op.len_d = s;
        load_operands(op, np, n);
        run_op(op, committed);
        score.check(committed, {"PRODNT N'N did not commit: ", op.describe()});
        if (committed)
          score.check_value({"PRODNT N'N ", op.describe()}, lkb_dp_ref::ntilde(n), mem_read(
                            op.dst.bank, op.dst.addr, s), s, $sformatf(
                            "seed=%0d N(low)=%s", seed, hex_words(n, 4)));
      end
    endtask

    // One MM per chain, the second issued while the first is in flight. With flush_at > 0 the
    // test flushes that many cycles after the second issue and then runs the pair again.
    task automatic one_pair(int s, big_t np, big_t nq, bit first_chain, int flush_at,
                            output longint pair);
      lkb_dp_op op0 = mm_op(first_chain, first_chain ? `LKB_CTX_Q : `LKB_CTX_P, s + 1);
      lkb_dp_op op1 = mm_op(!first_chain, first_chain ? `LKB_CTX_P : `LKB_CTX_Q, s + 1);
      big_t n0 = first_chain ? nq : np;
      big_t n1 = first_chain ? np : nq;
      big_t a0 = rand_a(s + 1), b0 = rand_b(n0, s);
      big_t a1 = rand_a(s + 1), b1 = rand_b(n1, s);
      lkb_mm_result r0 = lkb_dp_ref::mm(a0, s + 1, b0, n0);
      lkb_mm_result r1 = lkb_dp_ref::mm(a1, s + 1, b1, n1);
      bit c0 = op0.chain;
      bit c1 = op1.chain;
      int commits0, commits1, fails;
      int waited = 0;
      load_operands(op0, a0, b0);
      load_operands(op1, a1, b1);
      if (flush_at > 0) begin
        int ends0 = ends[0] + ends[1];
        issue(op0);
        issue(op1);
        wait_cycles(flush_at);
        $display("pair flush: %0d cycles after the second issue", flush_at);
        flush_now();
        wait_cycles(100);
        score.check(ends[0] + ends[1] == ends0 || flush_at > 100, $sformatf(
                    "pair flush: op_end after dp_flush at delay %0d", flush_at));
      end
      commits0 = commits[c0];
      commits1 = commits[c1];
      fails = failed_ends[0] + failed_ends[1];
      issue(op0);
      issue(op1);
      while ((commits[c0] == commits0 || commits[c1] == commits1) &&
             failed_ends[0] + failed_ends[1] == fails) begin
        tick();
        if (++waited > 4 * op_limit(op0)) begin
          score.check(0, {"watchdog: two in flight never ended ", mm_inputs(op0, a0, b0)});
          finish_test();
        end
      end
      tick();
      while (flush_wait >= 0) tick();
      pair = end_cycle[c1] - issue_cycle[c0];
      $display(
          "MM pair s=%0d active=%0d chain %0d first: chain %0d issued %0d cycles later, %s, pair %0d cycles",
          s, NUM_PE - $countones(retired_mask), c0, c1, issue_cycle[c1] - issue_cycle[c0],
          issue_cycle[c1] < end_cycle[c0] ? string'("overlapped") : string'("not overlapped"),
          pair);
      score.check(commits[c0] != commits0 && commits[c1] != commits1, {
                  "two in flight did not both commit: ", mm_inputs(op0, a0, b0)});
      score.check(issue_cycle[c1] < end_cycle[c0], $sformatf("s=%0d pair did not overlap", s));
      if (commits[c0] != commits0) check_mm(op0, a0, b0, r0);
      if (commits[c1] != commits1) check_mm(op1, a1, b1, r1);
    endtask

    // Both chains in flight, with all PEs, with one retired and with two left, in both orders
    task automatic test_inflight();
      int actives[3] = '{NUM_PE, NUM_PE - 1, 2};
      longint pair;
      foreach (sizes[i]) begin
        int   s = sizes[i];
        big_t np = rng.modulus(s);
        big_t nq = rng.modulus(s);
        load_ctx(`LKB_CTX_P, np, s);
        load_ctx(`LKB_CTX_Q, nq, s);
        for (int k = 0; k < 3; k++) begin
          one_pair(s, np, nq, k == 2, 0, pair);

          // The pair budget holds where every PE of the second start is free in time
          if (NUM_PE == 32 && s == 32)
            score.check(pair <= 235, $sformatf("s=32 pair took %0d cycles, budget ~214", pair));
          if (NUM_PE == 32 && s == 64)
            score.check(pair <= 460, $sformatf("s=64 pair took %0d cycles, budget ~418", pair));
        end
      end

      // Retired PEs, and a flush in the middle of a pair
      foreach (actives[c]) begin
        if (c == 0 || actives[c] == actives[c-1]) continue;
        set_retired(pe_mask(actives[c]));
        foreach (sizes[i]) begin
          int   s = sizes[i];
          big_t np, nq;
          if (s > 64 || (actives[c] == 2 && s > 33)) continue;
          np = rng.modulus(s);
          nq = rng.modulus(s);
          load_ctx(`LKB_CTX_P, np, s);
          load_ctx(`LKB_CTX_Q, nq, s);
          one_pair(s, np, nq, i % 2 == 1, 0, pair);
        end
      end
      set_retired('0);

      // An MM and a PROD of the other chain, whose result words start during its passes
      for (int k = 0; k < 2; k++) begin
        int s = MAX_WORDS >= 16 ? 16 : MAX_WORDS;
        big_t n = rng.modulus(s);
        lkb_dp_op mm, pr;
        big_t a0 = rand_a(s + 1), b0 = rand_b(n, s);
        big_t a1 = rng.big(s), b1 = rng.big(s);
        lkb_mm_result r0;
        int commits0, commits1, fails;
        int waited = 0;

        // The MM takes its lengths from the context, so the context is loaded first
        load_ctx(k ? `LKB_CTX_Q : `LKB_CTX_P, n, s);
        mm = mm_op(k, k ? `LKB_CTX_Q : `LKB_CTX_P, s + 1);
        pr = mm_op(!k, `LKB_CTX_N, s);
        r0 = lkb_dp_ref::mm(a0, s + 1, b0, n);
        pr.name  = "PROD";
        pr.opc   = `LKB_OP_PROD;
        pr.len_b = s;
        pr.len_d = 2 * s;
        load_operands(mm, a0, b0);
        load_operands(pr, a1, b1);
        commits0 = commits[k];
        commits1 = commits[!k];
        fails = failed_ends[0] + failed_ends[1];
        issue(mm);
        issue(pr);
        while ((commits[k] == commits0 || commits[!k] == commits1) &&
               failed_ends[0] + failed_ends[1] == fails) begin
          tick();
          if (++waited > 4 * op_limit(mm)) begin
            score.check(0, "watchdog: MM and PROD in flight never ended");
            finish_test();
          end
        end
        tick();
        while (flush_wait >= 0) tick();
        $display("MM chain %0d and PROD chain %0d: PROD issued %0d cycles later, ends %0d apart", k,
                 !k, issue_cycle[!k] - issue_cycle[k], end_cycle[!k] - end_cycle[k]);
        score.check(commits[k] != commits0 && commits[!k] != commits1,
                    "MM and PROD in flight did not both commit");
        if (commits[k] != commits0) check_mm(mm, a0, b0, r0);
        if (commits[!k] != commits1)
          score.check_value("PROD beside an MM", lkb_dp_ref::prod(a1, b1), mem_read(
                            pr.dst.bank, pr.dst.addr, pr.len_d), pr.len_d, "");
      end

      begin
        int s = MAX_WORDS >= 32 ? 32 : MAX_WORDS;
        int delays[3] = '{3, 60, 150};
        big_t np = rng.modulus(s);
        big_t nq = rng.modulus(s);
        load_ctx(`LKB_CTX_P, np, s);
        load_ctx(`LKB_CTX_Q, nq, s);
        foreach (delays[d]) one_pair(s, np, nq, d == 1, delays[d], pair);
      end
    endtask

    // Issue to op_end per multiplication against the budget table
    task automatic test_cycles();
      int budget_s[3] = '{32, 64, 128};
      int budget[3] = '{122, 260, 677};
      int limit[3] = '{134, 260, 745};
      longint cycles;
      bit checked = 0;
      foreach (budget_s[i]) begin
        int   s = budget_s[i];
        big_t n;
        if (s > MAX_WORDS || NUM_PE != 32) continue;
        n = rng.modulus(s);
        load_ctx(`LKB_CTX_N, n, s);
        one_mm(`LKB_CTX_N, s + 1, rand_a(s + 1), rand_b(n, s), cycles);
        $display("cycles: s=%0d MM issue to op_end %0d, to commit %0d (budget %s%0d)", s, cycles,
                 cycles + 1, s == 64 ? string'("limit ") : string'("~"), budget[i]);
        score.check(cycles + 1 <= limit[i], $sformatf(
                    "s=%0d MM took %0d cycles to commit, over %0d", s, cycles + 1, limit[i]));
        checked = 1;

        // One PE retired: no worse than twice the limit. Four retired is the most lkb_fmgr allows.
        if (s == 64) begin
          set_retired(pe_mask(NUM_PE - 1));
          one_mm(`LKB_CTX_N, s + 1, rand_a(s + 1), rand_b(n, s), cycles);
          $display("cycles: s=64 one PE retired, issue to op_end %0d, to commit %0d", cycles,
                   cycles + 1);
          score.check(cycles + 1 <= 2 * 260, $sformatf(
                      "s=64 MM with one PE retired took %0d cycles", cycles + 1));
          set_retired(pe_mask(NUM_PE - 4));
          one_mm(`LKB_CTX_N, s + 1, rand_a(s + 1), rand_b(n, s), cycles);
          $display("cycles: s=64 four PEs retired, issue to op_end %0d, to commit %0d", cycles,
                   cycles + 1);
          score.check(cycles + 1 <= 2 * 260, $sformatf(
                      "s=64 MM with four PEs retired took %0d cycles", cycles + 1));
          set_retired('0);
        end
      end

      // Small builds only report their counts
      if (!checked) begin
        int   s = sizes[sizes.size()-1];
        big_t n = rng.modulus(s);
        load_ctx(`LKB_CTX_N, n, s);
        one_mm(`LKB_CTX_N, s + 1, rand_a(s + 1), rand_b(n, s), cycles);
        $display("cycles: s=%0d with %0d PEs, issue to op_end %0d (no budget at this size)", s,
                 NUM_PE, cycles);
      end
    endtask

    // PE k+2 resolves exactly four cycles after PE k within a round
    task automatic test_qloop();
      int probe_sizes[$];
      probe_sizes.push_back(MAX_WORDS >= 32 ? 32 : MAX_WORDS);
      probe_sizes.push_back(MAX_WORDS >= 64 ? 64 : 2 * NUM_PE);
      foreach (probe_sizes[p]) begin
        int s = probe_sizes[p];
        int m = s + 3;
        int bad = 0;
        int pairs = 0;
        longint cycles;
        big_t n;
        if (s > MAX_WORDS) continue;
        n = rng.modulus(s);
        load_ctx(`LKB_CTX_N, n, s);
        foreach (resolve_cycles[k]) resolve_cycles[k].delete();
        one_mm(`LKB_CTX_N, s + 1, rand_a(s + 1), rand_b(n, s), cycles);
        for (int i = 0; i + 2 < m; i++) begin
          int k = i % NUM_PE;
          int j = i / NUM_PE;
          if (k + 2 >= NUM_PE) continue;
          if (resolve_cycles[k].size() <= j || resolve_cycles[k+2].size() <= j) begin
            bad++;
            $display("FAIL qloop s=%0d: no resolve seen for iteration %0d or %0d", s, i, i + 2);
            continue;
          end
          pairs++;
          if (resolve_cycles[k+2][j] - resolve_cycles[k][j] != 4) begin
            bad++;
            if (bad < 5)
              $display(
                  "FAIL qloop s=%0d iteration %0d: PE %0d at %0d, PE %0d at %0d",
                  s,
                  i,
                  k,
                  resolve_cycles[k][j],
                  k + 2,
                  resolve_cycles[k+2][j]
              );
          end
        end
        $display("qloop s=%0d: %0d PE pairs checked, %0d not four cycles apart", s, pairs, bad);
        score.check(pairs > 0 && bad == 0, $sformatf("qloop s=%0d", s));
      end
    endtask

    //--------------------------------------------------------------------------
    // Vector operations
    //--------------------------------------------------------------------------

    task automatic vec_op(bit [3:0] opc, string name, int len_n, int len_a, int len_b, int len_d,
                          big_t a, big_t b, int pow_k = 0);
      lkb_dp_op op = new;
      big_t n = ctx_n[`LKB_CTX_N];
      big_t expected, seen;
      bit neg, lt, eq;
      bit committed;
      bit reads_a = !(opc == `LKB_OP_CLEAR || opc == `LKB_OP_POW2);
      bit reads_b = opc == `LKB_OP_ADD || opc == `LKB_OP_SUB || opc == `LKB_OP_CMP || opc == `LKB_OP_MSUB;
      string inputs;
      op.name  = name;
      op.opc   = opc;
      op.chain = 0;
      op.ctx   = `LKB_CTX_N;
      op.len_a = len_a;
      op.len_b = len_b;
      op.len_n = len_n;
      op.len_d = len_d;
      op.src_a = new(BANK_W0, 0, 0);
      op.src_b = new(BANK_W1, opc == `LKB_OP_POW2 ? pow_k : 0, 4);
      op.dst   = new(BANK_W2, 0, 8);
      if (reads_a) load_slot(BANK_W0, 0, 0, a, len_a, len_n);
      if (reads_b) load_slot(BANK_W1, 0, 4, b, len_b, len_n);

      // Fill D with noise so that a short write shows
      mem_write(BANK_W2, 0, rng.big(len_d + 2), len_d + 2);
      run_op(op, committed);
      lkb_dp_ref::vector(opc, a, b, n, len_n, len_d, pow_k, expected, neg, lt, eq);
      inputs = $sformatf(
          "%s seed=%0d N=%s A=%s B=%s",
          op.describe(),
          seed,
          hex_words(
              n, len_n > 8 ? 8 : len_n
          ),
          hex_words(
              a, len_a > 8 ? 8 : len_a
          ),
          hex_words(
              b, len_b > 8 ? 8 : len_b
          )
      );
      score.check(committed, {name, " did not commit: ", inputs});
      if (!committed) return;
      if (opc == `LKB_OP_CMP) begin
        score.check(flag_lt === lt && flag_eq === eq, $sformatf(
                    "CMP flags: expected lt=%0d eq=%0d seen lt=%b eq=%b, %s",
                    lt,
                    eq,
                    flag_lt,
                    flag_eq,
                    inputs
                    ));
        return;
      end
      if (opc == `LKB_OP_ADD || opc == `LKB_OP_SUB)
        score.check(flag_neg === neg, $sformatf(
                    "%s flag_neg: expected %0d seen %b, %s", name, neg, flag_neg, inputs));
      seen = mem_read(BANK_W2, 0, len_d);
      score.check_value({name, " ", op.describe()}, expected, seen, len_d, inputs);
    endtask

    task automatic test_vec();
      int lens[$];
      foreach (sizes[i])
        if (sizes[i] != 17 && sizes[i] != 33 && sizes[i] != 127) lens.push_back(sizes[i]);
      foreach (lens[i]) begin
        int   s = lens[i];
        big_t n = rng.modulus(s);
        big_t x, y, mag;
        int la, lb;
        load_ctx(`LKB_CTX_N, n, s);

        // ADD, SUB, CMP with carries, borrows, unequal lengths and equal values
        for (int k = 0; k < 4; k++) begin
          la = (k == 1 && s > 1) ? s - 1 : s;
          lb = (k == 2 && s > 1) ? s - 1 : s;
          x  = (k == 3) ? word_mask(s) : rng.big(la);
          y  = (k == 3) ? 1 : rng.big(lb);
          vec_op(`LKB_OP_ADD, "ADD", s, la, lb, s, x, y);
          vec_op(`LKB_OP_SUB, "SUB", s, la, lb, s, x, y);
          vec_op(`LKB_OP_SUB, "SUB", s, lb, la, s, y & word_mask(lb), x & word_mask(la));
          vec_op(`LKB_OP_CMP, "CMP", s, la, lb, s, x, y);
          vec_op(`LKB_OP_CMP, "CMP", s, la, la, s, x, x);
        end
        x = rng.big(s);
        y = x ^ 1;
        vec_op(`LKB_OP_CMP, "CMP", s, s, s, s, x, y);
        vec_op(`LKB_OP_CMP, "CMP", s, s, s, s, y, x);

        // DBL over both signs, zero and the ends of the range
        for (int k = 0; k < 8; k++) begin
          case (k)
            0: mag = 0;
            1: mag = n - 1;
            2: mag = 1;
            default: mag = rng.big_below(n, s);
          endcase
          x = (k % 2 == 1 || k == 6) ? lkb_dp_ref::to_signed_neg(mag, s + 1) : mag;
          if (k == 7) x = n - 1;
          vec_op(`LKB_OP_DBL, "DBL", s, s + 1, 0, s + 1, x, 0);
          vec_op(`LKB_OP_NORM, "NORM", s, s + 1, 0, s, x, 0);
        end

        // CANON at the edges and at random points of [0, 2N)
        for (int k = 0; k < 6; k++) begin
          case (k)
            0: x = n - 1;
            1: x = n;
            2: x = (n << 1) - 1;
            3: x = 0;
            default: x = rng.big_below(n << 1, s + 1);
          endcase
          vec_op(`LKB_OP_CANON, "CANON", s, s + 1, 0, s, x, 0);
        end

        // MSUB with A below, equal to and above B
        for (int k = 0; k < 5; k++) begin
          x = rng.big_below(n, s);
          y = rng.big_below(n, s);
          if (k == 0 && x > y) begin
            mag = x;
            x   = y;
            y   = mag;
          end
          if (k == 1) y = x;
          if (k == 2) begin
            x = 0;
            y = n - 1;
          end
          vec_op(`LKB_OP_MSUB, "MSUB", s, s, s, s, x, y);
        end

        // COPY with zero extension, CLEAR, POW2
        vec_op(`LKB_OP_COPY, "COPY", s, s, 0, s, rng.big(s), 0);
        vec_op(`LKB_OP_COPY, "COPY", s, s, 0, s + 3, rng.big(s), 0);
        vec_op(`LKB_OP_CLEAR, "CLEAR", s, 0, 0, s, 0, 0);
        vec_op(`LKB_OP_POW2, "POW2", s, 0, 0, s, 0, 0, 0);
        vec_op(`LKB_OP_POW2, "POW2", s, 0, 0, s, 0, 0, 32 * s - 1);
        vec_op(`LKB_OP_POW2, "POW2", s, 0, 0, s + 1, 0, 0, rng.below(32 * s));

        // NINV of the modulus and of a random odd value
        vec_op(`LKB_OP_NINV, "NINV", s, s, 0, 2, n, 0);
        x = rng.big(s);
        x[0] = 1'b1;
        vec_op(`LKB_OP_NINV, "NINV", s, s, 0, 2, x, 0);
      end
    endtask

    //--------------------------------------------------------------------------
    // Flush
    //--------------------------------------------------------------------------

    task automatic flush_now();
      int waited = 0;
      tb_flush = 1'b1;
      tick();
      tb_flush = 1'b0;
      while (!(arr_idle && fadd_idle && resid_idle)) begin
        tick();
        waited++;
        if (waited > FLUSH_LIMIT) begin
          score.check(0, $sformatf("datapath not idle %0d cycles after dp_flush", FLUSH_LIMIT));
          return;
        end
      end
      $display("flush: datapath idle %0d cycles after dp_flush", waited + 1);
      score.passed++;
    endtask

    task automatic test_flush();
      int s = MAX_WORDS >= 32 ? 32 : MAX_WORDS;
      big_t n = rng.modulus(s);
      int delays[3] = '{5, 40, 90};
      load_ctx(`LKB_CTX_N, n, s);
      foreach (delays[d]) begin
        lkb_dp_op op = mm_op(0, `LKB_CTX_N, s + 1);
        big_t a = rand_a(s + 1), b = rand_b(n, s);
        lkb_mm_result r = lkb_dp_ref::mm(a, s + 1, b, n);
        int ends0;
        bit committed;
        load_operands(op, a, b);
        ends0 = ends[0];
        issue(op);
        $display("flush: %0d cycles after issue", delays[d]);
        wait_cycles(delays[d]);
        if (ends[0] != ends0) begin
          $display("flush: MM ended before the flush at delay %0d, flushing after it", delays[d]);
        end
        flush_now();
        wait_cycles(300);
        score.check(ends[0] == ends0 || delays[d] > 60, $sformatf(
                    "flush: op_end after dp_flush at delay %0d", delays[d]));

        // Retry from the same sources
        run_op(op, committed);
        score.check(committed, {"MM retry after flush did not commit: ", mm_inputs(op, a, b)});
        if (committed) check_mm(op, a, b, r);
      end

      // Flush in the first pass of CANON
      begin
        big_t x = rng.big_below(n << 1, s + 1);
        lkb_dp_op op = new;
        big_t expected;
        bit neg, lt, eq, committed;
        int ends0;
        load_slot(BANK_W0, 0, 0, x, s + 1, s);
        ends0 = ends[0];
        op.name = "CANON";
        op.opc = `LKB_OP_CANON;
        op.ctx = `LKB_CTX_N;
        op.len_a = s + 1;
        op.len_n = s;
        op.len_d = s;
        op.src_a = new(BANK_W0, 0, 0);
        op.src_b = new(BANK_W1, 0, 4);
        op.dst = new(BANK_W2, 0, 8);
        issue(op);
        wait_cycles(4);
        flush_now();
        wait_cycles(100);
        score.check(ends[0] == ends0, "flush: CANON reached op_end after dp_flush");
        run_op(op, committed);
        lkb_dp_ref::vector(`LKB_OP_CANON, x, 0, n, s, s, 0, expected, neg, lt, eq);
        score.check(committed, "CANON retry after flush did not commit");
        if (committed)
          score.check_value({"CANON retry ", op.describe()}, expected, mem_read(BANK_W2, 0, s), s,
                            "");
      end
    endtask

    //--------------------------------------------------------------------------
    // Model self-check against plain modular arithmetic
    //--------------------------------------------------------------------------

    // Drives the memory ports directly, so it only runs with the datapath idle
    // and with alarms expected from lkb_resid seeing a stray read
    task automatic check_memory_model();
      int seen_at = -1;
      bit [63:0] expected_row = {u_mem.peek(BANK_W3, 41), u_mem.peek(BANK_W3, 40)};
      expect_alarms = 1'b1;
      force rd_req = 8'b0000_0010;
      force rd_bank = {8{3'(BANK_W3)}};
      force rd_row = {8{11'd20}};
      force rd_side = {8{11'h5A5}};
      tick();
      release rd_req;
      force rd_req = '0;
      for (int c = 1; c <= 5; c++) begin
        if (rd_valid[1]) begin
          seen_at = c;
          score.check(rd_data[127:64] == expected_row && rd_side_out[21:11] == 11'h5A5,
                      "memory model returned the wrong row or sideband");
        end
        tick();
      end
      score.check(seen_at == `LKB_RD_LAT, $sformatf(
                  "memory model latency %0d, expected %0d", seen_at, `LKB_RD_LAT));

      force rd_req = 8'b0000_0011;
      tick();
      force rd_req = '0;
      tick();
      score.check(u_mem.conflicts == 1, $sformatf(
                  "bank clash assertion counted %0d clashes, expected 1", u_mem.conflicts));
      u_mem.conflicts = 0;
      release rd_req;
      release rd_bank;
      release rd_row;
      release rd_side;
      tick();
    endtask

    task automatic test_model();
      // Known values, computed independently with Python's pow()
      big_t n = 64'hD3A5_9F1B_0C47_E2B9;
      big_t a = 96'h0123_4567_89AB_CDEF_FEDC_BA98;
      big_t b = 64'h1111_2222_3333_4444;
      lkb_mm_result r = lkb_dp_ref::mm(a, 3, b, n);
      score.check(lkb_dp_ref::nprime(n) == 64'hC51D_A602_ECE4_7C77, $sformatf(
                  "model N' = %016h", lkb_dp_ref::nprime(n)));
      score.check((r.d >= n ? r.d - n : r.d) == big_t'(64'h37AD_54FF_25CE_27AD), $sformatf(
                  "model MM = %s", hex_words(r.d, 3)));

      // Memory model: latency, sideband and the bank clash assertion
      check_memory_model();

      // Identities on random operands at every size
      foreach (sizes_all[i]) begin
        int s = sizes_all[i];
        for (int k = 0; k < 3; k++) begin
          big_t nn = rng.modulus(s);
          big_t np = big_t'(lkb_dp_ref::nprime(nn));
          big_t nt = lkb_dp_ref::ntilde(nn);
          int   len_a = k == 2 ? 2 * s : s + 1;
          big_t aa, bb;
          if (len_a > 255) len_a = 255;
          aa = rng.big(len_a);
          bb = rng.big_below(nn << 1, s + 1);
          r  = lkb_dp_ref::mm(aa, len_a, bb, nn);
          score.check(((np * nn + 1) & word_mask(2)) == 0, $sformatf("model N' at s=%0d", s));
          score.check((nt << 64) == np * nn + 1 && nt < nn, $sformatf("model N tilde at s=%0d", s));
          score.check(lkb_dp_ref::mm_consistent(aa, len_a, bb, nn, r.d), $sformatf(
                      "model MM at s=%0d len_a=%0d", s, len_a));
          score.check(!lkb_dp_ref::mm_consistent(aa, len_a, bb, nn, r.d ^ (big_t'(1) << (32 * k))),
                      $sformatf("model MM check blind to a flipped bit at s=%0d", s));
        end
      end
    endtask

    `include "lkb_dp_faults.svh"
    `include "lkb_dp_chainretry.svh"

  endclass

  //--------------------------------------------------------------------------
  // Run
  //--------------------------------------------------------------------------

  initial begin
    lkb_dp_test test = new;
    if (!$value$plusargs("test=%s", test_name)) test_name = "mm";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace_flags = $test$plusargs("trace");
    if (!$value$plusargs("gap=%d", issue_gap)) issue_gap = 0;
    rng = new(64'(seed));
    foreach (sizes_all[i]) if (sizes_all[i] <= MAX_WORDS) sizes.push_back(sizes_all[i]);

    // Reset, then a short stand-in for the sweep and the job start
    rst_n = 1'b0;
    test.wait_cycles(8);
    rst_n = 1'b1;
    test.wait_cycles(16);
    sweep_busy = 1'b0;
    test.tick();
    tags_clear = 1'b1;
    test.tick();
    tags_clear = 1'b0;
    test.wait_cycles(4);

    case (test_name)
      "model": test.test_model();
      "mm": test.test_mm(0);
      "mmlong": test.test_mm(1);
      "mmfew": test.test_mm(0, 1);
      "prod": test.test_prod();
      "inflight": test.test_inflight();
      "cycles": test.test_cycles();
      "qloop": test.test_qloop();
      "vec": test.test_vec();
      "flush": test.test_flush();
      "chainretry": test.test_chainretry();
      "chainsrc": test.test_chainsrc();
      default: begin
        bit known;
        test.run_fault_test(test_name, known);
        if (!known) score.check(0, {"unknown test ", test_name});
      end
    endcase
    test.wait_cycles(50);
    finish_test();
  end

endmodule
