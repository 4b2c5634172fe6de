#!/usr/bin/env python3
# ============================================================================
# check_pass_numbers.py : predistorter model against exact rational arithmetic
# ============================================================================
"""Checks the bit-exact model of the predistorter against a second
implementation of its arithmetic in exact rationals: the pass numbers, the
correction path, the rotator, the values of one pair, the block tests with
the gain inverse, and the per-bin solve of the pass.

The model's self-test writes the cases (hds_dpd_model_test --dump CASES SEED).
Each pass number is recomputed here as the exact result of its operation cut
to 18 significant bits toward zero, which is what the operations of the
arithmetic specification amount to, and compared field by field.

Usage: check_pass_numbers.py TEST_BINARY [CASES [SEED]]"""

import math
import subprocess
import sys
from fractions import Fraction

MANT_BITS = 18
STEP_SATURATE = (1 << 26) - 1
RADIAN = (0, 205887, -23)
STEP = (0, 166886, 22)
KINDS = ("mul", "add", "sub", "div", "less", "fromint", "scale", "toint",
         "correct", "rotate", "pair", "decide", "bin")


def fail(message):
    print("FAIL " + message)
    sys.exit(1)


# ----------------------------------------------------------------------------
# Pass numbers as exact rationals
# ----------------------------------------------------------------------------
def value(number):
    sign, mant, exp = number
    magnitude = Fraction(mant) * Fraction(2) ** (exp - 17)
    return -magnitude if sign else magnitude


def truncate(exact):
    """exact cut to 18 significant bits toward zero, as (sign, mant, exp)"""
    if exact == 0:
        return (0, 0, 0)
    sign = 1 if exact < 0 else 0
    magnitude = abs(exact)
    exp = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    while Fraction(2) ** exp > magnitude:
        exp -= 1
    while Fraction(2) ** (exp + 1) <= magnitude:
        exp += 1
    mant = math.floor(magnitude / Fraction(2) ** (exp - 17))
    return (sign, mant, exp)


def f_int(whole):
    return truncate(Fraction(whole))


def f_mul(a, b):
    return truncate(value(a) * value(b))


def f_div(a, b):
    return truncate(value(a) / value(b))


def f_neg(a):
    return a if a[1] == 0 else (1 - a[0], a[1], a[2])


def f_add(a, b):
    """the smaller operand is cut to the larger one's last place first"""
    if a[1] == 0:
        return b
    if b[1] == 0:
        return a
    if b[2] > a[2]:
        a, b = b, a
    place = Fraction(2) ** (a[2] - 17)
    cut = math.floor(abs(value(b)) / place) * place
    return truncate(value(a) + (-cut if b[0] else cut))


def f_sub(a, b):
    return f_add(a, f_neg(b))


def f_scale(a, shift):
    return truncate(value(a) * Fraction(2) ** shift)


def f_less(a, b):
    return value(a) < value(b)


def f_toint(a):
    magnitude = math.floor(abs(value(a)) + Fraction(1, 2))
    magnitude = min(magnitude, STEP_SATURATE)
    return -magnitude if value(a) < 0 else magnitude


def f_positive(a):
    return value(a) > 0


def normal(number):
    sign, mant, exp = number
    if mant == 0:
        return sign == 0 and exp == 0
    return (1 << 17) <= mant < (1 << 18) and -512 <= exp <= 511


# ----------------------------------------------------------------------------
# Integer steps
# ----------------------------------------------------------------------------
def rnd(whole, shift):
    if shift == 0:
        return whole
    return math.floor(Fraction(whole, 1 << shift) + Fraction(1, 2))


def signed(whole, width):
    whole &= (1 << width) - 1
    return whole - (1 << width) if whole >> (width - 1) else whole


def saturate(whole, width):
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, whole))


ATAN = [math.floor(math.atan(2.0 ** -i) / (2 * math.pi) * 2 ** 20 + 0.5) for i in range(17)]


def cordic_round(whole, shift):
    # floor(a / 2^s) + bit s-1 of a
    if shift == 0:
        return whole
    return (whole >> shift) + ((whole >> (shift - 1)) & 1)


def rotate(phase):
    phase &= 0xFFFF
    quadrant = ((phase >> 14) + ((phase >> 13) & 1)) % 4
    z = signed(phase & 0x3FFF, 14) * 16
    start = 310914
    x, y = [(start, 0), (0, start), (-start, 0), (0, -start)][quadrant]
    for i in range(17):
        d = 1 if z >= 0 else -1
        x, y = x - d * cordic_round(y, i), y + d * cordic_round(x, i)
        z -= d * ATAN[i]
    return cordic_round(x, 6), cordic_round(y, 6)


