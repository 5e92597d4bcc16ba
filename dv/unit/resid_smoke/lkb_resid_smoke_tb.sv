// Smoke test of lkb_resid: tag checks, end checks, SECDED and flush

`include "lkb_defs.vh"

typedef logic [31:0] word_q[$];

// Residues straight from the definition: the value modulo 2^16-1
class resid_model;
  static function int residue(word_q words);
    longint acc = 0;
    // 2^32 is 1 modulo 2^16-1, so every word weighs the same
    foreach (words[i]) acc = (acc + longint'(words[i]) % 65535) % 65535;
    return int'(acc);
  endfunction

  static function int mul(int x, int y);
    return int'((longint'(x) * longint'(y)) % 65535);
  endfunction

  static function int canon(int x);
    return (x == 65535) ? 0 : x;
  endfunction
endclass

class resid_scoreboard;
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

module lkb_resid_smoke_tb;

  // The result line must be the last line of the log, so we leave through libc
  import "DPI-C" function void exit(int code);

  localparam int NRD = `LKB_NUM_RD;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic                        op_issue;
  logic [       `LKB_OP_W-1:0] op_desc;
  logic                        flush;
  wire                         idle;
  logic                        tags_clear;
  logic                        sweep_busy;
  logic [             NRD-1:0] rd_valid;
  logic [NRD*`LKB_DWORD_W-1:0] rd_data;
  logic [ NRD*`LKB_SIDE_W-1:0] rd_side;
  logic                        wr_req;
  logic [    `LKB_DWORD_W-1:0] wr_data;
  logic [     `LKB_SIDE_W-1:0] wr_side;
  logic                        q_valid;
  logic [     `LKB_WORD_W-1:0] q_data;
  logic                        q_chain;
  logic                        qf_valid;
  logic [     `LKB_WORD_W-1:0] qf_data;
  logic                        qf_chain;
  wire  [    2*`LKB_RES_W-1:0] ctx_res_b;
  wire  [    2*`LKB_RES_W-1:0] ctx_res_nt;
  logic                        fadd_done;
  logic                        fadd_chain;
  logic                        vec_branch;
  logic [      `LKB_RES_W-1:0] vec_high;
  logic                        mem_wr_valid;
  logic                        mem_wr_chain;
  logic [    2*`LKB_RES_W-1:0] mem_wr_res;
  wire                         op_end;
  wire                         op_end_chain;
  wire                         op_end_ok;
  logic                        commit;
  logic                        commit_chain;
  wire                         alarm_valid;
  wire  [    `LKB_ALARM_W-1:0] alarm;

  lkb_resid dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_issue    (op_issue),
      .op_desc     (op_desc),
      .flush       (flush),
      .idle        (idle),
      .tags_clear  (tags_clear),
      .sweep_busy  (sweep_busy),
      .rd_valid    (rd_valid),
      .rd_data     (rd_data),
      .rd_side     (rd_side),
      .wr_req      (wr_req),
      .wr_data     (wr_data),
      .wr_side     (wr_side),
      .mem_wr_valid(mem_wr_valid),
      .mem_wr_chain(mem_wr_chain),
      .mem_wr_res  (mem_wr_res),
      .q_valid     (q_valid),
      .q_data      (q_data),
      .q_chain     (q_chain),
      .qf_valid    (qf_valid),
      .qf_data     (qf_data),
      .qf_chain    (qf_chain),
      .ctx_res_b   (ctx_res_b),
      .ctx_res_nt  (ctx_res_nt),
      .fadd_done   (fadd_done),
      .fadd_chain  (fadd_chain),
      .vec_branch  (vec_branch),
      .vec_high    (vec_high),
      .op_end      (op_end),
      .op_end_chain(op_end_chain),
      .op_end_ok   (op_end_ok),
      .commit      (commit),
      .commit_chain(commit_chain),
      .alarm_valid (alarm_valid),
      .alarm       (alarm)
  );

  resid_scoreboard sb = new();

  // Cycle watchdog
  int cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 100000) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $display("%0d passed, %0d failed", sb.passed, sb.failed + 1);
      exit(1);
    end
  end

  // Stored rows as lkb_opmem reports them, one cycle after the write port.
  // mem_corrupt adds to the next row's residue, as a flip between the port and
  // the encoders would.
  int mem_corrupt = 0;

  function automatic logic [15:0] fold(logic [31:0] w);
    return 16'((longint'(w) % 65535));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      mem_wr_valid <= 1'b0;
      mem_wr_chain <= 1'b0;
      mem_wr_res   <= '0;
    end else begin
      mem_wr_valid <= wr_req;
      mem_wr_chain <= wr_side[`LKB_SIDE_CHAIN];
      mem_wr_res[15:0] <= wr_side[0] ? 16'((int'(fold(wr_data[31:0])) + mem_corrupt) % 65535) : 16'd0;
      mem_wr_res[31:16] <= wr_side[1] ? fold(wr_data[63:32]) : 16'd0;
      if (wr_req) mem_corrupt <= 0;
    end
  end

  // Alarm log
  logic [`LKB_ALARM_W-1:0] alarm_log[$];
  always @(posedge clk) if (rst_n && alarm_valid) alarm_log.push_back(alarm);

  // Alarms and stream end results after a flush, counted from the cycle after
  // the clock edge that takes the flush
  bit flush_watch = 0;
  bit flush_taken = 0;
  int late_alarms = 0;
  int late_ends = 0;
  always @(posedge clk) begin
    if (flush_watch && flush) flush_taken <= 1'b1;
    if (flush_taken && alarm_valid) late_alarms++;
    if (flush_taken && dut.end_valid != 0) late_ends++;
  end

  // op_end must follow fadd_done by exactly two cycles with the same chain
  int done_cycle[$];
  bit done_chain_q[$];
  int end_timing_errors = 0;
  int ends_seen = 0;
  bit last_ok;
  always @(posedge clk) begin
    if (rst_n && !flush) begin
      if (fadd_done) begin
        done_cycle.push_back(cycle);
        done_chain_q.push_back(fadd_chain);
      end
      if (op_end) begin
        ends_seen++;
        last_ok <= op_end_ok;
        if (done_cycle.size() == 0) end_timing_errors++;
        else begin
          int c;
          bit ch;
          c  = done_cycle.pop_front();
          ch = done_chain_q.pop_front();
          if (cycle - c != 2 || ch != op_end_chain) end_timing_errors++;
        end
      end
    end
  end

  function automatic logic [`LKB_OPND_W-1:0] operand(int bank, int addr, int slot);
    logic [`LKB_OPND_W-1:0] o = '0;
    o[`LKB_OPND_BANK] = bank[2:0];
    o[`LKB_OPND_ADDR] = addr[11:0];
    o[`LKB_OPND_SLOT] = slot[5:0];
    return o;
  endfunction

  function automatic logic [`LKB_OP_W-1:0] descriptor(int opc, int chain, int ctx, int slot_a,
                                                      int slot_b, int slot_d);
    logic [`LKB_OP_W-1:0] d = '0;
    d[`LKB_OP_CODE]  = opc[3:0];
    d[`LKB_OP_CHAIN] = chain[0];
    d[`LKB_OP_CTX]   = ctx[1:0];
    d[`LKB_OP_SRC_A] = operand(0, 0, slot_a);
    d[`LKB_OP_SRC_B] = operand(1, 0, slot_b);
    d[`LKB_OP_DST]   = operand(2, 0, slot_d);
    return d;
  endfunction

  function automatic word_q random_words(int n);
    word_q w;
    for (int i = 0; i < n; i++) w.push_back($urandom);
    return w;
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic issue(logic [`LKB_OP_W-1:0] d);
    op_issue <= 1'b1;
    op_desc  <= d;
    @(posedge clk);
    op_issue <= 1'b0;
  endtask

  // One stream on one port, a row every other cycle
  task automatic send_read(int port, int chain, int slot, word_q words);
    int rows = (words.size() + 1) / 2;
    for (int r = 0; r < rows; r++) begin
      logic [63:0] data = {$urandom, $urandom};
      logic [ 1:0] wmask = 2'b01;
      data[31:0] = words[2*r];
      if (2 * r + 1 < words.size()) begin
        data[63:32] = words[2*r+1];
        wmask = 2'b11;
      end
      rd_valid[port] <= 1'b1;
      rd_data[port*64+:64] <= data;
      rd_side[port*11+:11] <= {chain[0], slot[5:0], r == 0, r == rows - 1, wmask};
      @(posedge clk);
      rd_valid[port] <= 1'b0;
      @(posedge clk);
    end
  endtask

  task automatic send_write(int chain, int slot, word_q words);
    int rows = (words.size() + 1) / 2;
    for (int r = 0; r < rows; r++) begin
      logic [63:0] data = {$urandom, $urandom};
      logic [ 1:0] wmask = 2'b01;
      data[31:0] = words[2*r];
      if (2 * r + 1 < words.size()) begin
        data[63:32] = words[2*r+1];
        wmask = 2'b11;
      end
      wr_req  <= 1'b1;
      wr_data <= data;
      wr_side <= {chain[0], slot[5:0], r == 0, r == rows - 1, wmask};
      @(posedge clk);
      wr_req <= 1'b0;
      @(posedge clk);
    end
  endtask

  task automatic finish_op(int chain, output bit ok);
    fadd_done  <= 1'b1;
    fadd_chain <= chain[0];
    @(posedge clk);
    fadd_done <= 1'b0;
    @(posedge clk);
    #1;
    ok = op_end && op_end_ok && (op_end_chain == chain[0]);
    @(posedge clk);
  endtask

  // Flush, then wait for idle as the fault manager does before a retry
  task automatic do_flush();
    int waited = 0;
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    @(posedge clk);
    while (!idle && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    sb.check("idle within 40 cycles of flush", idle && waited <= 40, $sformatf("%0d cycles", waited
             ));
    done_cycle.delete();
    done_chain_q.delete();
  endtask

  task automatic do_commit(int chain);
    commit <= 1'b1;
    commit_chain <= chain[0];
    @(posedge clk);
    commit <= 1'b0;
    @(posedge clk);
  endtask

  // A vector operation that writes a slot and commits
  task automatic store(int chain, int slot, word_q words);
    bit ok;
    vec_branch = 1'b0;
    vec_high   = '0;
    issue(descriptor(`LKB_OP_COPY, chain, 0, `LKB_SLOT_HB, 0, slot));
    send_read(`LKB_RD_FADD_A, chain, `LKB_SLOT_HB, words);
    send_write(chain, slot, words);
    finish_op(chain, ok);
    sb.check($sformatf("store slot %0d op_end_ok", slot), ok);
    do_commit(chain);
  endtask

  function automatic bit alarm_seen(int source, int slot);
    foreach (alarm_log[i])
    if (alarm_log[i][`LKB_AL_SRC] == source[3:0] && alarm_log[i][5:0] == slot[5:0]) return 1;
    return 0;
  endfunction

  task automatic expect_read(string name, int port, int chain, int slot, word_q words,
                             bit expect_alarm);
    alarm_log.delete();
    send_read(port, chain, slot, words);
    wait_cycles(6);
    if (expect_alarm)
      sb.check({name, " raises RES_TAG"}, alarm_seen(`LKB_ASRC_RES_TAG, slot), $sformatf(
               "%0d alarms", alarm_log.size()));
    else sb.check({name, " no alarm"}, alarm_log.size() == 0);
  endtask

  // One row on one port, then a flush the given number of cycles after the
  // row's clock edge. Whatever stage of the stream the flush meets, neither its
  // end result nor its alarm may come out after the flush.
  task automatic flush_stream(string name, int port, int slot, word_q words, int offset);
    alarm_log.delete();
    late_alarms = 0;
    late_ends   = 0;
    flush_taken = 1'b0;
    flush_watch = 1'b1;
    rd_valid[port] <= 1'b1;
    rd_data[port*64+:64] <= {words[1], words[0]};
    rd_side[port*11+:11] <= {1'b0, slot[5:0], 1'b1, 1'b1, 2'b11};
    @(posedge clk);
    rd_valid[port] <= 1'b0;
    wait_cycles(offset);
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    wait_cycles(12);
    sb.check($sformatf("%s, flush %0d cycles after the row: no end result after it", name, offset),
             late_ends == 0, $sformatf("%0d cycles with an end result", late_ends));
    sb.check($sformatf("%s, flush %0d cycles after the row: no alarm after it", name, offset),
             late_alarms == 0, $sformatf("%0d cycles with an alarm", late_alarms));
    flush_watch = 1'b0;
    flush_taken = 1'b0;
  endtask

  // N' = -N^-1 mod 2^64 by Newton iteration
  function automatic logic [63:0] nprime(logic [63:0] n);
    logic [63:0] x = 64'd1;
    for (int i = 0; i < 7; i++) x = x * (64'd2 - n * x);
    return -x;
  endfunction

  // Left side of the MM identity from word lists
  function automatic int mm_lhs(word_q a, word_q b, word_q q, word_q qf, word_q n, word_q np);
    int qn = resid_model::mul(resid_model::residue(q), resid_model::residue(np));
    qn = (qn + resid_model::residue(qf)) % 65535;
    return (resid_model::mul(
        resid_model::residue(a), resid_model::residue(b)
    ) + resid_model::mul(
        qn, resid_model::residue(n)
    )) % 65535;
  endfunction

  // A result whose residue is the given value: random words, then the last
  // word trimmed
  function automatic word_q words_with_residue(int n, int target);
    word_q w = random_words(n);
    int r;
    w[n-1] = 32'd0;
    r = resid_model::residue(w);
    w[n-1] = 32'((target - r + 65535) % 65535);
    return w;
  endfunction

  task automatic run_mm(string name, int chain, word_q a, word_q b, word_q nt, word_q n, word_q np,
                        int slot_a, int slot_b, int slot_d, bit corrupt, output word_q t);
    word_q q = random_words(7);
    word_q qf = random_words(2);
    bit ok;
    int lhs = mm_lhs(a, b, q, qf, n, np);
    t = words_with_residue(n.size() + 1, corrupt ? (lhs + 5) % 65535 : lhs);
    alarm_log.delete();
    issue(descriptor(`LKB_OP_MM, chain, 0, slot_a, slot_b, slot_d));
    wait_cycles(1);
    #1;
    sb.check({name, " ctx_res_b"}, resid_model::canon(int'(ctx_res_b[chain*16+:16])
             ) == resid_model::canon(resid_model::residue(b)));
    sb.check({name, " ctx_res_nt"}, resid_model::canon(int'(ctx_res_nt[chain*16+:16])
             ) == resid_model::canon(resid_model::residue(nt)));
    fork
      send_read(`LKB_RD_ARR_A, chain, slot_a, a);
      begin
        send_read(`LKB_RD_ARR_B, chain, slot_b, b);
        send_read(`LKB_RD_ARR_B, chain, slot_b, b);
      end
      send_read(`LKB_RD_ARR_NT, chain, `LKB_SLOT_MOD + 1, nt);
      begin
        send_read(`LKB_RD_ARR_N, chain, `LKB_SLOT_MOD + 2, np);
        send_read(`LKB_RD_ARR_N, chain, `LKB_SLOT_MOD, n);
      end
      begin
        foreach (q[i]) begin
          q_valid <= 1'b1;
          q_data  <= q[i];
          q_chain <= chain[0];
          @(posedge clk);
        end
        q_valid <= 1'b0;
        foreach (qf[i]) begin
          qf_valid <= 1'b1;
          qf_data  <= qf[i];
          qf_chain <= chain[0];
          @(posedge clk);
        end
        qf_valid <= 1'b0;
      end
    join
    // The array needs far longer than this between its last operand row and
    // the result's last row
    wait_cycles(10);
    send_write(chain, slot_d, t);
    finish_op(chain, ok);
    wait_cycles(1);
    if (corrupt) begin
      sb.check({name, " op_end_ok low"}, !last_ok);
      sb.check({name, " RES_MUL names D"}, alarm_seen(`LKB_ASRC_RES_MUL, slot_d));
    end else begin
      sb.check({name, " op_end_ok"}, ok);
      sb.check({name, " no alarm"}, alarm_log.size() == 0, $sformatf(
               "%0d alarms, first %0h", alarm_log.size(), alarm_log.size() ? alarm_log[0] : '0));
    end
  endtask

  // Vector operations: the result, the words past len_d and the final carries
  // come from the operation's definition, not from lkb_fadd
  typedef logic [1023:0] big_t;

  function automatic big_t big_of(word_q w);
    big_t v = '0;
    foreach (w[i]) v[i*32+:32] = w[i];
    return v;
  endfunction

  function automatic word_q words_of(big_t v, int n);
    word_q w;
    for (int i = 0; i < n; i++) w.push_back(v[i*32+:32]);
    return w;
  endfunction

  function automatic big_t ones(int words);
    big_t m = '0;
    for (int i = 0; i < words * 32; i++) m[i] = 1'b1;
    return m;
  endfunction

  function automatic logic [`LKB_OP_W-1:0] vec_descriptor(int opc, int chain, int slot_a,
                                                          int slot_b, int addr_b, int slot_d,
                                                          int len_d);
    logic [`LKB_OP_W-1:0] d = descriptor(opc, chain, 0, slot_a, slot_b, slot_d);
    d[`LKB_OP_SRC_B] = operand(1, addr_b, slot_b);
    d[`LKB_OP_LEN_D] = len_d[7:0];
    return d;
  endfunction

  task automatic run_vec(string name, int opc, int chain, word_q a, word_q b, word_q n, int len_d,
                         int k, int slot_d, bit corrupt);
    big_t va = big_of(a), vb = big_of(b), vn = big_of(n), v, a_ext, p;
    int la = a.size(), lb = b.size(), ln = n.size();
    int words = len_d;
    bit branch = 0;
    int carry;
    int high;
    word_q d;
    bit ok;
    if (la > words) words = la;
    if (lb > words) words = lb;
    if (ln > words) words = ln;
    a_ext = va;
    if ((opc == `LKB_OP_DBL || opc == `LKB_OP_NORM) && la > 0 && va[la*32-1]) begin
      branch = 1;
      a_ext  = va | (ones(words) & ~ones(la));
    end
    case (opc)
      `LKB_OP_ADD: v = va + vb;
      `LKB_OP_SUB: v = va + (ones(words) & ~vb) + 1;
      `LKB_OP_DBL: begin
        p = (a_ext << 1) & ones(words);
        v = branch ? p + vn : p + (ones(words) & ~vn) + 1;
      end
      `LKB_OP_NORM: v = branch ? a_ext + vn : a_ext;
      `LKB_OP_CANON: begin
        branch = (va >= vn);
        v = branch ? va + (ones(words) & ~vn) + 1 : va;
      end
      `LKB_OP_MSUB: begin
        branch = (va < vb);
        v = va + (ones(words) & ~vb) + 1 + (branch ? vn : '0);
      end
      `LKB_OP_COPY: v = va;
      `LKB_OP_POW2: v = (k < 32 * words) ? big_t'(1) << k : '0;
      default: v = '0;
    endcase
    d = words_of(v, len_d);
    carry = int'(v >> (32 * words));
    high = (resid_model::residue(words_of(v >> (32 * len_d), words - len_d)) + carry) % 65535;
    if (corrupt) d[len_d/2] = d[len_d/2] ^ 32'h0000_0400;

    alarm_log.delete();
    issue(vec_descriptor(opc, chain, 1, 2, k, slot_d, len_d));
    fork
      if (la > 0) send_read(`LKB_RD_FADD_A, chain, 1, a);
      if (lb > 0) send_read(`LKB_RD_FADD_B, chain, 2, b);
      if (ln > 0) send_read(`LKB_RD_FADD_N, chain, `LKB_SLOT_MOD, n);
    join
    send_write(chain, slot_d, d);
    vec_branch = branch;
    vec_high   = 16'(high);
    finish_op(chain, ok);
    wait_cycles(1);
    if (corrupt) begin
      sb.check({name, " with a wrong word: op_end_ok low"}, !last_ok);
      sb.check({name, " with a wrong word: RES_MUL names D, vector reason"},
               alarm_log.size() != 0 && alarm_log[0][`LKB_AL_SRC] == `LKB_ASRC_RES_MUL &&
               alarm_log[0][5:0] == slot_d[5:0] && alarm_log[0][15:12] == 4'd2, $sformatf(
               "%0d alarms, first %0h", alarm_log.size(), alarm_log.size() ? alarm_log[0] : '0));
      do_flush();
    end else begin
      sb.check({name, " op_end_ok"}, ok);
      sb.check({name, " no alarm"}, alarm_log.size() == 0, $sformatf(
               "%0d alarms, first %0h", alarm_log.size(), alarm_log.size() ? alarm_log[0] : '0));
      do_commit(chain);
    end
  endtask

  // Operands for the vector cases: A in slot 1, B in slot 2, N in the N slot
  // of context 0. Lengths follow the sequencer's use: N has four words.
  task automatic vector_cases(bit corrupt);
    word_q n4, a4, b4, a5, a3;
    big_t vn, v;
    string tag = corrupt ? " (fault)" : "";
    vn = big_of(random_words(4));
    vn[127] = 1'b1;
    vn[0] = 1'b1;
    n4 = words_of(vn, 4);
    store(0, `LKB_SLOT_MOD, n4);

    a4 = random_words(4);
    b4 = random_words(4);
    store(0, 1, a4);
    store(0, 2, b4);
    run_vec({"ADD", tag}, `LKB_OP_ADD, 0, a4, b4, '{}, 4, 0, 9, corrupt);
    run_vec({"SUB", tag}, `LKB_OP_SUB, 1, a4, b4, '{}, 4, 0, 9, corrupt);
    // A longer B whose top word is zero, as in the final ADD of RSA_CRT
    b4.push_back(32'd0);
    store(0, 2, b4);
    run_vec({"ADD past len_d", tag}, `LKB_OP_ADD, 0, a4, b4, '{}, 4, 0, 9, corrupt);

    // Modular steps: values below N, signed values of five words
    v  = big_of(random_words(4)) % vn;
    a4 = words_of(v, 4);
    v  = big_of(random_words(4)) % vn;
    b4 = words_of(v, 4);
    store(0, 1, a4);
    store(0, 2, b4);
    run_vec({"MSUB", tag}, `LKB_OP_MSUB, 0, a4, b4, n4, 4, 0, 9, corrupt);
    store(0, 1, b4);
    store(0, 2, a4);
    run_vec({"MSUB swapped", tag}, `LKB_OP_MSUB, 0, b4, a4, n4, 4, 0, 9, corrupt);
    a5 = words_of(v + vn, 5);
    store(0, 1, a5);
    run_vec({"CANON above", tag}, `LKB_OP_CANON, 1, a5, '{}, n4, 4, 0, 9, corrupt);
    a5 = words_of(v, 5);
    store(0, 1, a5);
    run_vec({"CANON below", tag}, `LKB_OP_CANON, 0, a5, '{}, n4, 4, 0, 9, corrupt);
    run_vec({"DBL positive", tag}, `LKB_OP_DBL, 0, a5, '{}, n4, 5, 0, 9, corrupt);
    run_vec({"NORM positive", tag}, `LKB_OP_NORM, 0, a5, '{}, n4, 4, 0, 9, corrupt);
    a5 = words_of((ones(5) + 1 - v) & ones(5), 5);
    store(0, 1, a5);
    run_vec({"DBL negative", tag}, `LKB_OP_DBL, 1, a5, '{}, n4, 5, 0, 9, corrupt);
    run_vec({"NORM negative", tag}, `LKB_OP_NORM, 0, a5, '{}, n4, 4, 0, 9, corrupt);

    // Moves
    a3 = random_words(3);
    store(0, 1, a3);
    run_vec({"COPY zero-extended", tag}, `LKB_OP_COPY, 0, a3, '{}, '{}, 5, 0, 9, corrupt);
    run_vec({"CLEAR", tag}, `LKB_OP_CLEAR, 1, '{}, '{}, '{}, 4, 0, 9, corrupt);
    run_vec({"POW2", tag}, `LKB_OP_POW2, 0, '{}, '{}, '{}, 6, 133, 9, corrupt);
    run_vec({"POW2 bit 20", tag}, `LKB_OP_POW2, 0, '{}, '{}, '{}, 2, 52, 9, corrupt);
  endtask

  int unsigned seed;

  initial begin
    word_q a, a_first, b, n, nt, np, d;
    logic [63:0] n64, np64;
    logic [127:0] prod;
    bit ok;

    op_issue = 0;
    op_desc = '0;
    flush = 0;
    tags_clear = 0;
    sweep_busy = 1;
    rd_valid = '0;
    rd_data = '0;
    rd_side = '0;
    wr_req = 0;
    wr_data = '0;
    wr_side = '0;
    q_valid = 0;
    q_data = '0;
    q_chain = 0;
    qf_valid = 0;
    qf_data = '0;
    qf_chain = 0;
    fadd_done = 0;
    fadd_chain = 0;
    vec_branch = 0;
    vec_high = '0;
    commit = 0;
    commit_chain = 0;
    // Fixed seed, or +seed=N
    if (!$value$plusargs("seed=%d", seed)) seed = 32'h7E51_D001;
    void'($urandom(seed));

    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(20);
    sweep_busy = 0;
    wait_cycles(2);
    sb.check("idle after reset", idle);

    // Tags of committed slots
    a = random_words(5);
    a_first = a;
    store(0, 1, a);
    expect_read("read of committed slot", `LKB_RD_FADD_A, 0, 1, a, 0);
    d = a;
    d[2] = d[2] ^ 32'h0001_0000;
    expect_read("read with a flipped bit", `LKB_RD_FADD_A, 0, 1, d, 1);
    expect_read("read on an array port, chain 1", `LKB_RD_ARR_A, 1, 1, a, 0);
    expect_read("read of a never-written slot", `LKB_RD_FADD_B, 0, 2, a, 1);
    expect_read("read of HB with no tag", `LKB_RD_FADD_A, 0, `LKB_SLOT_HB, a, 0);
    d = '{32'hFFFF_0000};
    store(0, 3, d);
    expect_read("zero residue in either form", `LKB_RD_FADD_N, 0, 3, '{32'h0000_0000}, 0);

    // A CMP writes nothing and leaves the tag alone
    issue(descriptor(`LKB_OP_CMP, 0, 0, 1, 1, 1));
    finish_op(0, ok);
    sb.check("CMP op_end_ok", ok);
    do_commit(0);
    expect_read("tag kept after CMP", `LKB_RD_FADD_A, 0, 1, a, 0);

    // A failed tag check turns op_end_ok low for its chain
    issue(descriptor(`LKB_OP_COPY, 1, 0, 1, 0, 6));
    d = a;
    d[0] = d[0] + 1;
    send_read(`LKB_RD_FADD_A, 1, 1, d);
    send_write(1, 6, d);
    wait_cycles(2);
    finish_op(1, ok);
    sb.check("op_end_ok low after a tag failure", !ok);
    sb.check("alarm names the read slot", alarm_seen(`LKB_ASRC_RES_TAG, 1));
    do_flush();

    // Context of N = 2 words: N, N' and N tilde from N' * N
    n64 = {$urandom, $urandom} | 64'h8000_0000_0000_0001;
    np64 = nprime(n64);
    n = '{n64[31:0], n64[63:32]};
    np = '{np64[31:0], np64[63:32]};
    // N tilde = (N' N + 1) / 2^64, so the carry from the low half is added
    prod = n64 * np64 + 128'd1;
    nt = '{prod[95:64], prod[127:96]};
    store(0, `LKB_SLOT_MOD, n);
    store(0, `LKB_SLOT_MOD + 1, nt);
    store(0, `LKB_SLOT_MOD + 2, np);
    a = random_words(4);
    b = random_words(3);
    store(0, 0, a);
    store(1, 5, b);

    run_mm("MM chain 0", 0, a, b, nt, n, np, 0, 5, 8, 0, d);
    wait_cycles(4);
    do_commit(0);
    run_mm("MM chain 1 with a wrong result", 1, a, b, nt, n, np, 0, 5, 9, 1, d);
    do_flush();
    run_mm("MM chain 1 retried", 1, a, b, nt, n, np, 0, 5, 9, 0, d);
    do_commit(1);
    expect_read("MM result tag after commit", `LKB_RD_FADD_A, 1, 9, d, 0);

    // PROD and PRODNT with real products
    begin
      logic [63:0] x;
      logic [63:0] y;
      word_q xa;
      word_q yb;
      x  = {$urandom, $urandom};
      y  = {$urandom, $urandom};
      xa = '{x[31:0], x[63:32]};
      yb = '{y[31:0], y[63:32]};
      store(0, 10, xa);
      store(0, 11, yb);
      prod = x * y;
      issue(descriptor(`LKB_OP_PROD, 0, 0, 10, 11, 12));
      alarm_log.delete();
      fork
        send_read(`LKB_RD_ARR_A, 0, 10, xa);
        send_read(`LKB_RD_ARR_B, 0, 11, yb);
      join
      wait_cycles(10);
      send_write(0, 12, '{prod[31:0], prod[63:32], prod[95:64], prod[127:96]});
      finish_op(0, ok);
      sb.check("PROD op_end_ok", ok && alarm_log.size() == 0);
      do_commit(0);

      // N' * N of the context: low 64 bits are all ones
      issue(descriptor(`LKB_OP_PRODNT, 1, 0, `LKB_SLOT_MOD + 2, `LKB_SLOT_MOD, 13));
      fork
        send_read(`LKB_RD_ARR_A, 1, `LKB_SLOT_MOD + 2, np);
        send_read(`LKB_RD_ARR_B, 1, `LKB_SLOT_MOD, n);
      join
      wait_cycles(10);
      send_write(1, 13, nt);
      finish_op(1, ok);
      sb.check("PRODNT op_end_ok", ok && alarm_log.size() == 0);
      do_commit(1);
      expect_read("PRODNT result tag equals N tilde", `LKB_RD_FADD_A, 1, 13, nt, 0);
    end

    // SECDED: one flipped tag bit is corrected and written back, two alarm.
    // Bits are flipped between clock edges by a hierarchical write.
    begin
      logic [21:0] clean;
      @(negedge clk);
      clean = dut.u_tags.code_reg[1*22+:22];
      dut.u_tags.code_reg[1*22+9] = ~clean[9];
      @(posedge clk);
      #1;
      sb.check("tag bit flipped", dut.u_tags.code_reg[1*22+:22] != clean);
      expect_read("read with one tag bit flipped", `LKB_RD_FADD_A, 0, 1, a_first, 0);
      sb.check("tag written back corrected", dut.u_tags.code_reg[1*22+:22] == clean);
      @(negedge clk);
      dut.u_tags.code_reg[1*22+4]  = ~clean[4];
      dut.u_tags.code_reg[1*22+17] = ~clean[17];
      @(posedge clk);
      expect_read("read with two tag bits flipped", `LKB_RD_FADD_A, 0, 1, a_first, 1);
    end

    // Job start clears every tag
    tags_clear <= 1'b1;
    @(posedge clk);
    tags_clear <= 1'b0;
    expect_read("read after tags_clear", `LKB_RD_FADD_A, 0, 0, a, 1);

    // Flush in mid-stream
    begin
      int waited;
      waited = 0;
      issue(descriptor(`LKB_OP_COPY, 0, 0, 0, 0, 7));
      fork
        send_read(`LKB_RD_FADD_A, 0, 0, random_words(8));
        begin
          wait_cycles(5);
          flush <= 1'b1;
          @(posedge clk);
          flush <= 1'b0;
        end
      join
      while (!idle && waited < 100) begin
        @(posedge clk);
        waited++;
      end
      sb.check("idle within 40 cycles of a flush in mid-stream", idle && waited <= 40);
    end

    // Flush at every stage of a stream's end check. The last offset comes after
    // the check has finished, so the wrong row must have raised its alarm by
    // then, which shows that the offsets cover every stage.
    begin
      word_q w = random_words(2);
      word_q bad;
      store(0, 4, w);
      bad = w;
      bad[1] = bad[1] ^ 32'h0000_8000;
      for (int offset = 0; offset <= 8; offset++) begin
        flush_stream("right row on ARR_B", `LKB_RD_ARR_B, 4, w, offset);
        flush_stream("wrong row on FADD_A", `LKB_RD_FADD_A, 4, bad, offset);
      end
      sb.check("wrong row on FADD_A, flush 8 cycles after the row: RES_TAG before it",
               alarm_seen(`LKB_ASRC_RES_TAG, 4), $sformatf("%0d alarms", alarm_log.size()));
    end

    // Residue prediction of every vector opcode, then the same cases with one
    // result bit flipped
    tags_clear <= 1'b0;
    vector_cases(0);
    vector_cases(1);

    // A flip between the write port and the encoders: the result is right at
    // the port and wrong in memory
    begin
      word_q w = random_words(5);
      bit ok;
      store(0, 3, w);
      alarm_log.delete();
      issue(descriptor(`LKB_OP_COPY, 1, 0, 3, 0, 10));
      send_read(`LKB_RD_FADD_A, 1, 3, w);
      mem_corrupt = 77;
      send_write(1, 10, w);
      finish_op(1, ok);
      wait_cycles(1);
      sb.check("write path flip: op_end_ok low", !last_ok);
      sb.check("write path flip: RES_MUL names D, write reason",
               alarm_log.size() != 0 && alarm_log[0][`LKB_AL_SRC] == `LKB_ASRC_RES_MUL &&
               alarm_log[0][5:0] == 6'd10 && alarm_log[0][15:12] == 4'd3, $sformatf(
               "%0d alarms, first %0h", alarm_log.size(), alarm_log.size() ? alarm_log[0] : '0));
      do_flush();
      issue(descriptor(`LKB_OP_COPY, 1, 0, 3, 0, 10));
      send_read(`LKB_RD_FADD_A, 1, 3, w);
      send_write(1, 10, w);
      finish_op(1, ok);
      sb.check("write path retry passes", ok);
      do_commit(1);
    end

    // Valid bits: one flip is corrected and written back, two alarm
    begin
      word_q w = random_words(3);
      logic [63:0] clean;
      store(0, 5, w);
      @(negedge clk);
      clean = dut.u_tags.valid_reg;
      dut.u_tags.valid_reg[5] = 1'b0;
      @(posedge clk);
      #1;
      sb.check("valid bit flip corrected in the same cycle", dut.u_tags.valid[5]);
      @(posedge clk);
      #1;
      sb.check("valid bit written back", dut.u_tags.valid_reg == clean);
      expect_read("read after a valid bit flip", `LKB_RD_FADD_A, 0, 5, w, 0);
      @(negedge clk);
      dut.u_tags.valid_reg[40] = ~dut.u_tags.valid_reg[40];
      @(posedge clk);
      #1;
      sb.check("flip of an invalid slot's bit written back", dut.u_tags.valid_reg == clean);
      @(negedge clk);
      dut.u_tags.valid_check_reg[2] = ~dut.u_tags.valid_check_reg[2];
      @(posedge clk);
      expect_read("read after a check bit flip", `LKB_RD_FADD_A, 0, 5, w, 0);
      @(negedge clk);
      dut.u_tags.valid_reg[5] = 1'b0;
      dut.u_tags.valid_reg[9] = ~dut.u_tags.valid_reg[9];
      @(posedge clk);
      expect_read("read after two valid bit flips", `LKB_RD_FADD_A, 0, 5, w, 1);
      tags_clear <= 1'b1;
      @(posedge clk);
      tags_clear <= 1'b0;
      store(0, 5, w);
      expect_read("tags usable again after a clear", `LKB_RD_FADD_A, 0, 5, w, 0);
    end

    sb.check("op_end two cycles after fadd_done", end_timing_errors == 0 && ends_seen > 0,
             $sformatf("%0d errors in %0d ends", end_timing_errors, ends_seen));
    $display("%0d passed, %0d failed", sb.passed, sb.failed);
    exit((sb.failed != 0) ? 1 : 0);
  end

endmodule
