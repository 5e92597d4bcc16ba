// Result counting and big-number helpers

class lkb_report;
  static int passed;
  static int failed;
  static string target_name = "test-top";

  static function void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  // Called from a final block, so that the line comes after the simulator's own
  static function void summary();
    if (passed == 0) failed++;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) lkb_tb_exit(1);
  endfunction
endclass

function automatic int words_of(int bits);
  return (bits + 31) / 32;
endfunction

// Random value below 2^bits; exact also sets bit bits-1
function automatic string rand_bits(int bits, bit exact = 0);
  string text = "";
  int count = words_of(bits);
  if (bits <= 0) return "0";
  for (int i = count - 1; i >= 0; i--) begin
    bit [31:0] word = $urandom;
    if (i == count - 1) begin
      int top = bits - 32 * (count - 1);
      if (top < 32) word &= (32'h1 << top) - 1;
      if (exact) word |= 32'h1 << (top - 1);
    end
    text = {text, $sformatf("%08x", word)};
  end
  return lkb_bn_add(text, "0");
endfunction

function automatic string rand_below(string limit);
  return lkb_bn_mod(rand_bits(lkb_bn_bits(limit) + 32), limit);
endfunction

// Odd modulus of exactly bits bits
function automatic string rand_modulus(int bits);
  string value = rand_bits(bits, 1);
  if (lkb_bn_word(value, 0) % 2 == 0) value = lkb_bn_add(value, "1");
  return value;
endfunction

function automatic word_q_t to_words(string value, int count);
  word_q_t words;
  for (int i = 0; i < count; i++) words.push_back(lkb_bn_word(value, i));
  return words;
endfunction

function automatic string from_words(word_q_t words);
  string text = "0";
  for (int i = words.size() - 1; i >= 0; i--) text = {text, $sformatf("%08x", words[i])};
  return lkb_bn_add(text, "0");
endfunction

// Low words of a value, as the engine sees a field of that many words
function automatic string low_words(string value, int count);
  return from_words(to_words(value, count));
endfunction

function automatic string short_hex(string value);
  if (value.len() <= 40) return value;
  return {value.substr(0, 15), "..", value.substr(value.len() - 16, value.len() - 1)};
endfunction

function automatic string all_ones(int bits);
  word_q_t words;
  for (int i = 0; i < words_of(bits); i++) begin
    int top = bits - 32 * i;
    words.push_back(top >= 32 ? 32'hFFFF_FFFF : (32'h1 << top) - 1);
  end
  return from_words(words);
endfunction
