#!/usr/bin/env python3
"""Writes seq_cases.svh: job inputs and expected results for the lkb_seq unit test.

Expected values come from Python integer arithmetic (pow) only, never from the
design. Run from any directory; the output goes next to this script.
"""

import math
import os
import random

SEED = 20261
BIG_W = 2304

JOB_MONTMUL = 1
JOB_MODEXP = 2
JOB_RSA_CRT = 3


def words(nbits):
    return (nbits + 31) // 32


def is_prime(n, rng):
    if n < 2:
        return False
    for p in (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37):
        if n % p == 0:
            return n == p
    d, r = n - 1, 0
    while d % 2 == 0:
        d //= 2
        r += 1
    for _ in range(32):
        a = rng.randrange(2, n - 1)
        x = pow(a, d, n)
        if x in (1, n - 1):
            continue
        for _ in range(r - 1):
            x = pow(x, 2, n)
            if x == n - 1:
                break
        else:
            return False
    return True


def prime(bits, rng, avoid=None, top2=False):
    while True:
        cand = rng.getrandbits(bits) | (1 << (bits - 1)) | 1
        if top2:
            cand |= 1 << (bits - 2)
        if cand != avoid and is_prime(cand, rng):
            return cand


def odd_modulus(bits, rng):
    if bits == 2:
        return 3
    return rng.getrandbits(bits) | (1 << (bits - 1)) | 1


def montmul_case(nbits, rng, name):
    n = odd_modulus(nbits, rng)
    s = words(nbits)
    a = rng.getrandbits(32 * s)
    b = rng.randrange(2 * n) if 2 * n < (1 << (32 * s)) else rng.randrange(1 << (32 * s))
    r_inv = pow(1 << (32 * (s + 3)), -1, n)
    return dict(name=name, op=JOB_MONTMUL, nbits=nbits, n=n, a=a, b=b,
                expect=(a * b * r_inv) % n)


def modexp_case(nbits, ebits, rng, name, base=None, junk_above=False):
    n = odd_modulus(nbits, rng)
    s = words(nbits)
    e = rng.getrandbits(ebits) | (1 << (ebits - 1))
    e_mem = e
    if junk_above and ebits % 32:
        # bits above ebits in the top exponent word must be ignored
        e_mem = e | (((1 << (32 * words(ebits))) - 1) ^ ((1 << ebits) - 1))
    if base is None:
        base = rng.getrandbits(32 * s)
    elif base == "n-1":
        base = n - 1
    return dict(name=name, op=JOB_MODEXP, nbits=nbits, ebits=ebits, n=n, e=e_mem, a=base,
                expect=pow(base, e, n))


def crt_case(pbits, rng, name, order=None, msg=None, blind=64, fixed_len=False):
    while True:
        p = prime(pbits, rng, top2=fixed_len)
        q = prime(pbits, rng, avoid=p, top2=fixed_len)
        if order == "p<q" and p > q:
            p, q = q, p
        if order == "p>q" and p < q:
            p, q = q, p
        lam = (p - 1) * (q - 1) // math.gcd(p - 1, q - 1)
        for e in (65537, 257, 17, 5, 3, 7, 11, 13):
            if math.gcd(e, lam) == 1 and e < lam:
                break
        else:
            continue
        if math.gcd(e, lam) == 1:
            break
    n = p * q
    nbits = n.bit_length()
    d = pow(e, -1, lam)
    dp = d % (p - 1) + rng.getrandbits(blind) * (p - 1) if blind else d % (p - 1)
    dq = d % (q - 1) + rng.getrandbits(blind) * (q - 1) if blind else d % (q - 1)
    dbits = max(dp.bit_length(), dq.bit_length(), 1)
    if fixed_len:
        # the descriptor may state more bits than dp and dq have; the top windows are then zero
        dbits = pbits + blind
    qinv = pow(q, -1, p)
    if msg is None:
        m = rng.getrandbits(nbits)
    elif msg == "above":
        m = n + rng.randrange((1 << nbits) - n) if (1 << nbits) > n else n - 1
    else:
        m = msg
    s_expect = pow(m, d, n)
    assert pow(s_expect, e, n) == m % n
    assert pow(m, dp, p) == s_expect % p and pow(m, dq, q) == s_expect % q
    return dict(name=name, op=JOB_RSA_CRT, nbits=nbits, pbits=pbits, ebits=e.bit_length(),
                dbits=dbits, n=n, e=e, p=p, q=q, dp=dp, dq=dq, qinv=qinv, a=m,
                expect=s_expect)


