// Smoke test of lkb_fadd with lkb_resid: every opcode against a big-number model

`include "lkb_defs.vh"

typedef logic [2047:0] big_t;

// Reference results, written from the operation table
class fadd_model;
  static function big_t mask(int words);
    big_t m = '0;
    for (int i = 0; i < words * 32; i++) m[i] = 1'b1;
    return m;
  endfunction

  static function big_t signed_value(big_t value, int words, output bit negative);
    negative = value[words*32-1];
    return value;
  endfunction

  // D and flags of a vector operation
  static function void vector_op(input int opc, input big_t a, input big_t b, input big_t n,
                                 input int len_a, input int len_b, input int len_n, input int len_d,
                                 input int k, output big_t d, output bit lt, output bit eq,
                                 output bit neg);
    big_t full;
    bit   a_negative;
    lt  = 0;
    eq  = 0;
    neg = 0;
    d   = '0;
    case (opc)
      `LKB_OP_ADD: begin
        full = a + b;
        d = full & mask(len_d);
        neg = full[len_d*32];
      end
      `LKB_OP_SUB: begin
        d   = (a - b) & mask(len_d);
        neg = (a < b);
      end
      `LKB_OP_CMP: begin
        lt = (a < b);
        eq = (a == b);
      end
      `LKB_OP_DBL: begin
        void'(signed_value(a, len_a, a_negative));
        // Two's complement arithmetic modulo 2^(32 len_d)
        if (a_negative) d = ((a << 1) + n) & mask(len_d);
        else d = ((a << 1) - n) & mask(len_d);
      end
      `LKB_OP_NORM: begin
        void'(signed_value(a, len_a, a_negative));
        if (a_negative) d = (a + n) & mask(len_d);
        else d = a & mask(len_d);
      end
      `LKB_OP_CANON: d = (a >= n) ? a - n : a;
      `LKB_OP_MSUB: d = (a >= b) ? a - b : a + n - b;
      `LKB_OP_COPY: d = a & mask(len_d);
      `LKB_OP_CLEAR: d = '0;
      `LKB_OP_POW2: begin
        d = '0;
        if (k < len_d * 32) d[k] = 1'b1;
      end
      `LKB_OP_NINV: begin
        logic [63:0] a64 = a[63:0];
        logic [63:0] x = 64'd1;
        // Newton iteration doubles the correct low bits each step
        for (int i = 0; i < 7; i++) x = x * (64'd2 - a64 * x);
        d = '0;
        d[63:0] = -x;
      end
      default: ;
    endcase
  endfunction
endclass

// Result checks and counts
class fadd_scoreboard;
  int passed = 0;
  int failed = 0;

  function void check(string name, bit ok, string detail = "");
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL %s %s", name, detail);
    end
  endfunction
endclass

module lkb_fadd_smoke_tb;

  // The result line must be the last line of the log, so we leave through libc
  import "DPI-C" function void exit(int code);

  localparam int WATCHDOG = 4000;
  localparam int BANK_W2 = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT ports
  logic                      op_issue;
  logic [     `LKB_OP_W-1:0] op_desc;
  wire                       ready;
  logic                      flush;
  wire                       idle;
  wire  [               2:0] rd_req;
  wire  [ 3*`LKB_BANK_W-1:0] rd_bank;
  wire  [  3*`LKB_ROW_W-1:0] rd_row;
  wire  [ 3*`LKB_SIDE_W-1:0] rd_side;
  logic [               2:0] rd_valid;
  logic [3*`LKB_DWORD_W-1:0] rd_data;
  wire                       wr_req;
  wire  [   `LKB_BANK_W-1:0] wr_bank;
  wire  [    `LKB_ROW_W-1:0] wr_row;
  wire  [  `LKB_DWORD_W-1:0] wr_data;
  wire  [   `LKB_SIDE_W-1:0] wr_side;
  logic                      res_valid;
  logic [    `LKB_CSW_W-1:0] res_word;
  logic                      res_chain;
  logic                      res_first;
  logic                      res_last;
  wire                       done;
  wire                       done_chain;
  wire                       flag_lt;
  wire                       flag_eq;
  wire                       flag_neg;
  wire                       alarm_valid;
  wire  [  `LKB_ALARM_W-1:0] alarm;
  wire                       vec_branch;
  wire  [    `LKB_RES_W-1:0] vec_high;

  lkb_fadd dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .op_issue   (op_issue),
      .op_desc    (op_desc),
      .ready      (ready),
      .flush      (flush),
      .idle       (idle),
      .rd_req     (rd_req),
      .rd_bank    (rd_bank),
      .rd_row     (rd_row),
      .rd_side    (rd_side),
      .rd_valid   (rd_valid),
      .rd_data    (rd_data),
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
      .done       (done),
      .done_chain (done_chain),
      .flag_lt    (flag_lt),
      .flag_eq    (flag_eq),
      .flag_neg   (flag_neg),
      .vec_branch (vec_branch),
      .vec_high   (vec_high),
      .alarm_valid(alarm_valid),
      .alarm      (alarm)
  );

  // lkb_resid beside it, wired as in lkb_top, with the fault manager's commit
  // played by the testbench
  localparam int NRD = `LKB_NUM_RD;

  logic [            NRD-1:0] res_rd_valid;
  logic [NRD*`LKB_DWORD_W-1:0] res_rd_data;
  logic [ NRD*`LKB_SIDE_W-1:0] res_rd_side;
  logic                        mem_wr_valid;
  logic                        mem_wr_chain;
  logic [    2*`LKB_RES_W-1:0] mem_wr_res;
  wire                         resid_idle;
  wire  [    2*`LKB_RES_W-1:0] ctx_res_b;
  wire  [    2*`LKB_RES_W-1:0] ctx_res_nt;
  wire                         op_end;
  wire                         op_end_chain;
  wire                         op_end_ok;
  logic                        commit;
  logic                        commit_chain;
  wire                         resid_alarm_valid;
  wire  [    `LKB_ALARM_W-1:0] resid_alarm;

  lkb_resid u_resid (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_issue    (op_issue),
      .op_desc     (op_desc),
      .flush       (flush),
      .idle        (resid_idle),
      .tags_clear  (1'b0),
      .sweep_busy  (!rst_n),
      .rd_valid    (res_rd_valid),
      .rd_data     (res_rd_data),
      .rd_side     (res_rd_side),
      .wr_req      (wr_req),
      .wr_data     (wr_data),
      .wr_side     (wr_side),
      .mem_wr_valid(mem_wr_valid),
      .mem_wr_chain(mem_wr_chain),
      .mem_wr_res  (mem_wr_res),
      .q_valid     (1'b0),
      .q_data      ('0),
      .q_chain     (1'b0),
      .qf_valid    (1'b0),
      .qf_data     ('0),
      .qf_chain    (1'b0),
      .ctx_res_b   (ctx_res_b),
      .ctx_res_nt  (ctx_res_nt),
      .fadd_done   (done),
      .fadd_chain  (done_chain),
      .vec_branch  (vec_branch),
      .vec_high    (vec_high),
      .op_end      (op_end),
      .op_end_chain(op_end_chain),
      .op_end_ok   (op_end_ok),
      .commit      (commit),
      .commit_chain(commit_chain),
      .alarm_valid (resid_alarm_valid),
      .alarm       (resid_alarm)
  );

  fadd_scoreboard sb = new();

  // Memory model: three read ports of LKB_RD_LAT cycles and one write port
  logic [63:0] mem[`LKB_NUM_BANKS][`LKB_BANK_ROWS];
  logic [2:0] pipe_valid[`LKB_RD_LAT];
  logic [3*64-1:0] pipe_data[`LKB_RD_LAT];
  logic [3*`LKB_SIDE_W-1:0] pipe_side[`LKB_RD_LAT];
  int reads[3];
  int side_errors;
  int phase_errors;
  bit tb_phase;

  always_comb begin
    rd_valid = pipe_valid[`LKB_RD_LAT-1];
    rd_data  = pipe_data[`LKB_RD_LAT-1];
    res_rd_valid = '0;
    res_rd_data = '0;
    res_rd_side = '0;
    res_rd_valid[`LKB_RD_FADD_N:`LKB_RD_FADD_A] = rd_valid;
    res_rd_data[`LKB_RD_FADD_A*64+:3*64] = rd_data;
    res_rd_side[`LKB_RD_FADD_A*`LKB_SIDE_W+:3*`LKB_SIDE_W] = pipe_side[`LKB_RD_LAT-1];
  end

  // Residue of each stored row, one cycle after the write, as lkb_opmem gives it
  function automatic logic [15:0] word_fold(logic [31:0] w);
    return 16'(longint'(w) % 65535);
  endfunction

  always @(posedge clk) begin
    mem_wr_valid <= rst_n && wr_req;
    mem_wr_chain <= wr_side[`LKB_SIDE_CHAIN];
    mem_wr_res <= {
      wr_side[1] ? word_fold(wr_data[63:32]) : 16'd0, wr_side[0] ? word_fold(wr_data[31:0]) : 16'd0
    };
  end

  // Commit every operation whose end check passed, and note residue alarms
  // with the count of op_end pulses seen when each was raised
  int ends = 0;
  int ends_ok = 0;
  bit last_end_ok = 1'b0;
  int resid_alarms = 0;
  int resid_alarm_end = 0;
  logic [`LKB_ALARM_W-1:0] last_resid_alarm;
  always @(posedge clk) begin
    commit <= 1'b0;
    if (rst_n && op_end) begin
      ends = ends + 1;
      last_end_ok = op_end_ok;
      if (op_end_ok) begin
        ends_ok = ends_ok + 1;
        commit <= 1'b1;
        commit_chain <= op_end_chain;
      end
    end
    if (rst_n && resid_alarm_valid) begin
      resid_alarms = resid_alarms + 1;
      last_resid_alarm = resid_alarm;
      resid_alarm_end = ends;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tb_phase <= 1'b0;
      for (int s = 0; s < `LKB_RD_LAT; s++) pipe_valid[s] <= '0;
    end else begin
      tb_phase <= ~tb_phase;
      if (wr_req) begin
        if (wr_side[0]) mem[wr_bank][wr_row][31:0] <= wr_data[31:0];
        if (wr_side[1]) mem[wr_bank][wr_row][63:32] <= wr_data[63:32];
      end
      for (int s = `LKB_RD_LAT - 1; s > 0; s--) begin
        pipe_valid[s] <= pipe_valid[s-1];
        pipe_data[s]  <= pipe_data[s-1];
        pipe_side[s]  <= pipe_side[s-1];
      end
      pipe_valid[0] <= rd_req;
      pipe_side[0] <= rd_side;
      for (int p = 0; p < 3; p++) begin
        pipe_data[0][p*64+:64] <= mem[rd_bank[p*3+:3]][rd_row[p*11+:11]];
        if (rd_req[p]) reads[p]++;
      end
      // FADD_A on phase 0, FADD_B and FADD_N on phase 1
      if (rd_req[0] && tb_phase) phase_errors++;
      if ((rd_req[1] || rd_req[2]) && !tb_phase) phase_errors++;
      if (rd_req[2] && rd_bank[6+:3] != `LKB_BANK_MD) side_errors++;
    end
  end

  // Cycle watchdog
  int cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 200000) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $display("%0d passed, %0d failed", sb.passed, sb.failed + 1);
      exit(1);
    end
  end

  // Issue to done, in cycles
  int issue_cycle = 0;
  int last_latency = 0;
  always @(posedge clk) begin
    if (rst_n && op_issue) issue_cycle <= cycle;
    if (rst_n && done) last_latency <= cycle - issue_cycle;
  end

  // Alarm monitor
  int alarms = 0;
  int last_alarm_cycle = 0;
  logic [`LKB_ALARM_W-1:0] last_alarm;
  always @(posedge clk) begin
    if (rst_n && alarm_valid) begin
      alarms++;
      last_alarm <= alarm;
      last_alarm_cycle <= cycle;
    end
  end

  int last_end_cycle = 0;
  always @(posedge clk) if (rst_n && op_end) last_end_cycle <= cycle;

  // Watch for the flipped row of a copy fault at the write port
  logic [63:0] copy_flipped;
  logic [`LKB_ROW_W-1:0] copy_flip_row;
  logic [`LKB_BANK_W-1:0] copy_flip_bank;
  bit copy_flip_watch = 0;
  int copy_flip_hits = 0;
  always @(posedge clk) begin
    if (rst_n && copy_flip_watch && wr_req && wr_row == copy_flip_row && wr_bank == copy_flip_bank &&
        wr_data == copy_flipped)
      copy_flip_hits <= copy_flip_hits + 1;
  end

  // Write stream sideband: first and last rows of every write stream
  int write_rows = 0;
  int write_firsts = 0;
  int write_lasts = 0;
  always @(posedge clk) begin
    if (rst_n && wr_req) begin
      write_rows++;
      if (wr_side[`LKB_SIDE_FIRST]) write_firsts++;
      if (wr_side[`LKB_SIDE_LAST]) write_lasts++;
    end
  end

  // Helpers
  function automatic void put(int bank, int addr, big_t value, int words);
    for (int w = 0; w < words; w++) begin
      if ((addr + w) % 2 == 0) mem[bank][(addr+w)/2][31:0] = value[w*32+:32];
      else mem[bank][(addr+w)/2][63:32] = value[w*32+:32];
    end
  endfunction

  function automatic big_t get(int bank, int addr, int words);
    big_t v = '0;
    for (int w = 0; w < words; w++) begin
      if ((addr + w) % 2 == 0) v[w*32+:32] = mem[bank][(addr+w)/2][31:0];
      else v[w*32+:32] = mem[bank][(addr+w)/2][63:32];
    end
    return v;
  endfunction

  function automatic big_t random_big(int words);
    big_t v = '0;
    for (int w = 0; w < words; w++) v[w*32+:32] = $urandom;
    return v;
  endfunction

  function automatic logic [`LKB_OPND_W-1:0] operand(int bank, int addr, int slot);
    logic [`LKB_OPND_W-1:0] o;
    o = '0;
    o[`LKB_OPND_BANK] = bank[2:0];
    o[`LKB_OPND_ADDR] = addr[11:0];
    o[`LKB_OPND_SLOT] = slot[5:0];
    return o;
  endfunction

  function automatic logic [`LKB_OP_W-1:0] descriptor(
      int opc, int chain, int ctx, int len_a, int len_b, int len_n, int len_d,
      logic [`LKB_OPND_W-1:0] src_a, logic [`LKB_OPND_W-1:0] src_b, logic [`LKB_OPND_W-1:0] dst);
    logic [`LKB_OP_W-1:0] d;
    d = '0;
    d[`LKB_OP_CODE] = opc[3:0];
    d[`LKB_OP_CHAIN] = chain[0];
    d[`LKB_OP_CTX] = ctx[1:0];
    d[`LKB_OP_LEN_A] = len_a[7:0];
    d[`LKB_OP_LEN_B] = len_b[7:0];
    d[`LKB_OP_LEN_N] = len_n[7:0];
    d[`LKB_OP_LEN_D] = len_d[7:0];
    d[`LKB_OP_SRC_A] = src_a;
    d[`LKB_OP_SRC_B] = src_b;
    d[`LKB_OP_DST] = dst;
    return d;
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic issue(logic [`LKB_OP_W-1:0] d);
    int guard = 0;
    while (!ready) begin
      @(posedge clk);
      guard++;
      if (guard > WATCHDOG) begin
        sb.check("ready watchdog", 0);
        return;
      end
    end
    op_issue <= 1'b1;
    op_desc  <= d;
    @(posedge clk);
    op_issue <= 1'b0;
  endtask

  task automatic wait_done(output int cycles, output bit chain);
    cycles = 1;
    while (!done) begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG) begin
        sb.check("done watchdog", 0);
        return;
      end
    end
    chain = done_chain;
    @(posedge clk);
  endtask

  // Vector operation with operands in W0 (A), W1 (B) and MD (N), result in W2
  task automatic run_vector(string name, int opc, big_t a, big_t b, big_t n, int len_a, int len_b,
                            int len_n, int len_d, int k, int ctx, int chain, output int cycles);
    big_t exp_d, got_d, canary;
    bit exp_lt, exp_eq, exp_neg, got_chain;
    int alarms_before = alarms;
    int reads_before[3];
    int exp_reads[3];
    int rows_before = write_rows;
    int firsts_before = write_firsts;
    int lasts_before = write_lasts;
    int rows_a = (len_a + 1) / 2;
    int rows_b = (len_b + 1) / 2;
    int rows_n = (len_n + 1) / 2;
    bit writes = (opc != `LKB_OP_CMP);

    for (int p = 0; p < 3; p++) reads_before[p] = reads[p];
    put(0, 64, a, len_a);
    put(1, 128, b, len_b);
    put(`LKB_BANK_MD, ctx * 1024, n, len_n);
    canary = '0;
    for (int w = 0; w < len_d + 2; w++) canary[w*32+:32] = 32'h5EED_0000 + w;
    put(BANK_W2, 32, canary, len_d + 2);

    fadd_model::vector_op(opc, a, b, n, len_a, len_b, len_n, len_d, k, exp_d, exp_lt, exp_eq,
                          exp_neg);

    // Align every issue to one phase so that cycle counts compare
    while (tb_phase) @(posedge clk);
    issue(descriptor(
          opc,
          chain,
          ctx,
          len_a,
          len_b,
          len_n,
          len_d,
          operand(
              0, 64, 0
          ),
          operand(
              1, (opc == `LKB_OP_POW2) ? k : 128, 4
          ),
          operand(
              BANK_W2, 32, 9)
          ));
    wait_done(cycles, got_chain);
    wait_cycles(2);

    got_d = get(BANK_W2, 32, len_d + 2);
    sb.check({name, " no alarm"}, alarms == alarms_before);
    sb.check({name, " done chain"}, got_chain == chain[0]);
    if (writes) begin
      sb.check({name, " result"}, (got_d & fadd_model::mask(len_d)) == exp_d, $sformatf(
               "got %0h exp %0h", got_d & fadd_model::mask(len_d), exp_d));
      sb.check({name, " words past len_d untouched"},
               (got_d >> (32 * len_d)) == (canary >> (32 * len_d)));
      sb.check({name, " write rows"}, write_rows - rows_before == (len_d + 1) / 2);
      sb.check({name, " write first and last"},
               (write_firsts - firsts_before == 1) && (write_lasts - lasts_before == 1));
    end else begin
      sb.check({name, " no write"}, write_rows == rows_before);
    end
    if (opc == `LKB_OP_CMP) sb.check({name, " flags"}, flag_lt == exp_lt && flag_eq == exp_eq);
    if (opc == `LKB_OP_ADD || opc == `LKB_OP_SUB)
      sb.check({name, " flag_neg"}, flag_neg == exp_neg);

    // Each operand is read with its own length, once per pass that uses it
    exp_reads = '{0, 0, 0};
    case (opc)
      `LKB_OP_ADD, `LKB_OP_SUB, `LKB_OP_CMP: exp_reads = '{rows_a, rows_b, 0};
      `LKB_OP_DBL, `LKB_OP_NORM: exp_reads = '{rows_a, 1, rows_n};
      `LKB_OP_CANON: exp_reads = '{2 * rows_a, 0, 2 * rows_n};
      `LKB_OP_MSUB: exp_reads = '{2 * rows_a, 2 * rows_b, rows_n};
      `LKB_OP_COPY, `LKB_OP_NINV: exp_reads = '{rows_a, 0, 0};
      default: ;
    endcase
    for (int p = 0; p < 3; p++)
      sb.check($sformatf("%s reads on port %0d", name, p),
               reads[p] - reads_before[p] == exp_reads[p], $sformatf(
               "got %0d exp %0d", reads[p] - reads_before[p], exp_reads[p]));
  endtask

  // Array result stream: each word is a random carry-save split
  task automatic run_array(string name, int opc, int len_a, int len_b, int len_n, int chain,
                           bit corrupt_low, output int cycles);
    big_t total, exp_d, got_d, canary;
    int words;
    int len_d;
    int skip;
    int alarms_before = alarms;
    logic [31:0] sums[$];
    logic [32:0] carries[$];
    bit got_chain;
    bit carry_in;

    case (opc)
      `LKB_OP_MM: len_d = len_n + 1;
      `LKB_OP_PROD: len_d = len_a + len_b;
      default: len_d = len_a + len_b - 2;
    endcase
    skip = (opc == `LKB_OP_PRODNT) ? 2 : 0;
    words = len_d + skip;

    // For PRODNT the low two words must total all ones
    carry_in = 0;
    for (int w = 0; w < words; w++) begin
      logic [32:0] c = {$urandom, $urandom} & 33'h1_FFFF_FFFF;
      logic [31:0] s = $urandom;
      if (w < skip) begin
        logic [33:0] t;
        s = 32'hFFFF_FFFF - c[31:0] - {31'd0, carry_in};
        t = {2'b0, s} + {1'b0, c} + {33'd0, carry_in};
        carry_in = t[32];
        if (corrupt_low && w == 1) s = s ^ 32'h0000_0100;
      end
      sums.push_back(s);
      carries.push_back(c);
    end
    total = '0;
    for (int w = 0; w < words; w++)
      total = total + (big_t'(sums[w]) << (32 * w)) + (big_t'(carries[w]) << (32 * w));
    total = total & fadd_model::mask(words);
    if (opc == `LKB_OP_PRODNT) exp_d = ((total + 1) >> 64) & fadd_model::mask(len_d);
    else exp_d = total;

    canary = '0;
    for (int w = 0; w < len_d + 2; w++) canary[w*32+:32] = 32'hCA11_0000 + w;
    put(BANK_W2, 200, canary, len_d + 2);

    issue(descriptor(
          opc,
          chain,
          0,
          len_a,
          len_b,
          len_n,
          len_d,
          operand(
              0, 0, 0
          ),
          operand(
              1, 0, 4
          ),
          operand(
              BANK_W2, 200, 10)
          ));
    // Sample after the issue edge has settled
    #1;
    sb.check({name, " ready low while pending"}, !ready);
    wait_cycles(7);
    cycles = 0;
    for (int w = 0; w < words; w++) begin
      // A gap now and then, as when the fix pass waits
      if ($urandom_range(0, 3) == 0) begin
        res_valid <= 1'b0;
        @(posedge clk);
      end
      res_valid <= 1'b1;
      res_word  <= {carries[w], sums[w]};
      res_chain <= chain[0];
      res_first <= (w == 0);
      res_last  <= (w == words - 1);
      @(posedge clk);
    end
    res_valid <= 1'b0;
    res_first <= 1'b0;
    res_last  <= 1'b0;
    wait_done(cycles, got_chain);
    wait_cycles(2);
    got_d = get(BANK_W2, 200, len_d + 2);
    if (corrupt_low) begin
      sb.check({name, " alarm on low words"},
               alarms > alarms_before &&
               last_alarm[`LKB_AL_SRC] == `LKB_ASRC_FADD && last_alarm[`LKB_AL_WORD] == 8'd1 &&
               last_alarm[5:0] == 6'd10);
    end else begin
      sb.check({name, " no alarm"}, alarms == alarms_before);
      sb.check({name, " result"}, (got_d & fadd_model::mask(len_d)) == exp_d, $sformatf(
               "got %0h exp %0h", got_d & fadd_model::mask(len_d), exp_d));
      sb.check({name, " words past len_d untouched"},
               (got_d >> (32 * len_d)) == (canary >> (32 * len_d)));
    end
    sb.check({name, " done chain"}, got_chain == chain[0]);
    sb.check({name, " ready again"}, ready);
  endtask

  task automatic flush_and_wait();
    int waited = 0;
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    @(posedge clk);
    while (!(idle && resid_idle) && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    sb.check("idle after flush", idle && resid_idle);
  endtask

  task automatic wait_end();
    int guard = 0;
    int seen = ends;
    while (ends == seen && guard < WATCHDOG) begin
      @(posedge clk);
      guard++;
    end
    wait_cycles(2);
  endtask

  // N of a context enters MD by a COPY from HB, so that its slot has a tag
  task automatic load_n(big_t n, int len_n, int ctx);
    put(`LKB_BANK_HB, 1024, n, len_n);
    while (tb_phase) @(posedge clk);
    issue(descriptor(
          `LKB_OP_COPY,
          0,
          ctx,
          len_n,
          0,
          0,
          len_n,
          operand(
              `LKB_BANK_HB, 1024, `LKB_SLOT_HB
          ),
          operand(
              1, 0, `LKB_SLOT_HB
          ),
          operand(
              `LKB_BANK_MD, ctx * 1024, `LKB_SLOT_MOD + 3 * ctx)
          ));
    wait_end();
    sb.check("N loaded with its tag", last_end_ok);
  endtask

  // A vector operation with lkb_resid checking it. Fault 1 flips one bit of
  // the main copy's held write on the last row, after the copies' compare
  // passed, and fault 3 the same bit of the check copy's held write. Either
  // must stop that row at the port and raise FADD before op_end. Fault 2
  // flips the bit in the write register of the driving copy, so the compare
  // must stop that row before it reaches the port.
  localparam int FAULT_HOLD = 1;
  localparam int FAULT_COPY = 2;
  localparam int FAULT_HOLD_CHECK = 3;

  task automatic checked_vector(string name, int opc, big_t a, big_t b, big_t n, int len_a,
                                int len_b, int len_n, int len_d, int k, int ctx, int fault);
    big_t exp_d, got_d;
    bit exp_lt, exp_eq, exp_neg;
    int fadd_before, resid_before, ends_before;
    int hits_before = 0;
    if (len_n > 0) load_n(n, len_n, ctx);
    put(0, 64, a, len_a);
    put(1, 128, b, len_b);
    fadd_model::vector_op(opc, a, b, n, len_a, len_b, len_n, len_d, k, exp_d, exp_lt, exp_eq,
                          exp_neg);
    fadd_before  = alarms;
    resid_before = resid_alarms;
    ends_before  = ends;
    while (tb_phase) @(posedge clk);
    issue(descriptor(
          opc,
          0,
          ctx,
          len_a,
          len_b,
          len_n,
          len_d,
          operand(
              0, 64, `LKB_SLOT_HB
          ),
          operand(
              1, (opc == `LKB_OP_POW2) ? k : 128, `LKB_SLOT_HB
          ),
          operand(
              BANK_W2, 32, 9)
          ));
    // The last row is taken while it waits in the hold registers, before
    // the port's request is decided at the next edge
    if (fault == FAULT_HOLD || fault == FAULT_HOLD_CHECK) begin
      while (!(dut.hold_req_reg && dut.hold_side_reg[`LKB_SIDE_LAST])) @(negedge clk);
      copy_flipped = dut.hold_data_reg ^ 64'h0000_0000_0000_0010;
      copy_flip_row = dut.hold_row_reg;
      copy_flip_bank = dut.hold_bank_reg;
      hits_before = copy_flip_hits;
      copy_flip_watch = 1;
      if (fault == FAULT_HOLD) begin
        force dut.hold_data_reg = copy_flipped;
        @(negedge clk);
        release dut.hold_data_reg;
      end else begin
        force dut.hold_check_data_reg = dut.hold_check_data_reg ^ 64'h0000_0000_0000_0010;
        copy_flipped = dut.hold_data_reg;
        @(negedge clk);
        release dut.hold_check_data_reg;
      end
    end
    if (fault == FAULT_COPY) begin
      while (!(dut.main_wr_req && dut.main_wr_side[`LKB_SIDE_LAST])) @(negedge clk);
      copy_flipped = dut.u_core_main.u_out.wr_data_reg ^ 64'h0000_0000_0000_0010;
      copy_flip_row = dut.main_wr_row;
      copy_flip_bank = dut.main_wr_bank;
      hits_before = copy_flip_hits;
      copy_flip_watch = 1;
      force dut.u_core_main.u_out.wr_data_reg = copy_flipped;
      @(negedge clk);
      release dut.u_core_main.u_out.wr_data_reg;
    end
    wait_end();
    copy_flip_watch = 0;
    got_d = get(BANK_W2, 32, len_d);
    if (fault == FAULT_COPY) begin
      sb.check({name, ": the copy compare raises FADD"},
               alarms > fadd_before && last_alarm[`LKB_AL_SRC] == `LKB_ASRC_FADD, $sformatf(
               "%0d alarms, last %0h", alarms - fadd_before, last_alarm));
      sb.check({name, ": the flipped row never reaches the write port"},
               copy_flip_hits == hits_before);
      flush_and_wait();
    end else if (fault == FAULT_HOLD || fault == FAULT_HOLD_CHECK) begin
      sb.check({name, ": split held write raises FADD before op_end"},
               alarms > fadd_before && last_alarm[`LKB_AL_SRC] == `LKB_ASRC_FADD &&
               ends == ends_before + 1 && last_alarm_cycle < last_end_cycle, $sformatf(
               "%0d alarms, last %0h in cycle %0d, op_end in cycle %0d", alarms - fadd_before,
               last_alarm, last_alarm_cycle, last_end_cycle));
      sb.check({name, ": the held row never reaches the write port"},
               copy_flip_hits == hits_before);
      flush_and_wait();
    end else begin
      sb.check({name, ": result"}, got_d == exp_d);
      sb.check({name, ": op_end_ok and no alarm"},
               last_end_ok && alarms == fadd_before && resid_alarms == resid_before, $sformatf(
               "ok %0d, fadd %0d, resid %0d %0h", last_end_ok, alarms - fadd_before,
               resid_alarms - resid_before, last_resid_alarm));
    end
  endtask

  // NINV into the N' slot of context N. lkb_resid has no end check of NINV,
  // so a held data bit that is wrong after the copies' compare is seen only
  // by the check copy's held data. Fault 1 flips word 1 bit 8 of the held row,
  // fault 2 holds word 1 bit 27 at the wrong value for the whole operation,
  // and fault 3 flips bit 0 of the held row address instead.
  localparam int NINV_FLIP = 1;
  localparam int NINV_STUCK = 2;
  localparam int NINV_ROW_FLIP = 3;

  task automatic ninv_held(string name, int fault);
    big_t a, exp_d, got_d;
    bit lt, eq, neg;
    int fadd_before, resid_before, ends_before, rows_before, hits_before;
    a = random_big(2) | 1;
    fadd_model::vector_op(`LKB_OP_NINV, a, '0, '0, 2, 0, 0, 2, 0, exp_d, lt, eq, neg);
    put(0, 64, a, 2);
    put(`LKB_BANK_MD, 512, '0, 2);
    fadd_before  = alarms;
    resid_before = resid_alarms;
    ends_before  = ends;
    rows_before  = write_rows;
    hits_before  = copy_flip_hits;
    if (fault == NINV_STUCK) force dut.hold_data_reg[59] = ~exp_d[59];
    while (tb_phase) @(posedge clk);
    issue(descriptor(
          `LKB_OP_NINV,
          0,
          0,
          2,
          0,
          0,
          2,
          operand(
              0, 64, `LKB_SLOT_HB
          ),
          operand(
              1, 128, `LKB_SLOT_HB
          ),
          operand(
              `LKB_BANK_MD, 512, `LKB_SLOT_MOD + 2)
          ));
    if (fault == NINV_FLIP) begin
      while (!dut.hold_req_reg) @(negedge clk);
      copy_flipped = dut.hold_data_reg ^ (64'd1 << 40);
      copy_flip_row = dut.hold_row_reg;
      copy_flip_bank = dut.hold_bank_reg;
      copy_flip_watch = 1;
      force dut.hold_data_reg = copy_flipped;
      @(negedge clk);
      release dut.hold_data_reg;
    end
    if (fault == NINV_ROW_FLIP) begin
      while (!dut.hold_req_reg) @(negedge clk);
      force dut.hold_row_reg = dut.hold_row_reg ^ 11'd1;
      @(negedge clk);
      release dut.hold_row_reg;
    end
    wait_end();
    copy_flip_watch = 0;
    if (fault == NINV_STUCK) release dut.hold_data_reg[59];
    got_d = get(`LKB_BANK_MD, 512, 2);
    if (fault == 0) begin
      sb.check({name, ": result"}, got_d == exp_d, $sformatf("%h, expected %h", got_d[63:0],
                                                              exp_d[63:0]));
      sb.check({name, ": op_end_ok and no alarm"},
               last_end_ok && alarms == fadd_before && resid_alarms == resid_before);
    end else begin
      sb.check({name, ": FADD before op_end"},
               alarms > fadd_before && last_alarm[`LKB_AL_SRC] == `LKB_ASRC_FADD &&
               ends == ends_before + 1 && last_alarm_cycle < last_end_cycle, $sformatf(
               "%0d alarms, last %0h in cycle %0d, op_end in cycle %0d", alarms - fadd_before,
               last_alarm, last_alarm_cycle, last_end_cycle));
      sb.check({name, ": no row reaches the write port"},
               write_rows == rows_before && copy_flip_hits == hits_before && got_d == '0,
               $sformatf("%0d rows, N' slot %h", write_rows - rows_before, got_d[63:0]));
      flush_and_wait();
    end
  endtask

  task automatic checked_all(int fault);
    big_t a, b, n, a_neg;
    n = random_big(4) | 1;
    n[127] = 1'b1;
    a = random_big(4) % n;
    b = random_big(4) % n;
    a_neg = (fadd_model::mask(5) + 1 - (random_big(4) % n)) & fadd_model::mask(5);
    checked_vector("ADD", `LKB_OP_ADD, random_big(4), random_big(3), '0, 4, 3, 0, 4, 0, 0, fault);
    checked_vector("ADD carry out", `LKB_OP_ADD, fadd_model::mask(4), 1, '0, 4, 1, 0, 4, 0, 0,
                   fault);
    checked_vector("SUB borrow", `LKB_OP_SUB, b & fadd_model::mask(2), a, '0, 2, 4, 0, 4, 0, 0,
                   fault);
    checked_vector("DBL positive", `LKB_OP_DBL, a, '0, n, 5, 0, 4, 5, 0, 0, fault);
    checked_vector("DBL negative", `LKB_OP_DBL, a_neg, '0, n, 5, 0, 4, 5, 0, 1, fault);
    checked_vector("NORM negative", `LKB_OP_NORM, a_neg, '0, n, 5, 0, 4, 4, 0, 0, fault);
    checked_vector("NORM positive", `LKB_OP_NORM, a, '0, n, 5, 0, 4, 4, 0, 0, fault);
    checked_vector("CANON above", `LKB_OP_CANON, a + n, '0, n, 5, 0, 4, 4, 0, 0, fault);
    checked_vector("CANON below", `LKB_OP_CANON, a, '0, n, 5, 0, 4, 4, 0, 2, fault);
    checked_vector("MSUB", `LKB_OP_MSUB, a, b, n, 4, 4, 4, 4, 0, 0, fault);
    checked_vector("MSUB swapped", `LKB_OP_MSUB, b, a, n, 4, 4, 4, 4, 0, 0, fault);
    checked_vector("COPY", `LKB_OP_COPY, random_big(3), '0, '0, 3, 0, 0, 6, 0, 0, fault);
    checked_vector("CLEAR", `LKB_OP_CLEAR, '0, '0, '0, 0, 0, 0, 5, 0, 0, fault);
    checked_vector("POW2", `LKB_OP_POW2, '0, '0, '0, 0, 0, 0, 6, 133, 0, fault);
  endtask

  // One bit of a shared control register or flag is flipped while an
  // operation runs and must raise FADD
  task automatic flip_control(int which, string name);
    int alarms_at_flip;
    put(0, 64, random_big(8), 8);
    put(1, 128, random_big(8), 8);
    while (tb_phase) @(posedge clk);
    issue(descriptor(
          (which >= 16) ? `LKB_OP_CMP : `LKB_OP_ADD,
          0,
          0,
          8,
          8,
          0,
          8,
          operand(
              0, 64, `LKB_SLOT_HB
          ),
          operand(
              1, 128, `LKB_SLOT_HB
          ),
          operand(
              BANK_W2, 32, 9)
          ));
    wait_cycles(8);
    alarms_at_flip = alarms;
    @(negedge clk);
    case (which)
      0: dut.u_core_main.state_reg[1] = ~dut.u_core_main.state_reg[1];
      1: dut.u_core_main.opc_reg[0] = ~dut.u_core_main.opc_reg[0];
      2: dut.u_core_main.len_a_reg[1] = ~dut.u_core_main.len_a_reg[1];
      3: dut.u_core_main.len_d_reg[0] = ~dut.u_core_main.len_d_reg[0];
      4: dut.u_core_main.t_reg[2] = ~dut.u_core_main.t_reg[2];
      5: dut.u_core_main.pass_reg = ~dut.u_core_main.pass_reg;
      6: dut.u_core_main.cfg_words_reg[3] = ~dut.u_core_main.cfg_words_reg[3];
      7: dut.u_core_main.cfg_write_reg = ~dut.u_core_main.cfg_write_reg;
      8: dut.u_core_main.vec_word[1] = ~dut.u_core_main.vec_word[1];
      9: dut.u_core_main.a_in = ~dut.u_core_main.a_in;
      10: dut.u_core_main.dst_reg[7] = ~dut.u_core_main.dst_reg[7];
      11: dut.u_core_main.src_b_reg[19] = ~dut.u_core_main.src_b_reg[19];
      12: dut.u_core_main.chain_reg = ~dut.u_core_main.chain_reg;
      13: dut.u_core_main.u_pend.pend_valid_reg[1] = ~dut.u_core_main.u_pend.pend_valid_reg[1];
      14: dut.u_core_main.ctx_reg[0] = ~dut.u_core_main.ctx_reg[0];
      15: dut.u_core_main.cfg_flag_word_reg[0] = ~dut.u_core_main.cfg_flag_word_reg[0];
      16: dut.u_core_main.u_flags.flag_lt_reg = ~dut.u_core_main.u_flags.flag_lt_reg;
      17: dut.u_core_main.u_flags.flag_eq_reg = ~dut.u_core_main.u_flags.flag_eq_reg;
      18: dut.u_core_main.u_flags.carry_flag_reg = ~dut.u_core_main.u_flags.carry_flag_reg;
      default: dut.u_core_main.u_flags.sign_reg = ~dut.u_core_main.u_flags.sign_reg;
    endcase
    wait_cycles(4);
    sb.check({"flip of ", name, " raises FADD"},
             alarms > alarms_at_flip && last_alarm[`LKB_AL_SRC] == `LKB_ASRC_FADD);
    flush_and_wait();
  endtask

  int unsigned seed;

  initial begin
    int cycles;
    int cycles_other;
    big_t a, b, n, a_neg;

    op_issue = 0;
    op_desc = '0;
    flush = 0;
    res_valid = 0;
    res_word = '0;
    res_chain = 0;
    res_first = 0;
    res_last = 0;
    for (int p = 0; p < 3; p++) reads[p] = 0;
    side_errors  = 0;
    phase_errors = 0;
    for (int bk = 0; bk < `LKB_NUM_BANKS; bk++)
    for (int r = 0; r < `LKB_BANK_ROWS; r++) mem[bk][r] = {$urandom, $urandom};
    // Fixed seed, or +seed=N
    if (!$value$plusargs("seed=%d", seed)) seed = 32'h1A4B_0001;
    void'($urandom(seed));

    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(2);
    sb.check("idle after reset", idle && ready);

    // Plain arithmetic
    a = random_big(5);
    b = random_big(3);
    run_vector("ADD", `LKB_OP_ADD, a, b, '0, 5, 3, 0, 5, 0, 0, 0, cycles);
    a = fadd_model::mask(4);
    b = 1;
    run_vector("ADD carry out", `LKB_OP_ADD, a, b, '0, 4, 1, 0, 4, 0, 0, 1, cycles);
    a = random_big(4);
    b = random_big(4);
    run_vector("SUB", `LKB_OP_SUB, a, b, '0, 4, 4, 0, 4, 0, 0, 0, cycles);
    run_vector("SUB borrow", `LKB_OP_SUB, b & fadd_model::mask(2), a, '0, 2, 4, 0, 4, 0, 0, 0,
               cycles);
    run_vector("CMP lt", `LKB_OP_CMP, a >> 32, a, '0, 3, 4, 0, 4, 0, 0, 0, cycles);
    run_vector("CMP eq", `LKB_OP_CMP, a, a, '0, 4, 4, 0, 4, 0, 0, 1, cycles);
    run_vector("CMP gt", `LKB_OP_CMP, a, a >> 33, '0, 4, 3, 0, 4, 0, 0, 0, cycles);

    // Modular steps with a 4-word odd modulus
    n = random_big(4) | 1;
    n[127] = 1'b1;
    a = random_big(4) % n;
    run_vector("DBL positive", `LKB_OP_DBL, a, '0, n, 5, 0, 4, 5, 0, 0, 0, cycles);
    a_neg = (fadd_model::mask(5) + 1 - (random_big(4) % n)) & fadd_model::mask(5);
    run_vector("DBL negative", `LKB_OP_DBL, a_neg, '0, n, 5, 0, 4, 5, 0, 0, 0, cycles_other);
    sb.check("DBL cycles do not depend on the sign", cycles == cycles_other, $sformatf(
             "%0d vs %0d", cycles, cycles_other));
    $display("DBL len_n=4: %0d cycles from issue to done", last_latency);
    run_vector("DBL odd lengths, context 1", `LKB_OP_DBL, a, '0, n & fadd_model::mask(3), 4, 0, 3,
               4, 0, 1, 1, cycles);
    run_vector("NORM negative", `LKB_OP_NORM, a_neg, '0, n, 5, 0, 4, 4, 0, 0, 0, cycles);
    run_vector("NORM positive", `LKB_OP_NORM, a, '0, n, 5, 0, 4, 4, 0, 0, 0, cycles);
    run_vector("CANON above", `LKB_OP_CANON, a + n, '0, n, 5, 0, 4, 4, 0, 0, 0, cycles);
    run_vector("CANON below", `LKB_OP_CANON, a, '0, n, 5, 0, 4, 4, 0, 0, 0, cycles_other);
    sb.check("CANON cycles do not depend on the value", cycles == cycles_other);
    b = random_big(4) % n;
    run_vector("MSUB", `LKB_OP_MSUB, a, b, n, 4, 4, 4, 4, 0, 0, 0, cycles);
    run_vector("MSUB swapped", `LKB_OP_MSUB, b, a, n, 4, 4, 4, 4, 0, 0, 0, cycles_other);
    sb.check("MSUB cycles do not depend on the value", cycles == cycles_other);

    // Moves
    run_vector("COPY zero-extend", `LKB_OP_COPY, random_big(3), '0, '0, 3, 0, 0, 6, 0, 0, 0,
               cycles);
    run_vector("CLEAR", `LKB_OP_CLEAR, '0, '0, '0, 0, 0, 0, 5, 0, 0, 0, cycles);
    run_vector("POW2", `LKB_OP_POW2, '0, '0, '0, 0, 0, 0, 6, 133, 0, 0, cycles);
    a = random_big(3) | 1;
    run_vector("NINV", `LKB_OP_NINV, a, '0, '0, 3, 0, 0, 2, 0, 0, 0, cycles);
    $display("NINV len_a=3: %0d cycles from issue to done", last_latency);

    // Array results
    run_array("MM", `LKB_OP_MM, 6, 5, 4, 0, 0, cycles);
    run_array("PROD", `LKB_OP_PROD, 3, 4, 0, 1, 0, cycles);
    run_array("PRODNT", `LKB_OP_PRODNT, 2, 4, 0, 0, 0, cycles);
    run_array("PRODNT bad low words", `LKB_OP_PRODNT, 2, 4, 0, 1, 1, cycles);

    // A stuck compressor carry in the main lane must raise an alarm
    begin
      int alarms_prior;
      alarms_prior = alarms;
      force dut.u_core_main.u_lane_main.y_word[5] = 1'b1;
      run_vector_faulty();
      release dut.u_core_main.u_lane_main.y_word[5];
      sb.check("stuck carry raises FADD alarm",
               alarms > alarms_prior && last_alarm[`LKB_AL_SRC] == `LKB_ASRC_FADD);
    end

    // So must a stuck operand word bit in one lane
    begin
      int alarms_prior;
      alarms_prior = alarms;
      force dut.u_core_main.u_lane_main.a_half[3] = 1'b1;
      run_vector_faulty();
      release dut.u_core_main.u_lane_main.a_half[3];
      sb.check("stuck operand select raises FADD alarm",
               alarms > alarms_prior && last_alarm[`LKB_AL_SRC] == `LKB_ASRC_FADD);
    end

    // Stuck bits that both lanes of one copy share, and one in the check copy
    stuck_in_copy(0, "read row bit of A in the main copy");
    stuck_in_copy(1, "write row bit in the main copy");
    stuck_in_copy(2, "last-row flag of the write in the main copy");
    stuck_in_copy(3, "lane operand inversion in the main copy");
    stuck_in_copy(4, "write data bit in the check copy");
    stuck_in_copy(5, "N' operand register bit in the main copy");

    // A flipped phase bit raises FADD, and the flush that follows repairs it
    begin
      int alarms_prior;
      int phase_prior;
      int c;
      alarms_prior = alarms;
      @(negedge clk);
      dut.u_core_main.phase_reg = ~dut.u_core_main.phase_reg;
      wait_cycles(3);
      sb.check("phase flip raises FADD",
               alarms > alarms_prior && last_alarm[`LKB_AL_SRC] == `LKB_ASRC_FADD);
      flush_and_wait();
      @(negedge clk);
      sb.check("phase repaired by the flush",
               dut.u_core_main.phase_reg == tb_phase && dut.u_core_check.phase_reg == tb_phase);
      phase_prior = phase_errors;
      run_vector("ADD after the phase repair", `LKB_OP_ADD, random_big(4), random_big(4), '0, 4, 4,
                 0, 4, 0, 0, 0, c);
      sb.check("reads on their phases after the repair", phase_errors == phase_prior);
    end

    // Flush in the middle of an operation
    begin
      int waited;
      waited = 0;
      a = random_big(8);
      issue(descriptor(
            `LKB_OP_COPY,
            0,
            0,
            8,
            0,
            0,
            8,
            operand(
                0, 64, 0
            ),
            operand(
                1, 0, 4
            ),
            operand(
                BANK_W2, 32, 9)
            ));
      wait_cycles(6);
      flush <= 1'b1;
      @(posedge clk);
      flush <= 1'b0;
      while (!idle && waited < 100) begin
        @(posedge clk);
        waited++;
      end
      sb.check("idle within 40 cycles of flush", idle && waited <= 40, $sformatf(
               "%0d cycles", waited));
      run_vector("COPY after flush", `LKB_OP_COPY, random_big(4), '0, '0, 4, 0, 0, 4, 0, 0, 0,
                 cycles);
    end

    // Residue prediction with lkb_resid: every vector opcode clean, then with
    // its result flipped after the lanes
    checked_all(0);
    checked_all(FAULT_HOLD);
    checked_all(FAULT_HOLD_CHECK);
    checked_all(FAULT_COPY);
    checked_all(0);

    // Held data of NINV, which has no residue check of its own
    ninv_held("NINV clean", 0);
    ninv_held("NINV, held data bit 40 flipped", NINV_FLIP);
    ninv_held("NINV clean after the flip", 0);
    ninv_held("NINV, held data bit 59 stuck", NINV_STUCK);
    ninv_held("NINV clean after the stuck bit", 0);
    ninv_held("NINV, held row bit 0 flipped", NINV_ROW_FLIP);
    ninv_held("NINV clean after the row flip", 0);

    // Shared control registers and flags
    begin
      string names[20] = '{
          "state_reg",
          "opc_reg",
          "len_a_reg",
          "len_d_reg",
          "t_reg",
          "pass_reg",
          "cfg_words_reg",
          "cfg_write_reg",
          "vec_word",
          "a_in",
          "dst_reg",
          "src_b_reg",
          "chain_reg",
          "pend_valid_reg",
          "ctx_reg",
          "cfg_flag_word_reg",
          "flag_lt_reg",
          "flag_eq_reg",
          "carry_flag_reg",
          "sign_reg"
      };
      foreach (names[i]) flip_control(i, names[i]);
    end
    checked_all(0);

    sb.check("read phases", phase_errors == 0, $sformatf("%0d", phase_errors));
    sb.check("N read from MD", side_errors == 0);
    $display("%0d passed, %0d failed", sb.passed, sb.failed);
    exit((sb.failed != 0) ? 1 : 0);
  end

  // ADD of zeros; the forced carry makes the sum wrong
  // A stuck bit in one of the two copies of the unit must raise FADD, by
  // the compare of the copies if no check inside the copy sees it
  task automatic stuck_in_copy(int which, string name);
    int alarms_prior;
    alarms_prior = alarms;
    case (which)
      0: force dut.u_core_main.u_read.row_a[4] = 1'b1;
      1: force dut.u_core_main.u_out.wr_row_reg[0] = 1'b1;
      2: force dut.u_core_main.u_out.wr_side_reg[`LKB_SIDE_LAST] = 1'b0;
      3: force dut.u_core_main.u_decode.lane_q_inv = 1'b1;
      4: force dut.u_core_check.u_out.wr_data_reg[7] = 1'b1;
      default: force dut.u_core_main.u_flags.ninv_lo_reg[2] = 1'b1;
    endcase
    if (which == 5) run_ninv_faulty();
    else run_vector_faulty();
    case (which)
      0: release dut.u_core_main.u_read.row_a[4];
      1: release dut.u_core_main.u_out.wr_row_reg[0];
      2: release dut.u_core_main.u_out.wr_side_reg[`LKB_SIDE_LAST];
      3: release dut.u_core_main.u_decode.lane_q_inv;
      4: release dut.u_core_check.u_out.wr_data_reg[7];
      default: release dut.u_core_main.u_flags.ninv_lo_reg[2];
    endcase
    sb.check({"stuck ", name, " raises FADD"},
             alarms > alarms_prior && last_alarm[`LKB_AL_SRC] == `LKB_ASRC_FADD, $sformatf(
             "%0d alarms, last %0h", alarms - alarms_prior, last_alarm));
    flush_and_wait();
  endtask

  // NINV of an odd value whose bit 2 is clear
  task automatic run_ninv_faulty();
    int c;
    bit ch;
    put(0, 64, 96'h1234_5678_9ABC_DEF0_1357_9BD9, 3);
    issue(descriptor(
          `LKB_OP_NINV,
          0,
          0,
          3,
          0,
          0,
          2,
          operand(
              0, 64, 0
          ),
          operand(
              1, 128, 4
          ),
          operand(
              BANK_W2, 32, 9)
          ));
    wait_done(c, ch);
    wait_cycles(2);
  endtask

  task automatic run_vector_faulty();
    int c;
    bit ch;
    put(0, 64, '0, 2);
    put(1, 128, '0, 2);
    issue(descriptor(
          `LKB_OP_ADD,
          0,
          0,
          2,
          2,
          0,
          2,
          operand(
              0, 64, 0
          ),
          operand(
              1, 128, 4
          ),
          operand(
              BANK_W2, 32, 9)
          ));
    wait_done(c, ch);
    wait_cycles(2);
  endtask

endmodule
