#!/usr/bin/env python3
"""Writes the PV and output vectors of the unit benches (dv/att_tests/cases/pv_*.hex, out_*.hex).

Every expected value is computed here with exact fractions. Usage:
    python3 dv/att_scripts/gen_pv_out_cases.py [--seed N] [--out DIR]
"""

import argparse
import os
import random
import sys
from fractions import Fraction

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from att_ref import BF16_QNAN, FP32_QNAN, fp8_decode, fp32, fp32_value, round_bits, ties  # noqa: E402

TOKENS = 16
ROWS = 8
P_MAX = (1 << 17) - 1
E4M3, E5M2 = 0, 1
# Bytes worth noting in each format: zero, smallest subnormal, largest subnormal, one,
# largest finite, and the non-finite codes.
SPECIAL_V = {
    E4M3: [0x00, 0x80, 0x01, 0x81, 0x07, 0x38, 0x7E, 0xFE, 0x7F, 0xFF],
    E5M2: [0x00, 0x80, 0x01, 0x81, 0x03, 0x3C, 0x7B, 0xFB, 0x7C, 0xFC, 0x7D, 0x7E, 0xFF],
}


def fp32_bits(value):
    return int(np.float32(value).view(np.uint32))


def fp32_make(sign, exp, frac):
    return (sign << 31) | (exp << 23) | frac


# PV LANE
def pv_expected(e5m2, first, mask, rescale, o_old, p, v):
    ints, bad = fp8_decode(np.array(v, dtype=np.uint8), e5m2)
    window = sum(p[j] * int(ints[j]) for j in range(TOKENS) if mask >> j & 1)
    old = Fraction(0) if first else fp32_value(o_old) / (1 << rescale)
    result = fp32(old + Fraction(window, 1 << 32), step="pv")
    elem_bad = any(bool(bad[j]) for j in range(TOKENS) if mask >> j & 1)
    return result, int(elem_bad)


def pv_line(e5m2, first, mask, rescale, o_old, p, v):
    result, bad = pv_expected(e5m2, first, mask, rescale, o_old, p, v)
    fields = [e5m2, first, mask, rescale, o_old] + list(p) + list(v) + [result, bad]
    widths = [1, 1, 4, 4, 8] + [5] * TOKENS + [2] * TOKENS + [8, 1]
    return " ".join(f"{x:0{w}x}" for x, w in zip(fields, widths))


def random_old(rng):
    kind = rng.random()
    if kind < 0.1:
        return 0
    if kind < 0.2:
        return fp32_make(rng.getrandbits(1), 0, rng.getrandbits(23))
    if kind < 0.6:
        return fp32_make(rng.getrandbits(1), rng.randint(100, 150), rng.getrandbits(23))
    return fp32_make(rng.getrandbits(1), rng.randint(1, 254), rng.getrandbits(23))


def random_rescale(rng):
    kind = rng.random()
    if kind < 0.3:
        return 0
    if kind < 0.6:
        return rng.randint(1, 8)
    if kind < 0.9:
        return rng.randint(9, 200)
    return rng.randint(201, 65535)


def random_p(rng):
    kind = rng.random()
    if kind < 0.1:
        return 0
    if kind < 0.2:
        return 65536
    if kind < 0.25:
        return rng.randint(65537, P_MAX)
    if kind < 0.6:
        return rng.randint(0, 65536) >> rng.randint(0, 16)
    return rng.randint(0, 65536)


def random_v(rng, e5m2):
    if rng.random() < 0.05:
        return rng.choice(SPECIAL_V[e5m2])
    return rng.getrandbits(8)