def build(rng):
    cases = [
        montmul_case(2, rng, "montmul_2b"),
        montmul_case(32, rng, "montmul_1w"),
        montmul_case(45, rng, "montmul_45b"),
        montmul_case(100, rng, "montmul_4w"),
        montmul_case(256, rng, "montmul_8w"),
        modexp_case(17, 1, rng, "modexp_e1"),
        modexp_case(32, 40, rng, "modexp_1w"),
        modexp_case(61, 128, rng, "modexp_2w_e128", junk_above=False),
        modexp_case(96, 3 * 32 + 64, rng, "modexp_3w_emax"),
        modexp_case(200, 77, rng, "modexp_base0", base=0, junk_above=True),
        modexp_case(64, 50, rng, "modexp_base1", base=1),
        modexp_case(130, 33, rng, "modexp_base_nm1", base="n-1"),
        modexp_case(256, 70, rng, "modexp_8w"),
        modexp_case(90, 45, rng, "modexp_top_window_1b", junk_above=True),
        modexp_case(90, 46, rng, "modexp_top_window_2b", junk_above=True),
        modexp_case(90, 47, rng, "modexp_top_window_3b", junk_above=True),
        crt_case(3, rng, "crt_3b", blind=0),
        crt_case(16, rng, "crt_1w_p_lt_q", order="p<q"),
        crt_case(17, rng, "crt_17b_p_gt_q", order="p>q"),
        crt_case(32, rng, "crt_1w_msg_above_n", msg="above"),
        crt_case(40, rng, "crt_2w_msg0", msg=0),
        crt_case(64, rng, "crt_2w_msg1", msg=1),
        crt_case(100, rng, "crt_4w"),
        crt_case(128, rng, "crt_4w_full", order="p>q"),
        # pairs with equal lengths and different values, for the schedule check
        modexp_case(80, 90, rng, "same_len_modexp_a"),
        modexp_case(80, 90, rng, "same_len_modexp_b"),
        crt_case(48, rng, "same_len_crt_a", fixed_len=True),
        crt_case(48, rng, "same_len_crt_b", fixed_len=True),
        # RSA-1024 with dp and dq blinded by 64 bits: s = 32, s_p = 16
        crt_case(512, rng, "crt_32w_blind"),
    ]
    return cases


def hexval(value):
    return "%d'h%x" % (BIG_W, value)


def main():
    rng = random.Random(SEED)
    cases = build(rng)
    out = os.path.join(os.path.dirname(os.path.abspath(__file__)), "seq_cases.svh")
    with open(out, "w") as fh:
        fh.write("// Generated by gen_cases.py (seed %d); do not edit by hand\n\n" % SEED)
        fh.write("task automatic load_cases(ref SeqCase list[$]);\n")
        fh.write("  SeqCase c;\n")
        for case in cases:
            fh.write("  c = new(\"%s\");\n" % case["name"])
            fh.write("  c.op = %d;\n" % case["op"])
            for key in ("nbits", "pbits", "ebits", "dbits"):
                if key in case:
                    fh.write("  c.%s = %d;\n" % (key, case[key]))
            if case["op"] == JOB_RSA_CRT:
                fh.write("  c.qbits = %d;\n" % case["pbits"])
            for key in ("n", "e", "p", "q", "dp", "dq", "qinv", "a", "b", "expect"):
                if key in case:
                    field = "want" if key == "expect" else key
                    fh.write("  c.%s = %s;\n" % (field, hexval(case[key])))
            fh.write("  list.push_back(c);\n")
        fh.write("endtask\n")
    print("wrote %d cases to %s" % (len(cases), out))


if __name__ == "__main__":
    main()
