// Smoke test of lkb_mmarray: MM, PROD and PRODNT results against wide-vector arithmetic

`include "lkb_defs.vh"

`ifndef SMOKE_NUM_PE
`define SMOKE_NUM_PE 4
`endif
`ifndef SMOKE_MAX_WORDS
`define SMOKE_MAX_WORDS 16
`endif

localparam int BIG_W = 32 * (3 * `SMOKE_MAX_WORDS + 16);
typedef logic [BIG_W-1:0] big_t;

// Reference arithmetic, written from the algorithm and opcode table
class mm_model;
  static function big_t random_words(int words);
    big_t v = '0;
    for (int i = 0; i < words; i++) v[i*32+:32] = $urandom();
    return v;
  endfunction

  // -N^-1 mod 2^64 by Newton steps
  static function logic [63:0] nprime(logic [63:0] n0);
    logic [63:0] x = 64'd1;
    for (int i = 0; i < 7; i++) x = x * (64'd2 - n0 * x);
    return -x;
  endfunction

  // Remainder by shift and subtract; the simulator's wide modulo stops at 4,096 bits
  static function big_t big_mod(big_t x, big_t n);
    big_t r = '0;
    int   top = BIG_W - 1;
    while (top > 0 && !x[top]) top--;
    for (int i = top; i >= 0; i--) begin
      r = (r << 1) | big_t'(x[i]);
      if (r >= n) r = r - n;
    end
    return r;
  endfunction

  // D must be below 2N and congruent to A*B*2^(-32m), checked as D*2^(32m) = A*B mod N
  static function bit mm_ok(big_t d, big_t a, big_t b, big_t n, int m, output string why);
    big_t lhs;
    big_t rhs;
    if (d >= (n << 1)) begin
      why = "D not below 2N";
      return 0;
    end
    lhs = big_mod(d << (32 * m), n);
    rhs = big_mod(a * b, n);
    if (lhs != rhs) begin
      why = "D*R != A*B mod N";
      return 0;
    end
    why = "";
    return 1;
  endfunction

  // The loop and fix step exactly as the algorithm defines them
  static function big_t mm_exact(big_t a, big_t b, big_t n, big_t nt, logic [63:0] np, int m);
    big_t t = '0;
    big_t q;
    big_t qf;
    for (int i = 0; i < m; i++) begin
      q = t & 64'hFFFF_FFFF;
      t = (t >> 32) + (((q * nt) + (big_t'(a[i*32+:32]) * b)) << 32);
    end
    qf = (t * np) & {64{1'b1}};
    return (t + qf * n) >> 64;
  endfunction

  static function logic [15:0] residue(big_t v, int words);
    logic [16:0] acc = 17'd0;
    for (int i = 0; i < 2 * words; i++) begin
      acc = {1'b0, acc[15:0]} + {1'b0, v[i*16+:16]};
      acc = {1'b0, acc[15:0]} + {16'd0, acc[16]};
    end
    return acc[15:0];
  endfunction
endclass

// One array operation and its expected outcome
class mm_case;
  int opc;
  int len_a;
  int len_b;
  int len_n;
  big_t a;
  big_t b;
  big_t n;
  big_t nt;
  logic [63:0] np;
  string name;

  // Descriptor lengths when they differ from the loaded operands
  int desc_len_a = -1;
  int desc_len_b = -1;
  int desc_len_n = -1;

  // Set to issue the same operands again
  bit keep_operands = 1'b0;

  function new(string name, int opc, int len_a, int len_b, int len_n);
    this.name  = name;
    this.opc   = opc;
    this.len_a = len_a;
    this.len_b = len_b;
    this.len_n = len_n;
  endfunction

  function void fill();
    big_t two_n;
    big_t wide;
    n = mm_model::random_words(len_n);
    n[0] = 1'b1;
    n[len_n*32-1] = 1'b1;
    np = mm_model::nprime(n[63:0]);
    wide = big_t'(np) * n + 1;
    nt = wide >> 64;
    a = mm_model::random_words(len_a);
    if (opc == `LKB_OP_MM) begin
      two_n = n << 1;
      b = mm_model::big_mod(mm_model::random_words(len_b), two_n);
    end else begin
      b = mm_model::random_words(len_b);
    end
  endfunction
endclass

module lkb_mmarray_smoke_tb;
  localparam int NUM_PE = `SMOKE_NUM_PE;
  localparam int MAX_WORDS = `SMOKE_MAX_WORDS;
  localparam int WATCHDOG = 40000;
  localparam int PE_ONE = (NUM_PE > 1) ? 1 : 0;
  localparam int PE_TWO = (NUM_PE > 2) ? 2 : NUM_PE - 1;
  localparam int PE_LAST = NUM_PE - 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic                      op_issue;
  logic [     `LKB_OP_W-1:0] op_desc;
  logic                      ready;
  logic                      flush;
  logic                      idle;
  logic [        NUM_PE-1:0] retired_mask;
  logic [  2*`LKB_RES_W-1:0] ctx_res_b;
  logic [  2*`LKB_RES_W-1:0] ctx_res_nt;
  logic [               3:0] rd_req;
  logic [ 4*`LKB_BANK_W-1:0] rd_bank;
  logic [  4*`LKB_ROW_W-1:0] rd_row;
  logic [ 4*`LKB_SIDE_W-1:0] rd_side;
  logic [               3:0] rd_valid;
  logic [4*`LKB_DWORD_W-1:0] rd_data;
  logic                      res_valid;
  logic [    `LKB_CSW_W-1:0] res_word;
  logic                      res_chain;
  logic                      res_first;
  logic                      res_last;
  logic                      q_valid;
  logic [   `LKB_WORD_W-1:0] q_data;
  logic                      q_chain;
  logic                      qf_valid;
  logic [   `LKB_WORD_W-1:0] qf_data;
  logic                      qf_chain;
  logic                      alarm_valid;
  logic [  `LKB_ALARM_W-1:0] alarm;

  lkb_mmarray #(
      .NUM_PE   (NUM_PE),
      .MAX_WORDS(MAX_WORDS)
  ) u_mmarray (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_issue    (op_issue),
      .op_desc     (op_desc),
      .ready       (ready),
      .flush       (flush),
      .idle        (idle),
      .retired_mask(retired_mask),
      .ctx_res_b   (ctx_res_b),
      .ctx_res_nt  (ctx_res_nt),
      .rd_req      (rd_req),
      .rd_bank     (rd_bank),
      .rd_row      (rd_row),
      .rd_side     (rd_side),
      .rd_valid    (rd_valid),
      .rd_data     (rd_data),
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
      .alarm_valid (alarm_valid),
      .alarm       (alarm)
  );

  // Banks and read ports, three cycles from request to data
  logic [31:0] mem[0:`LKB_NUM_BANKS-1][0:`LKB_BANK_WORDS-1];
  logic [3:0] pipe_valid[0:2];
  logic [`LKB_DWORD_W-1:0] pipe_data[0:2][0:3];
  logic [`LKB_SIDE_W-1:0] pipe_side[0:2][0:3];
  int conflicts = 0;

  always_ff @(posedge clk) begin
    for (int p = 0; p < 4; p++) begin
      logic [`LKB_BANK_W-1:0] bank;
      logic [ `LKB_ROW_W-1:0] row;
      bank = rd_bank[p*`LKB_BANK_W+:`LKB_BANK_W];
      row  = rd_row[p*`LKB_ROW_W+:`LKB_ROW_W];
      pipe_data[0][p] <= {mem[bank][{row, 1'b1}], mem[bank][{row, 1'b0}]};
      pipe_side[0][p] <= rd_side[p*`LKB_SIDE_W+:`LKB_SIDE_W];
      for (int o = p + 1; o < 4; o++) begin
        if (rd_req[p] && rd_req[o] && bank == rd_bank[o*`LKB_BANK_W+:`LKB_BANK_W]) conflicts++;
      end
    end
    pipe_valid[0] <= rst_n ? rd_req : 4'd0;
    pipe_valid[1] <= pipe_valid[0];
    pipe_valid[2] <= pipe_valid[1];
    pipe_data[1]  <= pipe_data[0];
    pipe_data[2]  <= pipe_data[1];
    pipe_side[1]  <= pipe_side[0];
    pipe_side[2]  <= pipe_side[1];
  end

  assign rd_valid = pipe_valid[2];
  always_comb begin
    for (int p = 0; p < 4; p++) rd_data[p*`LKB_DWORD_W+:`LKB_DWORD_W] = pipe_data[2][p];
  end

  // Result and quotient collection
  big_t result;
  int result_words;
  int result_firsts;
  int result_lasts;
  int q_count;
  int qf_count;
  int alarms = 0;
  bit fault_phase = 1'b0;
  bit first_alarm_seen = 1'b0;
  logic [`LKB_ALARM_W-1:0] first_alarm;
  longint cycle = 0;
  longint first_issue_cycle;
  longint last_word_cycle;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (res_valid) begin
      result <= result + ((big_t'(res_word[`LKB_CSW_SUM]) + big_t'(res_word[`LKB_CSW_CARRY]))
                          << (32 * result_words));
      result_words <= result_words + 1;
      if (res_first) result_firsts <= result_firsts + 1;
      if (res_last) begin
        result_lasts <= result_lasts + 1;
        last_word_cycle <= cycle;
      end
    end
    if (q_valid) q_count <= q_count + 1;
    if (qf_valid) qf_count <= qf_count + 1;
    if (alarm_valid && rst_n && !first_alarm_seen) begin
      first_alarm_seen <= 1'b1;
      first_alarm <= alarm;
    end
    if (alarm_valid && rst_n && !fault_phase) begin
      alarms <= alarms + 1;
      $display("alarm src %0d pe %0d word %0d iter %0d", alarm[`LKB_AL_SRC], alarm[`LKB_AL_PE],
               alarm[`LKB_AL_WORD], alarm[`LKB_AL_ITER]);
    end
  end

  // Quotient resolve events of every PE
  logic [NUM_PE-1:0] resolve_now;
  longint resolve_cycles[$];
  for (genvar k = 0; k < NUM_PE; k++) begin : g_probe
    assign resolve_now[k] = u_mmarray.g_pe[k].u_pe.resolve_valid;
  end
  always @(posedge clk) begin
    if (rst_n && |resolve_now) resolve_cycles.push_back(cycle);
  end

  // PE alarm outputs, the PE in a fix pass, and a multiplier fault that shows only in fix passes
  logic [NUM_PE-1:0] pe_err_fix;
  logic [NUM_PE-1:0] pe_err_ctl;
  logic [NUM_PE-1:0] pe_fix_on;
  logic [NUM_PE-1:0] pe_err_fix_seen;
  logic [NUM_PE-1:0] pe_err_ctl_seen;
  int fix_pe = -1;
  int pe_named_alarms = 0;
  int fixbus_alarms = 0;
  bit fix_mul_fault = 1'b0;
  bit fix_bus_fault = 1'b0;
  bit fix_count_fault = 1'b0;
  for (genvar k = 0; k < NUM_PE; k++) begin : g_pe_probe
    assign pe_err_fix[k] = u_mmarray.g_pe[k].u_pe.err_fix;
    assign pe_err_ctl[k] = u_mmarray.g_pe[k].u_pe.err_ctl;
    assign pe_fix_on[k]  = u_mmarray.g_pe[k].u_pe.fix_on;

    // Quotient bit 5 of the second multiplier stuck at one; the row and its predicted parity
    // change together, so only the residue of the pass can see it
    always @(negedge clk) begin
      if (fix_mul_fault && pe_fix_on[k]) force u_mmarray.g_pe[k].u_pe.mul_q[5] = 1'b1;
      else release u_mmarray.g_pe[k].u_pe.mul_q[5];
    end

    // Bit 1 of the fix step counter copy stuck at one in every PE
    always @(negedge clk) begin
      if (fix_count_fault) force u_mmarray.g_pe[k].u_pe.u_ctl_dup.fix_f_inv_reg[1] = 1'b1;
      else release u_mmarray.g_pe[k].u_pe.u_ctl_dup.fix_f_inv_reg[1];
    end

    // Fix-bus bit 9 stuck at one after the array's register, where only the PE sees it: the
    // product stage and the PE's fix input register take the stuck bit
    always @(negedge clk) begin
      if (fix_bus_fault && pe_fix_on[k]) force u_mmarray.g_pe[k].u_pe.mul_b[9] = 1'b1;
      else release u_mmarray.g_pe[k].u_pe.mul_b[9];
      if (fix_bus_fault) force u_mmarray.g_pe[k].u_pe.fix_prev_reg[9] = 1'b1;
      else release u_mmarray.g_pe[k].u_pe.fix_prev_reg[9];
    end
  end
  // PE-local checks: a flip of the fix-pass quotient register as it goes out, and a flip of link
  // word 0 on its way into PE_TWO as that PE starts its pass
  int local_fault = 0;
  bit local_done = 1'b0;
  int local_hit_pe = -1;
  logic [NUM_PE-1:0] link0_hold = '0;
  logic [31:0] link0_word[NUM_PE];
  for (genvar k = 0; k < NUM_PE; k++) begin : g_local_probe
    always @(negedge clk) begin
      if (local_fault == 1 && !local_done && u_mmarray.g_pe[k].u_pe.qf_valid_reg) begin
        u_mmarray.g_pe[k].u_pe.qf_data_reg[5] <= !u_mmarray.g_pe[k].u_pe.qf_data_reg[5];
        local_done   = 1'b1;
        local_hit_pe = k;
      end
      if (link0_hold[k]) begin
        release u_mmarray.g_pe[k].u_pe.s_link_sum;
        link0_hold[k] = 1'b0;
      end else if (local_fault == 2 && !local_done && k == PE_TWO &&
                   u_mmarray.g_pe[k].u_pe.normal_start && u_mmarray.g_pe[k].u_pe.s_link_first) begin
        link0_word[k] = u_mmarray.g_pe[k].u_pe.s_link_sum ^ 32'h0000_0008;
        force u_mmarray.g_pe[k].u_pe.s_link_sum = link0_word[k];
        link0_hold[k] = 1'b1;
        local_done = 1'b1;
        local_hit_pe = k;
      end
    end
  end

  always @(posedge clk) begin
    pe_err_fix_seen <= pe_err_fix_seen | pe_err_fix;
    pe_err_ctl_seen <= pe_err_ctl_seen | pe_err_ctl;
    for (int k = 0; k < NUM_PE; k++) if (pe_fix_on[k]) fix_pe <= k;
    if (alarm_valid && rst_n) begin
      if (alarm[`LKB_AL_SRC] inside {`LKB_ASRC_PE_CSA, `LKB_ASRC_PE_REG, `LKB_ASRC_PE_QADD,
                                     `LKB_ASRC_PE_PASS}) begin
        pe_named_alarms <= pe_named_alarms + 1;
      end
      if (alarm[`LKB_AL_SRC] == `LKB_ASRC_FIXBUS) fixbus_alarms <= fixbus_alarms + 1;
    end
  end

  int passed = 0;
  int failed = 0;

  function automatic int lim(int words);
    return (words < MAX_WORDS) ? words : MAX_WORDS;
  endfunction

  function automatic int lim_a(int words);
    return (words < MAX_WORDS + 2) ? words : MAX_WORDS + 2;
  endfunction

  task automatic check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endtask

  function automatic logic [`LKB_OPND_W-1:0] operand(int bank, int addr, int slot);
    logic [`LKB_OPND_W-1:0] o;
    o = '0;
    o[`LKB_OPND_BANK] = bank[`LKB_BANK_W-1:0];
    o[`LKB_OPND_ADDR] = addr[`LKB_ADDR_W-1:0];
    o[`LKB_OPND_SLOT] = slot[`LKB_SLOT_W-1:0];
    return o;
  endfunction

  task automatic load(int bank, int addr, big_t v, int words);
    for (int i = 0; i < words; i++) mem[bank][addr+i] = v[i*32+:32];
  endtask

  // Run one operation and compare its result stream with the model
  task automatic issue_case(mm_case t, output longint issue_cycle);
    int ctx = 0;
    int md_base = ctx * 1024;
    int waited = 0;

    if (!t.keep_operands) t.fill();
    load(`LKB_BANK_W0, 0, t.a, t.len_a);
    if (t.opc == `LKB_OP_MM) load(`LKB_BANK_W1, 0, t.b, t.len_b);
    else load(`LKB_BANK_W1, 0, t.b, t.len_b);
    load(`LKB_BANK_MD, md_base + 0, t.n, t.len_n);
    load(`LKB_BANK_MD, md_base + 256, t.nt, t.len_n);
    load(`LKB_BANK_MD, md_base + 512, big_t'(t.np), 2);

    ctx_res_b  = {2{mm_model::residue(t.b, t.len_b)}};
    ctx_res_nt = {2{mm_model::residue(t.nt, t.len_n)}};

    // Inputs change on the falling edge, away from the sampling edge. Every case runs on chain 0,
    // so the next one waits for the array to be idle, not only ready for the other chain.
    @(negedge clk);
    while (!(ready && idle) && waited < WATCHDOG) begin
      @(negedge clk);
      waited++;
    end

    result = '0;
    result_words = 0;
    result_firsts = 0;
    result_lasts = 0;
    q_count = 0;
    qf_count = 0;

    op_desc = '0;
    op_desc[`LKB_OP_CODE] = t.opc[`LKB_OPC_W-1:0];
    op_desc[`LKB_OP_CHAIN] = 1'b0;
    op_desc[`LKB_OP_CTX] = ctx[`LKB_CTX_W-1:0];
    op_desc[`LKB_OP_LEN_A] = (t.desc_len_a < 0) ? t.len_a[`LKB_LEN_W-1:0] : t.desc_len_a[`LKB_LEN_W-1:0];
    op_desc[`LKB_OP_LEN_B] = (t.desc_len_b < 0) ? t.len_b[`LKB_LEN_W-1:0] : t.desc_len_b[`LKB_LEN_W-1:0];
    op_desc[`LKB_OP_LEN_N] = (t.desc_len_n < 0) ? t.len_n[`LKB_LEN_W-1:0] : t.desc_len_n[`LKB_LEN_W-1:0];
    op_desc[`LKB_OP_SRC_A] = operand(`LKB_BANK_W0, 0, 0);
    op_desc[`LKB_OP_SRC_B] = operand(`LKB_BANK_W1, 0, 4);
    op_desc[`LKB_OP_DST] = operand(`LKB_BANK_W2, 0, 8);
    op_issue = 1'b1;
    issue_cycle = cycle;
    @(negedge clk);
    op_issue = 1'b0;
  endtask

  task automatic run_case(mm_case t);
    int m = t.len_a + 2;
    int expect_words;
    int waited = 0;
    string why;
    big_t expect_prod;
    longint issue_cycle;

    resolve_cycles.delete();
    issue_case(t, issue_cycle);

    waited = 0;
    while (!(result_lasts > 0 && idle) && waited < WATCHDOG) begin
      @(negedge clk);
      waited++;
    end
    check(waited < WATCHDOG, {t.name, ": finished before the watchdog"});

    if (t.opc == `LKB_OP_MM) begin
      expect_words = t.len_n + 1;
      check(mm_model::mm_ok(result, t.a, t.b, t.n, m, why), {t.name, ": ", why});
      expect_prod = mm_model::mm_exact(t.a, t.b, t.n, t.nt, t.np, m);
      check(result == expect_prod, $sformatf(
            "%s: D %0h, algorithm gives %0h", t.name, result[255:0], expect_prod[255:0]));
      check(q_count == m, $sformatf("%s: %0d quotients, expected %0d", t.name, q_count, m));
      check(qf_count == 2, $sformatf("%s: %0d fix quotients", t.name, qf_count));
    end else begin
      expect_words = t.len_a + t.len_b;
      expect_prod  = t.a * t.b;
      check(result == expect_prod, $sformatf(
            "%s: product %0h, expected %0h", t.name, result[255:0], expect_prod[255:0]));
    end
    // Pass i runs on the (i mod A)-th active slot k of round i / A and starts at
    // round * max(2P, W) + 2k, whatever the retired slots
    begin
      int active_slots[$];
      int active;
      int words = (t.opc == `LKB_OP_MM) ? t.len_n + 3 : t.len_b + 2;
      int period = (2 * NUM_PE > words) ? 2 * NUM_PE : words;
      bit timing_ok = (resolve_cycles.size() == m);
      for (int k = 0; k < NUM_PE; k++) if (!retired_mask[k]) active_slots.push_back(k);
      active = active_slots.size();
      for (int i = 0; i < resolve_cycles.size() && timing_ok; i++) begin
        if (resolve_cycles[i] - resolve_cycles[0] !=
            (i / active) * period + 2 * (active_slots[i % active] - active_slots[0])) begin
          timing_ok = 0;
        end
      end
      check(timing_ok, $sformatf(
            "%s: %0d resolves on the pass schedule, expected %0d", t.name, resolve_cycles.size(), m
            ));
    end
    check(result_words == expect_words, $sformatf(
          "%s: %0d words, expected %0d", t.name, result_words, expect_words));
    check(result_firsts == 1 && result_lasts == 1, {t.name, ": one first and one last flag"});
    $display("%s: %0d cycles from issue to last result word", t.name,
             last_word_cycle - issue_cycle);
  endtask

  task automatic apply_fault(int id);
    case (id)
      0: force u_mmarray.g_pe[PE_ONE].u_pe.pp_rows[3*65+12] = 1'b1;
      1: force u_mmarray.g_pe[PE_TWO].u_pe.link_sum_reg[7] = 1'b1;
      2: force u_mmarray.g_pe[0].u_pe.rs_main[3] = 1'b1;
      3: force u_mmarray.g_sched[0].u_sched.res_b_reg = 16'h1234;
      4: force u_mmarray.u_ring.feed_b_reg[5] = 1'b1;
      5: force u_mmarray.u_ring.fix_word_reg[9] = 1'b1;
      6: force u_mmarray.u_ring.ring_out[4] = 1'b1;
      7: force u_mmarray.g_sched[0].u_sched.iter_inv_reg = 8'd77;
      8: force u_mmarray.g_pe[PE_LAST].u_pe.u_acc.acc_carry[9] = 1'b1;
      9: force u_mmarray.g_pe[PE_LAST].u_pe.u_acc.u_acc_tree.g_layer[0].g_fa[0].s[9] = 1'b1;
      10: force u_mmarray.g_pe[PE_ONE].u_pe.u_ctl_dup.acc_j_inv_reg[2] = 1'b0;
      11: fix_count_fault = 1'b1;
      12: force u_mmarray.g_pe[PE_ONE].u_bypass.link2_reg[2*32+1] = 1'b1;
      13: force u_mmarray.g_pe[PE_ONE].u_bypass.op2_reg[32] = 1'b1;
      14: force u_mmarray.u_ring.head_stored_reg = 1'b1;
      15: force u_mmarray.u_ring.head_act_reg[0] = 1'b0;
      default: ;
    endcase
  endtask

  task automatic remove_fault(int id);
    case (id)
      0: release u_mmarray.g_pe[PE_ONE].u_pe.pp_rows[3*65+12];
      1: release u_mmarray.g_pe[PE_TWO].u_pe.link_sum_reg[7];
      2: release u_mmarray.g_pe[0].u_pe.rs_main[3];
      3: release u_mmarray.g_sched[0].u_sched.res_b_reg;
      4: release u_mmarray.u_ring.feed_b_reg[5];
      5: release u_mmarray.u_ring.fix_word_reg[9];
      6: release u_mmarray.u_ring.ring_out[4];
      7: release u_mmarray.g_sched[0].u_sched.iter_inv_reg;
      8: release u_mmarray.g_pe[PE_LAST].u_pe.u_acc.acc_carry[9];
      9: release u_mmarray.g_pe[PE_LAST].u_pe.u_acc.u_acc_tree.g_layer[0].g_fa[0].s[9];
      10: release u_mmarray.g_pe[PE_ONE].u_pe.u_ctl_dup.acc_j_inv_reg[2];
      11: fix_count_fault = 1'b0;
      12: release u_mmarray.g_pe[PE_ONE].u_bypass.link2_reg[2*32+1];
      13: release u_mmarray.g_pe[PE_ONE].u_bypass.op2_reg[32];
      14: release u_mmarray.u_ring.head_stored_reg;
      15: release u_mmarray.u_ring.head_act_reg[0];
      default: ;
    endcase
  endtask

  // An MM with one forced fault; the first alarm must name the expected source and PE
  task automatic run_fault(int id, string name, int expect_src, int expect_pe);
    mm_case t;
    longint issue_cycle;
    int waited = 0;
    int to_idle = 0;
    // Long enough that every PE runs and the ring buffer holds words (s + 3 > 2P)
    t = new({"fault: ", name}, `LKB_OP_MM, lim(2 * NUM_PE) + 1, lim(2 * NUM_PE) + 1,
            lim(2 * NUM_PE));
    first_alarm_seen = 1'b0;
    issue_case(t, issue_cycle);
    apply_fault(id);
    while (!first_alarm_seen && waited < WATCHDOG) begin
      @(negedge clk);
      waited++;
    end
    check(first_alarm_seen, {t.name, ": alarm raised"});
    if (first_alarm_seen) begin
      check(
          int'(first_alarm[`LKB_AL_SRC]) == expect_src && int'(first_alarm[`LKB_AL_PE]) == expect_pe,
          $sformatf(
          "%s: alarm source %0d PE %0d, expected %0d PE %0d",
          t.name,
          first_alarm[`LKB_AL_SRC],
          first_alarm[`LKB_AL_PE],
          expect_src,
          expect_pe
          ));
    end
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    remove_fault(id);
    while (!idle && to_idle < 100) begin
      @(negedge clk);
      to_idle++;
    end
    check(to_idle < 40, $sformatf("%s: idle %0d cycles after flush", t.name, to_idle));
  endtask

  // Flush, then wait for the array to go idle
  task automatic flush_to_idle(string name);
    int to_idle = 0;
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    while (!idle && to_idle < 100) begin
      @(negedge clk);
      to_idle++;
    end
    check(to_idle < 40, $sformatf("%s: idle %0d cycles after flush", name, to_idle));
  endtask

  // Run an MM to its end (or the watchdog) with every alarm counted
  task automatic run_counting_alarms(mm_case t);
    longint issue_cycle;
    int waited = 0;
    issue_case(t, issue_cycle);
    while (!(result_lasts > 0 && ready) && waited < WATCHDOG) begin
      @(negedge clk);
      waited++;
    end
    check(waited < WATCHDOG, {t.name, ": finished before the watchdog"});
    // The fix-pass check reports in the cycle after the array's last result word
    repeat (4) @(negedge clk);
  endtask

  // A fix-bus bit stuck at the array's register or at the PE inputs, on two tries with the same
  // operands so that it hits the same words: FIXBUS and err_fix of the fix PE, and never an alarm
  // that names a PE
  task automatic run_fix_bus_stuck(bit at_pe);
    mm_case t;
    int s = lim(2 * NUM_PE);
    t = new(
        at_pe ? "fault: fix-bus bit stuck at the PE inputs" :
                "fault: fix-bus bit stuck at the array register",
        `LKB_OP_MM,
        s + 1,
        s + 1,
        s
    );
    for (int try_index = 0; try_index < 2; try_index++) begin
      pe_named_alarms = 0;
      fixbus_alarms   = 0;
      pe_err_fix_seen = '0;
      if (at_pe) fix_bus_fault = 1'b1;
      else force u_mmarray.u_ring.fix_word_reg[9] = 1'b1;
      run_counting_alarms(t);
      check(fixbus_alarms > 0, $sformatf("%s, try %0d: FIXBUS raised", t.name, try_index));
      check(pe_err_fix_seen[fix_pe], $sformatf(
            "%s, try %0d: err_fix of the fix PE %0d", t.name, try_index, fix_pe));
      check(pe_named_alarms == 0, $sformatf(
            "%s, try %0d: %0d alarms name a PE", t.name, try_index, pe_named_alarms));
      fix_bus_fault = 1'b0;
      release u_mmarray.u_ring.fix_word_reg[9];
      flush_to_idle(t.name);
      t.keep_operands = 1'b1;
    end
  endtask

  // A multiplier fault that shows only in fix passes must be named by the PE that ran the fix pass
  task automatic run_fix_mul_fault();
    mm_case t;
    int s = lim(2 * NUM_PE);
    t = new("fault: quotient bit of the fix multiplier", `LKB_OP_MM, s + 1, s + 1, s);
    first_alarm_seen = 1'b0;
    fix_mul_fault = 1'b1;
    run_counting_alarms(t);
    fix_mul_fault = 1'b0;
    check(first_alarm_seen, {t.name, ": alarm raised"});
    check(
        int'(first_alarm[`LKB_AL_SRC]) == `LKB_ASRC_PE_PASS &&
              int'(first_alarm[`LKB_AL_PE]) == fix_pe,
        $sformatf(
        "%s: alarm source %0d PE %0d, expected %0d PE %0d",
        t.name,
        first_alarm[`LKB_AL_SRC],
        first_alarm[`LKB_AL_PE],
        `LKB_ASRC_PE_PASS,
        fix_pe
        ));
    flush_to_idle(t.name);
  endtask

  // Stuck valid flags and word counts of one PE
  task automatic apply_local_fault(int id);
    case (id)
      3: force u_mmarray.g_pe[0].u_pe.link_valid_reg = 1'b0;
      4: force u_mmarray.g_pe[PE_ONE].u_pe.link_first_reg = 1'b1;
      5: force u_mmarray.g_pe[PE_ONE].u_pe.op1_valid_reg = 1'b1;
      6: force u_mmarray.g_pe[PE_ONE].u_pe.op2_valid_reg = 1'b1;
      7: force u_mmarray.g_pe[PE_ONE].u_pe.emit_valid_reg = 1'b1;
      8: force u_mmarray.g_pe[PE_ONE].u_pe.q_valid_reg = 1'b1;
      9: force u_mmarray.g_pe[PE_ONE].u_pe.qf_valid_reg = 1'b1;
      10: force u_mmarray.g_pe[PE_ONE].u_pe.u_ctl.emit_words_reg[4] = 1'b1;
      11: force u_mmarray.g_pe[PE_ONE].u_pe.u_ctl.words_reg[4] = 1'b1;
      default: ;
    endcase
  endtask

  task automatic remove_local_fault(int id);
    case (id)
      3: release u_mmarray.g_pe[0].u_pe.link_valid_reg;
      4: release u_mmarray.g_pe[PE_ONE].u_pe.link_first_reg;
      5: release u_mmarray.g_pe[PE_ONE].u_pe.op1_valid_reg;
      6: release u_mmarray.g_pe[PE_ONE].u_pe.op2_valid_reg;
      7: release u_mmarray.g_pe[PE_ONE].u_pe.emit_valid_reg;
      8: release u_mmarray.g_pe[PE_ONE].u_pe.q_valid_reg;
      9: release u_mmarray.g_pe[PE_ONE].u_pe.qf_valid_reg;
      10: release u_mmarray.g_pe[PE_ONE].u_pe.u_ctl.emit_words_reg[4];
      11: release u_mmarray.g_pe[PE_ONE].u_pe.u_ctl.words_reg[4];
      default: ;
    endcase
  endtask

  // An MM with one PE-local fault; the first alarm must be PE_REG naming the PE that holds the
  // fault (-1 for the one that was hit), and the word when expect_word is not negative
  task automatic run_local_fault(int id, string name, int expect_pe, int expect_word);
    mm_case t;
    longint issue_cycle;
    int waited = 0;
    int pe;
    t = new(
        {
          "local fault: ", name
        },
        `LKB_OP_MM,
        lim(
            2 * NUM_PE
        ) + 1,
        lim(
            2 * NUM_PE
        ) + 1,
        lim(
            2 * NUM_PE
        )
    );
    first_alarm_seen = 1'b0;
    local_done = 1'b0;
    local_hit_pe = -1;
    issue_case(t, issue_cycle);
    local_fault = id;
    apply_local_fault(id);
    while (!first_alarm_seen && waited < WATCHDOG) begin
      @(negedge clk);
      waited++;
    end
    pe = expect_pe >= 0 ? expect_pe : local_hit_pe;
    check(first_alarm_seen, {t.name, ": alarm raised"});
    if (first_alarm_seen) begin
      check(
          int'(first_alarm[`LKB_AL_SRC]) == `LKB_ASRC_PE_REG && int'(first_alarm[`LKB_AL_PE]) == pe,
          $sformatf(
          "%s: alarm source %0d PE %0d, expected %0d PE %0d",
          t.name,
          first_alarm[`LKB_AL_SRC],
          first_alarm[`LKB_AL_PE],
          `LKB_ASRC_PE_REG,
          pe
          ));
      if (expect_word >= 0)
        check(int'(first_alarm[`LKB_AL_WORD]) == expect_word, $sformatf(
              "%s: alarm word %0d, expected %0d", t.name, first_alarm[`LKB_AL_WORD], expect_word));
    end
    local_fault = 0;
    remove_local_fault(id);
    flush_to_idle(t.name);
  endtask

  // A length outside the contract must raise ARR_CTL and emit no result word
  task automatic run_bad_length(string name, int opc, int len_a, int len_b, int len_n);
    mm_case t;
    longint issue_cycle;
    int waited = 0;
    int to_idle = 0;
    int words = 0;
    t = new({"length: ", name}, opc, 2, 2, 1);
    t.desc_len_a = len_a;
    t.desc_len_b = len_b;
    t.desc_len_n = len_n;
    first_alarm_seen = 1'b0;
    issue_case(t, issue_cycle);
    while (!first_alarm_seen && waited < 200) begin
      @(negedge clk);
      if (res_valid) words++;
      waited++;
    end
    check(first_alarm_seen && int'(first_alarm[`LKB_AL_SRC]) == `LKB_ASRC_ARR_CTL, {
          t.name, ": ARR_CTL raised"});
    check(words == 0, $sformatf("%s: %0d result words before the alarm", t.name, words));
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    while (!idle && to_idle < 100) begin
      @(negedge clk);
      if (res_valid) words++;
      to_idle++;
    end
    check(to_idle < 40, $sformatf("%s: idle %0d cycles after flush", t.name, to_idle));
    check(words == 0, $sformatf("%s: %0d result words in all", t.name, words));
  endtask

  initial begin
    mm_case t;
    int sizes[$];
    void'($urandom(32'h4d4d_0001));
    op_issue     = 1'b0;
    op_desc      = '0;
    flush        = 1'b0;
    retired_mask = '0;
    ctx_res_b    = '0;
    ctx_res_nt   = '0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    first_issue_cycle = cycle;

    // MM over several modulus sizes, ordinary operands (len_a = len_b = s + 1)
    sizes = '{1, 2, 3, 5, 8};
    if (MAX_WORDS > 8) sizes.push_back(MAX_WORDS);
    if (MAX_WORDS >= 64) sizes.push_back(32);
    if (MAX_WORDS >= 64) sizes.push_back(64);
    foreach (sizes[i]) begin
      int s;
      s = sizes[i];
      if (s <= MAX_WORDS) begin
        t = new($sformatf("MM s=%0d", s), `LKB_OP_MM, s + 1, s + 1, s);
        run_case(t);
      end
    end

    // Long A and short A reductions
    t = new($sformatf("MM s=%0d len_a=1", lim(3)), `LKB_OP_MM, 1, lim(3) + 1, lim(3));
    run_case(t);
    t = new(
        $sformatf(
            "MM s=%0d len_a=%0d", lim(4), lim_a(12)
        ),
        `LKB_OP_MM,
        lim_a(
            12
        ),
        lim(
            4
        ) + 1,
        lim(
            4
        )
    );
    run_case(t);

    // Plain products
    t = new("PROD 1x1", `LKB_OP_PROD, 1, 1, 1);
    run_case(t);
    t = new($sformatf("PROD 2x%0d", lim(5)), `LKB_OP_PROD, 2, lim(5), lim(5));
    run_case(t);
    t = new($sformatf("PROD %0dx%0d", lim_a(7), lim(3)), `LKB_OP_PROD, lim_a(7), lim(3), lim(3));
    run_case(t);
    t = new("PRODNT 2xs", `LKB_OP_PRODNT, 2, MAX_WORDS, MAX_WORDS);
    run_case(t);

    // One PE retired
    if (NUM_PE > 1) begin
      retired_mask = '0;
      retired_mask[1] = 1'b1;
      t = new($sformatf("MM s=%0d PE 1 retired", lim(5)), `LKB_OP_MM, lim(5) + 1, lim(5) + 1,
              lim(5));
      run_case(t);
      t = new($sformatf("PROD 3x%0d PE 1 retired", lim(4)), `LKB_OP_PROD, 3, lim(4), lim(4));
      run_case(t);
      retired_mask = '0;
    end

    check(alarms == 0, $sformatf("%0d alarms on fault-free runs", alarms));

    // Lengths outside the contract
    fault_phase = 1'b1;
    run_bad_length("MM len_a = 0", `LKB_OP_MM, 0, lim(2) + 1, lim(2));
    run_bad_length("MM len_a = MAX_WORDS + 3", `LKB_OP_MM, MAX_WORDS + 3, lim(2) + 1, lim(2));
    run_bad_length("MM len_a = 254", `LKB_OP_MM, 254, lim(2) + 1, lim(2));
    run_bad_length("MM len_n = 0", `LKB_OP_MM, 2, 1, 0);
    run_bad_length("MM len_n = MAX_WORDS + 1", `LKB_OP_MM, 2, 2, MAX_WORDS + 1);
    run_bad_length("MM len_b = 0", `LKB_OP_MM, 2, 0, lim(2));
    run_bad_length("MM len_b = MAX_WORDS + 2", `LKB_OP_MM, 2, MAX_WORDS + 2, lim(2));
    run_bad_length("PROD len_b = 0", `LKB_OP_PROD, 2, 0, lim(2));
    run_bad_length("PROD len_b = MAX_WORDS + 2", `LKB_OP_PROD, 2, MAX_WORDS + 2, lim(2));
    fault_phase = 1'b0;

    // Fault probes: each forced fault must raise its own source, then flush and a clean run
    fault_phase = 1'b1;
    run_fault(0, "partial-product bit", `LKB_ASRC_PE_CSA, PE_ONE);
    run_fault(1, "link register bit", `LKB_ASRC_PE_REG, PE_TWO);
    run_fault(2, "quotient adder bit", `LKB_ASRC_PE_QADD, 0);
    run_fault(3, "B residue of the context", `LKB_ASRC_PE_PASS, 0);
    run_fault(4, "feed register bit", `LKB_ASRC_FEED, 0);
    run_fault(5, "fix bus bit", `LKB_ASRC_FIXBUS, 0);
    run_fault(6, "ring buffer output bit", `LKB_ASRC_RING, 0);
    run_fault(7, "duplicated iteration counter", `LKB_ASRC_ARR_CTL, 0);
    run_fault(8, "accumulate tree output bit", `LKB_ASRC_PE_REG, PE_LAST);
    run_fault(9, "accumulate layer 0 sum bit", `LKB_ASRC_PE_CSA, PE_LAST);
    pe_err_ctl_seen = '0;
    run_fault(10, "pass counter copy bit", `LKB_ASRC_ARR_CTL, 0);
    check(pe_err_ctl_seen[PE_ONE], "pass counter copy bit: err_ctl of the PE");
    pe_err_ctl_seen = '0;
    run_fault(11, "fix step counter copy bit", `LKB_ASRC_ARR_CTL, 0);
    check(pe_err_ctl_seen[fix_pe], "fix step counter copy bit: err_ctl of the fix PE");
    // Parity bits of a retired slot's bypass: a ring or feed alarm that names no PE
    if (NUM_PE > 1) begin
      retired_mask = '0;
      retired_mask[PE_ONE] = 1'b1;
      run_fault(12, "bypass link parity bit", `LKB_ASRC_RING, 0);
      run_fault(13, "bypass operand parity bit", `LKB_ASRC_FEED, 0);
      retired_mask = '0;
    end
    run_fix_bus_stuck(1'b0);
    run_fix_bus_stuck(1'b1);
    run_fix_mul_fault();
    run_fault(14, "ring head select copy", `LKB_ASRC_ARR_CTL, 0);
    run_fault(15, "ring head control copy", `LKB_ASRC_ARR_CTL, 0);
    run_local_fault(1, "fix-pass quotient bit", -1, -1);
    run_local_fault(2, "link word 0 bit into a PE", PE_TWO, 0);
    // PE 0, because a missing word from the last PE is seen by the ring buffer's count a cycle
    // before the flag check reports
    run_local_fault(3, "link valid stuck at 0", 0, -1);
    run_local_fault(4, "link first stuck at 1", PE_ONE, -1);
    run_local_fault(5, "first operand valid stuck at 1", PE_ONE, -1);
    run_local_fault(6, "second operand valid stuck at 1", PE_ONE, -1);
    run_local_fault(7, "result valid stuck at 1", PE_ONE, -1);
    run_local_fault(8, "quotient valid stuck at 1", PE_ONE, -1);
    run_local_fault(9, "fix-pass quotient valid stuck at 1", PE_ONE, -1);
    run_local_fault(10, "emit word count bit 4 stuck at 1", PE_ONE, -1);
    run_local_fault(11, "pass word count bit 4 stuck at 1", PE_ONE, -1);
    fault_phase = 1'b0;
    t = new("MM after the probes", `LKB_OP_MM, lim(8) + 1, lim(8) + 1, lim(8));
    run_case(t);
    check(conflicts == 0, $sformatf("%0d cycles with two requests to one bank", conflicts));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "mmarray smoke failed");
    $finish;
  end

  // Cycle watchdog for the whole test
  initial begin
    repeat (400000) @(posedge clk);
    $display("FAIL: watchdog");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