def pv_lane_cases(rng):
    lines = []

    def add(e5m2, first, mask, rescale, o_old, p, v):
        lines.append(pv_line(e5m2, first, mask, rescale, o_old, p, v))

    zero_p = [0] * TOKENS
    zero_v = [0] * TOKENS
    full = 0xFFFF

    # subnormal and largest V in both formats, with the smallest and largest weights
    for e5m2 in (E4M3, E5M2):
        for code in SPECIAL_V[e5m2]:
            for weight in (1, 65536, P_MAX):
                add(e5m2, 1, full, 0, 0, [weight] * TOKENS, [code] * TOKENS)
                add(e5m2, 0, 0x0001, 3, fp32_bits(1.5), [weight] + zero_p[1:],
                    [code] + zero_v[1:])
    # every special value masked off, and in a masked-on token beside finite ones
    for e5m2 in (E4M3, E5M2):
        for code in SPECIAL_V[e5m2]:
            v = [0x38] * TOKENS
            v[5] = code
            add(e5m2, 0, full & ~(1 << 5), 1, fp32_bits(-2.0), [30000] * TOKENS, v)
            add(e5m2, 0, full, 1, fp32_bits(-2.0), [30000] * TOKENS, v)

    # full cancellation: +v and -v, then a window equal to -O_old
    for e5m2 in (E4M3, E5M2):
        v = [0x3A, 0xBA] * (TOKENS // 2)
        add(e5m2, 1, full, 0, 0, [12345] * TOKENS, v)
        add(e5m2, 0, full, 0, fp32_bits(-0.0), [12345] * TOKENS, v)
    # one token of E5M2 1.0 at p = 1/2 gives 0.5, cancelling O_old = -0.5 exactly
    add(E5M2, 0, 0x0001, 0, fp32_bits(-0.5), [32768] + zero_p[1:], [0x3C] + zero_v[1:])
    add(E5M2, 0, 0x0001, 1, fp32_bits(-1.0), [32768] + zero_p[1:], [0x3C] + zero_v[1:])

    # rounding ties: O_old = 1 and 1 + 2^-23 plus 2^-24 (E5M2 2^-8 at p = 2^-16)
    for frac in (0, 1, 2, 3):
        for rescale in (0, 1):
            old = fp32_make(0, 127 + rescale, frac)
            add(E5M2, 0, 0x0001, rescale, old, [1] + zero_p[1:], [0x1C] + zero_v[1:])
            add(E5M2, 0, 0x0001, rescale, old | 1 << 31, [1] + zero_p[1:],
                [0x9C] + zero_v[1:])
            add(E5M2, 0, 0x0003, rescale, old, [1, 1] + zero_p[2:], [0x1C, 0x1C] + zero_v[2:])
    # a tie inside the window alone: 2^24 + 1 window units
    add(E5M2, 1, 0x0003, 0, 0, [256, 1] + zero_p[2:], [0x3C, 0x01] + zero_v[2:])
    add(E5M2, 1, 0x0003, 0, 0, [256, 3] + zero_p[2:], [0x3C, 0x01] + zero_v[2:])

    # shifts of O_old: 0, 1, large, past the window, with a nonzero window
    for rescale in (0, 1, 2, 23, 24, 25, 40, 60, 80, 90, 100, 150, 200, 1000, 65535):
        for old in (fp32_bits(1.0), fp32_bits(-3.25), fp32_make(0, 200, 0x123456),
                    fp32_make(1, 180, 0x7FFFFF), fp32_make(0, 1, 5)):
            add(E4M3, 0, 0x0001, rescale, old, [65536] + zero_p[1:], [0x01] + zero_v[1:])
            add(E5M2, 0, 0x0001, rescale, old, [1] + zero_p[1:], [0x81] + zero_v[1:])
    # dominance edge: O_old large, window just below or above a quarter ulp
    for exp in range(165, 182):
        for sign in (0, 1):
            old = fp32_make(sign, exp, 0)
            add(E5M2, 0, full, 0, old, [P_MAX] * TOKENS, [0x7B] * TOKENS)
            add(E5M2, 0, full, 0, old, [P_MAX] * TOKENS, [0xFB] * TOKENS)

    # zero window: O_old rescaled alone, normal, subnormal, ties and zero
    for rescale in (0, 1, 100, 125, 126, 127, 140, 149, 150, 151, 152, 170, 300, 65535):
        for old in (fp32_bits(1.0), fp32_bits(-1.5), fp32_make(0, 127, 0x7FFFFF),
                    fp32_make(1, 130, 0x400001), fp32_make(0, 0, 3), fp32_make(1, 0, 0x7FFFFF),
                    fp32_bits(-0.0), 0):
            add(E4M3, 0, 0x0000, rescale, old, [65536] * TOKENS, [0x7E] * TOKENS)
            add(E5M2, 0, full, rescale, old, zero_p, [0x7B] * TOKENS)
    # ties in the subnormal range: 3 x 2^-150 and 5 x 2^-150
    for rescale in (1, 2, 3):
        for frac in (3, 5, 7, 0x600000):
            add(E4M3, 0, 0x0000, rescale, fp32_make(0, 1, frac), zero_p, zero_v)
            add(E4M3, 0, 0x0000, rescale, fp32_make(1, 1, frac), zero_p, zero_v)

    # random
    for _ in range(1200):
        e5m2 = rng.getrandbits(1)
        mask = rng.choice([full, rng.getrandbits(16), 1 << rng.randint(0, 15)])
        add(e5m2, int(rng.random() < 0.15), mask, random_rescale(rng), random_old(rng),
            [random_p(rng) for _ in range(TOKENS)], [random_v(rng, e5m2) for _ in range(TOKENS)])
    # random with small values, so that the old output and the window overlap
    for _ in range(800):
        e5m2 = rng.getrandbits(1)
        old = fp32_make(rng.getrandbits(1), rng.randint(90, 140), rng.getrandbits(23))
        p = [rng.randint(0, 65536) >> rng.randint(0, 16) for _ in range(TOKENS)]
        v = [rng.getrandbits(8) & 0x9F for _ in range(TOKENS)]
        add(e5m2, 0, rng.getrandbits(16), rng.randint(0, 30), old, p, v)
    return lines


# PV UNIT
# A command is: bank d128 e5m2 blocks, then per block: mask, 8 rescales, 8 x 16 weights,
# 16 V rows of D bytes (one hex word per byte), then the expected O rows and the element
# flags, 8 x D words and D bits (element 0 first).
def pv_unit_cases(rng):
    lines = []
    commands = [(0, 1, E4M3, 1), (1, 0, E5M2, 3), (0, 0, E4M3, 2), (1, 1, E5M2, 2),
                (0, 1, E5M2, 4), (1, 0, E4M3, 1), (0, 0, E5M2, 1), (1, 1, E4M3, 3)]
    lines.append(f"{len(commands):x}")
    for bank, d128, e5m2, blocks in commands:
        depth = 128 if d128 else 64
        lines.append(f"{bank:x} {d128:x} {e5m2:x} {blocks:x}")
        o_bits = [[0] * depth for _ in range(ROWS)]
        elem_nan = [False] * depth
        for b in range(blocks):
            mask = rng.choice([0xFFFF, rng.getrandbits(16), 0xFFF0, 0x000F])
            rescale = [0 if b == 0 else rng.choice([0, 0, 1, 3, 12, 40]) for _ in range(ROWS)]
            p = [[random_p(rng) if mask >> j & 1 else rng.getrandbits(17) for j in range(TOKENS)]
                 for _ in range(ROWS)]
            v = [[random_v(rng, e5m2) for _ in range(depth)] for _ in range(TOKENS)]
            lines.append(f"{mask:04x} " + " ".join(f"{x:04x}" for x in rescale))
            for g in range(ROWS):
                lines.append(" ".join(f"{x:05x}" for x in p[g]))
            for j in range(TOKENS):
                lines.append(" ".join(f"{x:02x}" for x in v[j]))
            ints, bad = fp8_decode(np.array(v, dtype=np.uint8), e5m2)
            for d in range(depth):
                elem_nan[d] |= any(bool(bad[j][d]) for j in range(TOKENS) if mask >> j & 1)
            for g in range(ROWS):
                live = [j for j in range(TOKENS) if mask >> j & 1]
                for d in range(depth):
                    window = sum(p[g][j] * int(ints[j][d]) for j in live)
                    old = Fraction(0) if b == 0 else fp32_value(o_bits[g][d]) / (1 << rescale[g])
                    o_bits[g][d] = fp32(old + Fraction(window, 1 << 32), step="pv_unit")
        for g in range(ROWS):
            lines.append(" ".join(f"{x:08x}" for x in o_bits[g]))
        lines.append(" ".join(str(int(x)) for x in elem_nan))
    return lines


# DIVIDER
def div_expected(num, den):
    n, d = np.float32(np.uint32(num).view(np.float32)), np.float32(np.uint32(den).view(np.float32))
    with np.errstate(all="ignore"):
        q = np.float32(n / d)
    if np.isnan(q):
        return FP32_QNAN
    if np.isfinite(n) and np.isfinite(d) and d != 0 and n != 0:
        exact = fp32(fp32_value(num) / fp32_value(den), step="r")
        assert exact == int(q.view(np.uint32)), (hex(num), hex(den))
    return int(q.view(np.uint32))


def div_cases(rng):
    pairs = []
    half = fp32_bits(0.5)
    # l = 1/2 with out_scale just below 2^126, and around it
    for num in (fp32_make(0, 252, 0x7FFFFF), fp32_make(1, 252, 0x7FFFFF), fp32_make(0, 252, 0),
                fp32_bits(1.0), fp32_bits(-1.0)):
        pairs.append((num, half))
    # subnormal quotients, ties among them, and quotients that round to zero
    for num in (fp32_make(0, 0, 1), fp32_make(0, 0, 3), fp32_make(1, 0, 5), fp32_make(0, 0, 0x7FFFFF),
                fp32_make(0, 1, 0), fp32_make(0, 3, 0x123456), fp32_make(1, 20, 0x555555)):
        for den in (fp32_bits(1.0), fp32_bits(2.0), fp32_bits(4.0), fp32_bits(3.0), fp32_bits(0.5),
                    fp32_bits(1.5), fp32_bits(7.0), fp32_bits(1e6), fp32_bits(2.0 ** 32),
                    fp32_bits(8.0)):
            pairs.append((num, den))
    # special operands
    specials = [0, 1 << 31, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001, fp32_bits(1.0),
                fp32_make(0, 0, 1)]
    for num in specials:
        for den in specials:
            pairs.append((num, den))
    # exact quotients and the largest significands
    for num in (fp32_bits(3.0), fp32_bits(9.0), fp32_make(0, 127, 0x7FFFFF)):
        for den in (fp32_bits(3.0), fp32_make(0, 127, 0x7FFFFF), fp32_make(0, 127, 1)):
            pairs.append((num, den))
    # random: l in [1/2, 2^33), out_scale below 2^126, then anything finite
    for _ in range(1500):
        num = fp32_make(rng.getrandbits(1), rng.randint(0, 252), rng.getrandbits(23))
        den = fp32_make(0, rng.randint(126, 160), rng.getrandbits(23))
        pairs.append((num, den))
    for _ in range(500):
        pairs.append((rng.getrandbits(32) & 0xFF7FFFFF, rng.getrandbits(32) & 0xFF7FFFFF))
    return [f"{num:08x} {den:08x} {div_expected(num, den):08x}" for num, den in pairs]


# OUTPUT LANE
def out_expected(o, r, nan, bf16):
    man = 7 if bf16 else 23
    canon = BF16_QNAN if bf16 else FP32_QNAN
    o_exp, r_exp = (o >> 23) & 0xFF, (r >> 23) & 0xFF
    if nan or o_exp == 0xFF or r_exp == 0xFF:
        assert nan, "lane vectors keep O and r finite"
        return canon, 0
    sign = (o >> 31) ^ (r >> 31)
    result = round_bits(fp32_value(o) * fp32_value(r), man, zero_sign=sign,
                        step="out_bf16" if bf16 else "out")
    inf = (result >> man) & 0xFF == 0xFF
    if not bf16:
        with np.errstate(over="ignore"):
            check = np.float32(np.float64(np.uint32(o).view(np.float32))
                               * np.float64(np.uint32(r).view(np.float32)))
        assert int(check.view(np.uint32)) == result
    return result, int(inf)


def out_cases(rng):
    quads = []

    def add(o, r, nan=0, bf16=None):
        for fmt in ((0, 1) if bf16 is None else (bf16,)):
            quads.append((o, r, nan, fmt))

    # rounding ties: products of small integers with 25 (FP32) or 9 (BF16) bits, LSB one
    found = {0: 0, 1: 0}
    for a in range(3, 70000, 2):
        for bits, fmt in ((25, 0), (9, 1)):
            for b in (3, 5, 7, 9, 11, 13, 15, 17, 19, 23, 257):
                if (a * b).bit_length() == bits and found[fmt] < 24:
                    scale = rng.randint(-20, 20)
                    o = fp32_bits(float(a) * 2.0 ** scale)
                    r = fp32_bits(float(b) * 2.0 ** -scale)
                    if o and r:
                        add(o, r, bf16=fmt)
                        add(o | 1 << 31, r, bf16=fmt)
                        found[fmt] += 1
    # overflow to infinity, and the largest finite results
    for o, r in ((fp32_bits(2.0 ** 40), fp32_bits(2.0 ** 100)), (fp32_make(0, 254, 0x7FFFFF),
                 fp32_bits(1.0)), (fp32_make(0, 254, 0x7FFFFF), fp32_make(0, 127, 1)),
                 (fp32_make(1, 200, 0x7F0000), fp32_make(0, 181, 0x0F0000)),
                 (fp32_make(0, 254, 0x7F8000), fp32_bits(1.0)),
                 (fp32_make(0, 254, 0x7F7FFF), fp32_bits(1.0))):
        add(o, r)
    # subnormal results, ties at the subnormal scale, subnormal operands, zeros
    for o in (fp32_make(0, 0, 1), fp32_make(0, 0, 3), fp32_make(1, 0, 0x7FFFFF), fp32_bits(1.0),
              fp32_make(0, 1, 0), fp32_bits(-0.0), 0, fp32_make(0, 60, 0x400000)):
        for r in (fp32_bits(0.5), fp32_bits(0.25), fp32_bits(1.5), fp32_make(0, 0, 1),
                  fp32_make(0, 0, 0x400000), fp32_bits(2.0 ** -126), fp32_make(0, 66, 0x7FFFFF),
                  fp32_bits(2.0 ** -140), fp32_bits(2.0 ** 100), 0, 1 << 31):
            add(o, r)
    # NaN rows and elements
    for o, r in ((fp32_bits(1.0), fp32_bits(1.0)), (0, 0), (fp32_make(0, 254, 0), fp32_bits(4.0))):
        add(o, r, nan=1)
    # random
    for _ in range(2000):
        o = fp32_make(rng.getrandbits(1), rng.randint(0, 254), rng.getrandbits(23))
        r = fp32_make(rng.getrandbits(1), rng.randint(0, 254), rng.getrandbits(23))
        if rng.random() < 0.7:
            r = fp32_make(0, rng.randint(40, 140), rng.getrandbits(23))
            o = fp32_make(rng.getrandbits(1), rng.randint(60, 180), rng.getrandbits(23))
        add(o, r, nan=int(rng.random() < 0.03))
    lines = []
    for o, r, nan, bf16 in quads:
        result, overflow = out_expected(o, r, nan, bf16)
        lines.append(f"{o:08x} {r:08x} {nan:x} {bf16:x} {result:08x} {overflow:x}")
    return lines


# OUTPUT UNIT
# A job is: bank G d128 bf16 read_stop out_scale o_addr invalid range, 8 l, 8 row NaN bits,
# D element NaN bits, 8 x D O words, then the flags and the port rows written (address and
# 16 words each).
def out_unit_cases(rng):
    lines = []
    jobs = [(0, 8, 1, 0, 0), (1, 8, 1, 1, 0), (0, 3, 0, 0, 0), (1, 1, 0, 1, 0), (0, 5, 1, 1, 1),
            (1, 8, 0, 0, 0)]
    lines.append(f"{len(jobs):x}")
    for bank, g_rows, d128, bf16_out, read_stop in jobs:
        depth = 128 if d128 else 64
        out_scale = fp32_make(rng.getrandbits(1), rng.randint(100, 140), rng.getrandbits(23))
        if g_rows == 8 and d128 and not bf16_out:
            out_scale = fp32_make(0, 252, 0x7FFFFF)
        o_addr = rng.getrandbits(58) << 6
        l_bits = [fp32_make(0, rng.randint(126, 140), rng.getrandbits(23)) for _ in range(8)]
        l_bits[0] = fp32_bits(0.5)
        row_nan = [int(rng.random() < 0.2) for _ in range(8)]
        elem_nan = [int(rng.random() < 0.05) for _ in range(depth)]
        invalid, range_flag = int(rng.random() < 0.5), int(rng.random() < 0.5)
        o_bits = [[fp32_make(rng.getrandbits(1), rng.randint(0, 180), rng.getrandbits(23))
                   for _ in range(depth)] for _ in range(8)]
        o_bits[1][3] = fp32_make(0, 150, 0)
        man, canon, size = (7, BF16_QNAN, 2) if bf16_out else (23, FP32_QNAN, 4)
        overflow = 0
        image = b""
        for g in range(g_rows):
            r_bits = fp32(fp32_value(out_scale) / fp32_value(l_bits[g]), zero_sign=out_scale >> 31)
            for d in range(depth):
                if row_nan[g] or elem_nan[d]:
                    value = canon
                else:
                    value = round_bits(fp32_value(o_bits[g][d]) * fp32_value(r_bits), man,
                                       zero_sign=(o_bits[g][d] >> 31) ^ (r_bits >> 31))
                    overflow |= int((value >> man) & 0xFF == 0xFF)
                image += value.to_bytes(size, "little")
        lines.append(f"{bank:x} {g_rows:x} {d128:x} {bf16_out:x} {read_stop:x} {out_scale:08x} "
                     f"{o_addr >> 32:08x} {o_addr & 0xFFFFFFFF:08x} {invalid:x} {range_flag:x}")
        lines.append(" ".join(f"{x:08x}" for x in l_bits))
        lines.append(" ".join(str(x) for x in row_nan))
        lines.append(" ".join(str(x) for x in elem_nan))
        for g in range(8):
            lines.append(" ".join(f"{x:08x}" for x in o_bits[g]))
        flags = (invalid or any(elem_nan)) | (range_flag << 1) | (overflow << 2)
        rows = [] if read_stop else [image[i:i + 64] for i in range(0, len(image), 64)]
        lines.append(f"{flags:x} {len(rows):x}")
        for i, row in enumerate(rows):
            words = [int.from_bytes(row[4 * k:4 * k + 4], "little") for k in range(16)]
            addr = o_addr + 64 * i
            lines.append(f"{addr >> 32:08x} {addr & 0xFFFFFFFF:08x} "
                         + " ".join(f"{w:08x}" for w in words))
    return lines


def write(path, lines):
    with open(path, "w") as handle:
        handle.write("// Generated by dv/att_scripts/gen_pv_out_cases.py, do not edit.\n")
        handle.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                                      "..", "att_tests", "cases"))
    args = parser.parse_args()
    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)
    write(os.path.join(args.out, "pv_lane.hex"), pv_lane_cases(rng))
    write(os.path.join(args.out, "pv_unit.hex"), pv_unit_cases(rng))
    write(os.path.join(args.out, "out_div.hex"), div_cases(rng))
    write(os.path.join(args.out, "out_lane.hex"), out_cases(rng))
    write(os.path.join(args.out, "out_unit.hex"), out_unit_cases(rng))
    print("rounding ties:", dict(sorted(ties.items())))


if __name__ == "__main__":
    main()
