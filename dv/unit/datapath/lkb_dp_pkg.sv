// Datapath testbench classes and reference model

`include "lkb_defs.vh"

package lkb_dp_pkg;

  // Wide enough for A·B with a 255-word A and a 129-word B, and for D·2^(32m)
  localparam int BIG_W = 12800;
  typedef bit [BIG_W-1:0] big_t;

  // Bank codes as ints for class code
  localparam int BANK_W0 = 0;
  localparam int BANK_W1 = 1;
  localparam int BANK_W2 = 2;
  localparam int BANK_W3 = 3;
  localparam int BANK_TB = 4;
  localparam int BANK_MD = 5;
  localparam int BANK_HB = 6;

  function automatic big_t word_mask(int words);
    big_t one = 1;
    if (words * 32 >= BIG_W) return ~big_t'(0);
    return (one << (32 * words)) - 1;
  endfunction

  function automatic bit [31:0] word_of(big_t x, int i);
    if (i < 0 || 32 * i >= BIG_W) return 0;
    return x[32*i+:32];
  endfunction

  typedef bit [31:0] words_t[];

  function automatic words_t to_words(big_t x, int words);
    words_t w = new[words];
    foreach (w[i]) w[i] = (32 * i < BIG_W) ? x[32*i+:32] : 0;
    return w;
  endfunction

  function automatic int bit_length(big_t x);
    for (int i = BIG_W - 1; i >= 0; i--) if (x[i]) return i + 1;
    return 0;
  endfunction

  function automatic big_t from_words(words_t w);
    big_t x = 0;
    foreach (w[i]) if (32 * i < BIG_W) x[32*i+:32] = w[i];
    return x;
  endfunction

  function automatic string hex_words(big_t x, int words);
    string s = "";
    for (int i = words - 1; i >= 0; i--)
    s = {s, $sformatf("%08h", word_of(x, i)), (i > 0) ? "_" : ""};
    return s;
  endfunction

  // Deterministic generator (xorshift64*), so every seed replays exactly
  class lkb_rng;
    bit [63:0] state;

    function new(bit [63:0] seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 64'h1;
    endfunction

    function bit [31:0] word();
      bit [127:0] product;
      state   = state ^ (state >> 12);
      state   = state ^ (state << 25);
      state   = state ^ (state >> 27);
      product = state * 64'h2545_F491_4F6C_DD1D;
      return product[63:32];
    endfunction

    function int unsigned below(int unsigned limit);
      return word() % limit;
    endfunction

    function big_t big(int words);
      big_t x = 0;
      for (int i = 0; i < words; i++) x[32*i+:32] = word();
      return x;
    endfunction

    // Rejection sampling below a limit
    function big_t big_below(big_t limit, int words);
      int   bits = bit_length(limit);
      big_t x;
      do x = big(words) & ((big_t'(1) << bits) - 1); while (x >= limit);
      return x;
    endfunction

    // Odd modulus of exactly s words, top word nonzero
    function big_t modulus(int s);
      big_t n = big(s);
      n[0] = 1'b1;
      if (word_of(n, s - 1) == 0) n[32*(s-1)+:32] = 32'h1 | word();
      if (s == 1 && n < 3) n = 3;
      return n;
    endfunction
  endclass

  // Montgomery multiplication result with its quotient stream
  class lkb_mm_result;
    big_t d;
    bit [31:0] q[$];
    bit [63:0] qf;
  endclass

  // Reference model: quotient-pipelined Montgomery, products and vector operations
  class lkb_dp_ref;

    static function bit [63:0] nprime(big_t n);
      bit [63:0] n64 = n[63:0];
      bit [63:0] x = n64;
      for (int i = 0; i < 6; i++) x = x * (64'd2 - n64 * x);
      return -x;
    endfunction

    static function big_t ntilde(big_t n);
      big_t np = 0;
      np[63:0] = nprime(n);
      return (np * n + 1) >> 64;
    endfunction

    static function lkb_mm_result mm(big_t a, int len_a, big_t b, big_t n);
      lkb_mm_result r = new;
      int s = bit_length(n) / 32 + 1;
      int len_b = bit_length(b) / 32 + 1;
      int width = (s > len_b ? s : len_b) + 4;
      int m = len_a + 2;
      words_t nt = to_words(ntilde(n), s);
      words_t bw = to_words(b, len_b);
      words_t nw = to_words(n, s);
      words_t t = new[width];
      bit [63:0] np = nprime(n);
      bit [63:0] qf;
      bit [65:0] acc;
      bit [31:0] q;
      bit [31:0] ai;
      foreach (t[j]) t[j] = 0;

      // T(i+1) = floor(T(i) / 2^32) + 2^32 (q(i) Ñ + a(i) B)
      for (int i = 0; i < m; i++) begin
        q  = t[0];
        ai = (i < len_a) ? word_of(a, i) : 32'd0;
        r.q.push_back(q);
        for (int j = 0; j + 1 < width; j++) t[j] = t[j+1];
        t[width-1] = 0;
        acc = 0;
        for (int j = 0; j < width; j++) begin
          acc = acc + 66'(t[j]);
          if (j >= 1 && j - 1 < s) acc = acc + 66'(q) * 66'(nt[j-1]);
          if (j >= 1 && j - 1 < len_b) acc = acc + 66'(ai) * 66'(bw[j-1]);
          t[j] = acc[31:0];
          acc  = acc >> 32;
        end
      end

      // Fix step with the two-word quotient
      qf   = {t[1], t[0]} * np;
      r.qf = qf;
      for (int half = 0; half < 2; half++) begin
        acc = 0;
        for (int j = half; j < width; j++) begin
          acc = acc + 66'(t[j]);
          if (j - half < s) acc = acc + 66'(half ? qf[63:32] : qf[31:0]) * 66'(nw[j-half]);
          t[j] = acc[31:0];
          acc  = acc >> 32;
        end
      end
      r.d = from_words(t) >> 64;
      return r;
    endfunction

    // A·B·2^(-32m) mod N by textbook word-serial Montgomery reduction of the
    // full product (quotient from N' mod 2^32, no pipelining, no Ñ)
    static function big_t redc(big_t a, big_t b, int m, big_t n);
      int s = bit_length(n) / 32 + 1;
      big_t ab = a * b;
      int width = bit_length(ab) / 32 + m + s + 2;
      words_t x = to_words(ab, width);
      words_t nw = to_words(n, s);
      bit [63:0] np = nprime(n);
      bit [31:0] n0 = np[31:0];
      bit [31:0] u;
      bit [63:0] acc;
      big_t result;
      for (int i = 0; i < m; i++) begin
        u   = x[i] * n0;
        acc = 0;
        for (int j = i; j < width; j++) begin
          acc = acc + 64'(x[j]);
          if (j - i < s) acc = acc + 64'(u) * 64'(nw[j-i]);
          x[j] = acc[31:0];
          acc  = acc >> 32;
        end
      end
      result = from_words(x) >> (32 * m);
      while (result >= n) result = result - n;
      return result;
    endfunction

    // Range and congruence of an MM result
    static function bit mm_consistent(big_t a, int len_a, big_t b, big_t n, big_t d);
      if (d >= (n << 1)) return 0;
      return (d >= n ? d - n : d) == redc(a, b, len_a + 2, n);
    endfunction

    static function big_t prod(big_t a, big_t b);
      return a * b;
    endfunction

    static function big_t prodnt(big_t a, big_t b);
      return (a * b + 1) >> 64;
    endfunction

    static function big_t to_signed_neg(big_t magnitude, int words);
      return (~magnitude + 1) & word_mask(words);
    endfunction

    // Vector operation on values already zero-extended to their lengths
    static function void vector(input bit [3:0] opc, input big_t a, input big_t b, input big_t n,
                                input int len_n, input int len_d, input int pow_k, output big_t d,
                                output bit neg, output bit lt, output bit eq);
      big_t full = word_mask(len_d);
      big_t sign_bit = 0;
      big_t one = 1;
      big_t sum;
      bit   a_neg;
      neg = 0;
      lt  = 0;
      eq  = 0;
      d   = 0;
      case (opc)
        `LKB_OP_ADD: begin
          sum = a + b;
          d   = sum & full;
          neg = (sum >> (32 * len_d)) != 0;
        end
        `LKB_OP_SUB: begin
          d   = (a - b) & full;
          neg = a < b;
        end
        `LKB_OP_CMP: begin
          lt = a < b;
          eq = a == b;
        end
        `LKB_OP_DBL: begin
          sign_bit = one << (32 * len_d - 1);
          a_neg = (a & sign_bit) != 0;
          if (a_neg) d = ((a << 1) + n) & full;
          else d = ((a << 1) - n) & full;
        end
        `LKB_OP_NORM: begin
          sign_bit = one << (32 * (len_n + 1) - 1);
          a_neg = (a & sign_bit) != 0;
          if (a_neg) d = (a + n) & word_mask(len_n);
          else d = a & word_mask(len_n);
        end
        `LKB_OP_CANON: d = (a >= n) ? a - n : a;
        `LKB_OP_MSUB: d = (a >= b) ? a - b : a + n - b;
        `LKB_OP_COPY: d = a & full;
        `LKB_OP_CLEAR: d = 0;
        `LKB_OP_POW2: d = (one << pow_k) & full;
        `LKB_OP_NINV: d = big_t'(nprime(a));
        default: d = 0;
      endcase
    endfunction
  endclass

  // Operand reference: bank, word address and slot id
  class lkb_opnd;
    int bank;
    int addr;
    int slot;

    function new(int bank = 0, int addr = 0, int slot = 0);
      this.bank = bank;
      this.addr = addr;
      this.slot = slot;
    endfunction

    function bit [`LKB_OPND_W-1:0] pack();
      bit [`LKB_OPND_W-1:0] f = 0;
      f[`LKB_OPND_BANK] = bank[`LKB_BANK_W-1:0];
      f[`LKB_OPND_ADDR] = addr[`LKB_ADDR_W-1:0];
      f[`LKB_OPND_SLOT] = slot[`LKB_SLOT_W-1:0];
      return f;
    endfunction
  endclass

  // One datapath operation as lkb_seq would issue it
  class lkb_dp_op;
    bit [3:0] opc;
    bit chain;
    int ctx;
    int len_a;
    int len_b;
    int len_n;
    int len_d;
    lkb_opnd src_a = new;
    lkb_opnd src_b = new;
    lkb_opnd dst = new;
    string name;

    function bit [`LKB_OP_W-1:0] pack();
      bit [`LKB_OP_W-1:0] w = 0;
      w[`LKB_OP_CODE]  = opc;
      w[`LKB_OP_CHAIN] = chain;
      w[`LKB_OP_CTX]   = ctx[`LKB_CTX_W-1:0];
      w[`LKB_OP_LEN_A] = len_a[`LKB_LEN_W-1:0];
      w[`LKB_OP_LEN_B] = len_b[`LKB_LEN_W-1:0];
      w[`LKB_OP_LEN_N] = len_n[`LKB_LEN_W-1:0];
      w[`LKB_OP_LEN_D] = len_d[`LKB_LEN_W-1:0];
      w[`LKB_OP_SRC_A] = src_a.pack();
      w[`LKB_OP_SRC_B] = src_b.pack();
      w[`LKB_OP_DST]   = dst.pack();
      return w;
    endfunction

    function bit is_array();
      return opc == `LKB_OP_MM || opc == `LKB_OP_PROD || opc == `LKB_OP_PRODNT;
    endfunction

    function string describe();
      return $sformatf(
          "%s opc=%0d chain=%0d ctx=%0d len_a=%0d len_b=%0d len_n=%0d len_d=%0d A=%0d:%0d B=%0d:%0d D=%0d:%0d",
          name,
          opc,
          chain,
          ctx,
          len_a,
          len_b,
          len_n,
          len_d,
          src_a.bank,
          src_a.addr,
          src_b.bank,
          src_b.addr,
          dst.bank,
          dst.addr
      );
    endfunction
  endclass

  // Tally and failure cases for the final line
  class lkb_dp_score;
    int passed;
    int failed;

    function void check(bit ok, string what);
      if (ok) passed++;
      else begin
        failed++;
        $display("FAIL %s", what);
      end
    endfunction

    function void check_value(string what, big_t expected, big_t seen, int words, string inputs);
      int first_bad = -1;
      for (int i = 0; i < words; i++)
      if (word_of(expected, i) != word_of(seen, i)) begin
        first_bad = i;
        break;
      end
      if (first_bad < 0) begin
        passed++;
        return;
      end
      failed++;
      $display("FAIL %s: word %0d expected %08h seen %08h", what, first_bad, word_of(
               expected, first_bad), word_of(seen, first_bad));
      $display("  inputs   %s", inputs);
      if (words <= 12) begin
        $display("  expected %s", hex_words(expected, words));
        $display("  seen     %s", hex_words(seen, words));
      end
    endfunction
  endclass

endpackage
