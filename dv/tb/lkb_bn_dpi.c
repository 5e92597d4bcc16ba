// Big-number arithmetic of the reference model, on OpenSSL BN

#include <ctype.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include <openssl/bn.h>

// Verilator builds this file as C++
#ifdef __cplusplus
extern "C" {
#endif

#define RESULT_CHARS 4096
#define RESULT_SLOTS 8

static BN_CTX *context;
static char results[RESULT_SLOTS][RESULT_CHARS];
static int next_result;

static BN_CTX *get_context(void) {
  if (!context) context = BN_CTX_new();
  return context;
}

static void fail(const char *what) {
  fprintf(stderr, "lkb_bn_dpi: %s\n", what);
  exit(2);
}

// Hex in, BN out; an empty string reads as zero
static BIGNUM *from_hex(const char *text) {
  BIGNUM *value = NULL;
  if (!text || !*text) {
    value = BN_new();
    BN_zero(value);
    return value;
  }
  if (!BN_hex2bn(&value, text)) fail("bad hex operand");
  return value;
}

// BN out as lower-case hex; results rotate through a few static buffers
// because Verilator copies a returned string at once
static const char *to_hex(const BIGNUM *value) {
  char *text = BN_bn2hex(value);
  char *slot = results[next_result];
  next_result = (next_result + 1) % RESULT_SLOTS;
  if (!text || strlen(text) >= RESULT_CHARS) fail("result too long");
  if (BN_is_negative(value)) fail("negative result");
  const char *digits = text;
  while (digits[0] == '0' && digits[1]) digits++;
  size_t i;
  for (i = 0; digits[i]; i++) slot[i] = (char)tolower((unsigned char)digits[i]);
  slot[i] = 0;
  OPENSSL_free(text);
  return slot;
}

// A * B * 2^(-32(words+3)) mod N
const char *lkb_bn_montmul(const char *a_hex, const char *b_hex,
                           const char *n_hex, int words) {
  BN_CTX *ctx = get_context();
  BIGNUM *a = from_hex(a_hex), *b = from_hex(b_hex), *n = from_hex(n_hex);
  BIGNUM *r = BN_new(), *r_inv = BN_new(), *t = BN_new();
  BN_zero(r);
  BN_set_bit(r, 32 * (words + 3));
  if (!BN_mod_inverse(r_inv, r, n, ctx)) fail("R not invertible");
  BN_mod_mul(t, a, b, n, ctx);
  BN_mod_mul(t, t, r_inv, n, ctx);
  const char *out = to_hex(t);
  BN_free(a); BN_free(b); BN_free(n); BN_free(r); BN_free(r_inv); BN_free(t);
  return out;
}

// base^E mod N
const char *lkb_bn_modexp(const char *base_hex, const char *e_hex,
                          const char *n_hex) {
  BN_CTX *ctx = get_context();
  BIGNUM *base = from_hex(base_hex), *e = from_hex(e_hex), *n = from_hex(n_hex);
  BIGNUM *t = BN_new();
  if (!BN_mod_exp(t, base, e, n, ctx)) fail("modexp");
  const char *out = to_hex(t);
  BN_free(base); BN_free(e); BN_free(n); BN_free(t);
  return out;
}

// CRT signature with Garner recombination, S = m_q + q * (qinv * (m_p - m_q) mod p)
const char *lkb_bn_crt(const char *m_hex, const char *p_hex, const char *q_hex,
                       const char *dp_hex, const char *dq_hex,
                       const char *qinv_hex) {
  BN_CTX *ctx = get_context();
  BIGNUM *m = from_hex(m_hex), *p = from_hex(p_hex), *q = from_hex(q_hex);
  BIGNUM *dp = from_hex(dp_hex), *dq = from_hex(dq_hex), *qinv = from_hex(qinv_hex);
  BIGNUM *m_p = BN_new(), *m_q = BN_new(), *h = BN_new(), *s = BN_new();
  BN_mod_exp(m_p, m, dp, p, ctx);
  BN_mod_exp(m_q, m, dq, q, ctx);
  BN_mod_sub(h, m_p, m_q, p, ctx);
  BN_mod_mul(h, h, qinv, p, ctx);
  BN_mul(s, q, h, ctx);
  BN_add(s, s, m_q);
  const char *out = to_hex(s);
  BN_free(m); BN_free(p); BN_free(q); BN_free(dp); BN_free(dq); BN_free(qinv);
  BN_free(m_p); BN_free(m_q); BN_free(h); BN_free(s);
  return out;
}

const char *lkb_bn_mod(const char *a_hex, const char *n_hex) {
  BN_CTX *ctx = get_context();
  BIGNUM *a = from_hex(a_hex), *n = from_hex(n_hex), *t = BN_new();
  BN_nnmod(t, a, n, ctx);
  const char *out = to_hex(t);
  BN_free(a); BN_free(n); BN_free(t);
  return out;
}

const char *lkb_bn_add(const char *a_hex, const char *b_hex) {
  BIGNUM *a = from_hex(a_hex), *b = from_hex(b_hex), *t = BN_new();
  BN_add(t, a, b);
  const char *out = to_hex(t);
  BN_free(a); BN_free(b); BN_free(t);
  return out;
}

// A - B, only for A >= B
const char *lkb_bn_sub(const char *a_hex, const char *b_hex) {
  BIGNUM *a = from_hex(a_hex), *b = from_hex(b_hex), *t = BN_new();
  BN_sub(t, a, b);
  const char *out = to_hex(t);
  BN_free(a); BN_free(b); BN_free(t);
  return out;
}

const char *lkb_bn_mul(const char *a_hex, const char *b_hex) {
  BN_CTX *ctx = get_context();
  BIGNUM *a = from_hex(a_hex), *b = from_hex(b_hex), *t = BN_new();
  BN_mul(t, a, b, ctx);
  const char *out = to_hex(t);
  BN_free(a); BN_free(b); BN_free(t);
  return out;
}

int lkb_bn_cmp(const char *a_hex, const char *b_hex) {
  BIGNUM *a = from_hex(a_hex), *b = from_hex(b_hex);
  int order = BN_cmp(a, b);
  BN_free(a); BN_free(b);
  return order;
}

int lkb_bn_bits(const char *a_hex) {
  BIGNUM *a = from_hex(a_hex);
  int bits = BN_num_bits(a);
  BN_free(a);
  return bits;
}

// 32-bit word number index, least significant first
uint32_t lkb_bn_word(const char *a_hex, int index) {
  BIGNUM *a = from_hex(a_hex);
  uint32_t word = 0;
  for (int bit = 0; bit < 32; bit++)
    if (BN_is_bit_set(a, 32 * index + bit)) word |= (uint32_t)1 << bit;
  BN_free(a);
  return word;
}

// Leave the simulator with an exit code once the summary line is out
void lkb_tb_exit(int code) {
  fflush(stdout);
  fflush(stderr);
  exit(code);
}

#ifdef __cplusplus
}
#endif