def correct(phase1, phase2, enable, t1i, t1j, t2i, t2j):
    delta = (phase1 - phase2) % 65536
    fraction = Fraction(delta % 1024, 1024)
    out = []
    for phase, here, there in ((phase1, t1i, t1j), (phase2, t2i, t2j)):
        exact = (Fraction(here) + fraction * (there - here)) / 256
        corr = math.floor(exact + Fraction(1, 2)) if enable else 0
        out.append((phase + corr) % 65536)
    return out


def pair_values(phase1, phase2, sent1, sent2, fb_i, fb_q, a1, a2, o1, o2, h_re, h_im, shift):
    u1, u2 = rotate(phase1 - o1), rotate(phase2 - o2)
    v1, v2 = rotate(sent1), rotate(sent2)
    x = complex_int(rnd(a1 * u1[0] + a2 * u2[0], 14), rnd(a1 * u1[1] + a2 * u2[1], 14))
    p1 = complex_int(rnd(a1 * v1[0], 14), rnd(a1 * v1[1], 14))
    p2 = complex_int(rnd(a2 * v2[0], 14), rnd(a2 * v2[1], 14))
    # j times a vector
    s_c = complex_int(-(p1[1] + p2[1]), p1[0] + p2[0])
    s_d = complex_int(-(p1[1] - p2[1]), p1[0] - p2[0])
    g = complex_int(h_re * fb_i - h_im * fb_q, h_re * fb_q + h_im * fb_i)
    e = complex_int(saturate(rnd(g[0], shift) - x[0], 20), saturate(rnd(g[1], shift) - x[1], 20))
    bin_index = ((((phase1 - phase2) % 65536) + 512) // 1024) % 64
    rc = s_c[0] * e[0] + s_c[1] * e[1]
    rd = s_d[0] * e[0] + s_d[1] * e[1]
    scc = s_c[0] ** 2 + s_c[1] ** 2
    sdd = s_d[0] ** 2 + s_d[1] ** 2
    c_re = x[0] * fb_i + x[1] * fb_q
    c_im = x[0] * fb_q - x[1] * fb_i
    return [bin_index, rc, rd, scc, sdd, c_re, c_im, x[0] ** 2 + x[1] ** 2, fb_i ** 2 + fb_q ** 2]


def complex_int(real, imag):
    return (real, imag)


# ----------------------------------------------------------------------------
# Block tests and pass
# ----------------------------------------------------------------------------
def decide(c_re, c_im, energy, fb_power, qmin):
    if energy == 0 or fb_power == 0 or (c_re == 0 and c_im == 0):
        return [1, 0, 0, 0, 0]
    cr, ci, en = f_int(c_re), f_int(c_im), f_int(energy)
    power = f_add(f_mul(cr, cr), f_mul(ci, ci))
    product = f_mul(en, f_int(fb_power))
    quality = min(f_toint(f_scale(f_div(power, product), 16)), 65535)
    if f_less(power, f_mul(f_scale(f_int(qmin), -16), product)):
        return [2, quality, 0, 0, 0]
    scale = f_div(en, power)
    h_r = f_mul(scale, cr)
    h_i = f_neg(f_mul(scale, ci))
    top = max(h[2] for h in (h_r, h_i) if h[1] != 0)

    def aligned(h):
        if h[1] == 0:
            return 0
        magnitude = h[1] >> (top - h[2])
        return -magnitude if h[0] else magnitude

    return [0, quality, aligned(h_r), aligned(h_i), max(0, min(47, 17 - top))]


def solve_bin(energy, step_exp, kappa_exp, eta_exp, limit, a1, a2, rc, rd, scc, sdd, count, t1, t2):
    lam = f_scale(f_int(energy), -(kappa_exp + 6))
    cross_one = f_scale(f_mul(f_int(a1 * a1 - a2 * a2), f_int(15625)), -16)
    c2, d2 = t1 + t2, t1 - t2
    rho = f_scale(f_add(f_int(scc), f_int(sdd)), -(eta_exp + 1))
    scd = f_mul(f_int(count), cross_one)
    a11 = f_add(f_add(f_int(scc), lam), rho)
    a22 = f_add(f_add(f_int(sdd), lam), rho)
    b1 = f_add(f_int(rc), f_mul(rho, f_mul(f_int(c2), RADIAN)))
    b2 = f_add(f_int(rd), f_mul(rho, f_mul(f_int(d2), RADIAN)))
    det = f_sub(f_mul(a11, a22), f_mul(scd, scd))
    if f_positive(det):
        dc = f_div(f_sub(f_mul(a22, b1), f_mul(scd, b2)), det)
        dd = f_div(f_sub(f_mul(a11, b2), f_mul(scd, b1)), det)
    else:
        dc = dd = (0, 0, 0)
    step_c = f_toint(f_scale(f_mul(dc, STEP), -step_exp))
    step_d = f_toint(f_scale(f_mul(dd, STEP), -step_exp))
    bound = 512 * limit
    c_new, d_new = c2 - step_c, d2 - step_d
    clamped = int(abs(c_new) > bound or abs(d_new) > bound)
    c_new = max(-bound, min(bound, c_new))
    d_new = max(-bound, min(bound, d_new))
    new1, new2 = (c_new + d_new) // 2, (c_new - d_new) // 2
    if not (-(1 << 23) <= new1 < (1 << 23) and -(1 << 23) <= new2 < (1 << 23)):
        fail("entry outside 24 bits: %d %d" % (new1, new2))
    return [new1, new2, clamped]


# ----------------------------------------------------------------------------
# Checking
# ----------------------------------------------------------------------------
def triples(fields, count):
    return [tuple(fields[3 * k:3 * k + 3]) for k in range(count)]


def check_line(kind, fields):
    """returns (expected, got) lists"""
    if kind in ("mul", "add", "sub", "div"):
        a, b, got = triples(fields, 3)
        op = {"mul": f_mul, "add": f_add, "sub": f_sub, "div": f_div}[kind]
        if not normal(got):
            fail("%s gives an unnormalized result: %s" % (kind, fields))
        return [op(a, b)], [got]
    if kind == "less":
        a, b = triples(fields[:6], 2)
        return [int(f_less(a, b))], [fields[6]]
    if kind == "fromint":
        return [f_int(fields[0])], [tuple(fields[1:4])]
    if kind == "scale":
        a, got = triples(fields[1:], 2)
        return [f_scale(a, fields[0])], [got]
    if kind == "toint":
        return [f_toint(tuple(fields[0:3]))], [fields[3]]
    if kind == "correct":
        return correct(*fields[0:7]), fields[7:9]
    if kind == "rotate":
        return list(rotate(fields[0])), fields[1:3]
    if kind == "pair":
        return pair_values(*fields[0:13]), fields[13:22]
    if kind == "decide":
        return decide(*fields[0:5]), fields[5:10]
    if kind == "bin":
        return solve_bin(*fields[0:14]), fields[14:17]
    fail("unknown line kind %s" % kind)
    return None


def main():
    if len(sys.argv) < 2 or len(sys.argv) > 4:
        fail("usage: check_pass_numbers.py TEST_BINARY [CASES [SEED]]")
    cases = sys.argv[2] if len(sys.argv) > 2 else "4000"
    seed = sys.argv[3] if len(sys.argv) > 3 else "7"
    result = subprocess.run([sys.argv[1], "--dump", cases, seed], stdout=subprocess.PIPE,
                            universal_newlines=True, check=False)
    if result.returncode != 0:
        fail("the case dump exited with %d" % result.returncode)

    lines = result.stdout.splitlines()
    if not lines or lines[-1] != "end":
        fail("the case dump is incomplete")
    counts = {kind: 0 for kind in KINDS}
    mismatches = {kind: 0 for kind in KINDS}
    for line in lines[:-1]:
        words = line.split()
        if not words or words[0] not in counts:
            fail("unparsed line: %s" % line)
        kind = words[0]
        fields = [int(word) for word in words[1:]]
        expected, got = check_line(kind, fields)
        counts[kind] += 1
        if [tuple(e) if isinstance(e, tuple) else e for e in expected] != list(got):
            mismatches[kind] += 1
            if mismatches[kind] <= 5:
                print("mismatch %s: expected %s, model %s" % (line, expected, list(got)))

    failed = False
    for kind in KINDS:
        status = "ok" if counts[kind] and not mismatches[kind] else "FAIL"
        failed |= status != "ok"
        print("%-8s %7d cases %5d mismatches  %s" % (kind, counts[kind], mismatches[kind], status))
    if failed:
        fail("the model differs from the exact arithmetic, or a kind has no cases")
    print("PASS")


if __name__ == "__main__":
    main()
