#!/usr/bin/env python3
"""Write result-lane vectors: a 64-product FP8 dot product added to an FP32 C."""

import argparse
import random
from fractions import Fraction

import ml_dtypes
import numpy as np

WIN_W = 76
WIN_MASK = (1 << WIN_W) - 1
QNAN = 0x7FC00000

# name: format code, dtype, fraction bits, exponent bias, window LSB exponent
FORMATS = {
    "e4m3": (2, ml_dtypes.float8_e4m3fn, 3, 7, -18),
    "e5m2": (3, ml_dtypes.float8_e5m2, 2, 15, -32),
}


class Fp8:
    """Decoded FP8 code points of one format."""

    def __init__(self, name):
        self.code, dtype, self.frac_bits, self.bias, self.lsb = FORMATS[name]
        floats = np.arange(256, dtype=np.uint8).view(dtype).astype(np.float64)
        self.nan = [bool(np.isnan(v)) for v in floats]
        self.inf = [bool(np.isinf(v)) for v in floats]
        self.value = [None if n or i else Fraction(float(v))
                      for v, n, i in zip(floats, self.nan, self.inf)]
        self.finite = [b for b in range(256) if self.value[b] is not None]
        self.by_value = {}
        for b in self.finite:
            if b & 0x80 == 0 or self.value[b] != 0:
                self.by_value.setdefault(self.value[b], b)

    def byte(self, value):
        return self.by_value[Fraction(value)]

    def exp_eff(self, b):
        field = (b & 0x7F) >> self.frac_bits
        return max(field, 1)


def fp32_value(bits):
    f = np.array([bits], dtype=np.uint32).view(np.float32)[0]
    return Fraction(float(f))


def fp32_bits(value):
    return int(np.array([value], dtype=np.float32).view(np.uint32)[0])


def round_fp32(x):
    """Round a nonzero fraction to FP32, nearest even. Returns bits, inexact, overflow."""
    sign = 1 if x < 0 else 0
    a = abs(x)
    e = a.numerator.bit_length() - a.denominator.bit_length()
    if Fraction(2) ** e > a:
        e -= 1
    e = max(e, -126)
    q = a / Fraction(2) ** (e - 23)
    n = round(q)
    inexact = n != q
    if n == 1 << 24:
        n >>= 1
        e += 1
    if n < 1 << 23:
        return sign << 31 | n, inexact, False
    if e + 127 >= 255:
        return sign << 31 | 0x7F800000, True, True
    return sign << 31 | (e + 127) << 23 | (n - (1 << 23)), inexact, False


def dot(fmt, a, b):
    """Window sum and side data of 64 FP8 products."""
    nan_in = invalid = pos_inf = neg_inf = False
    all_neg_zero = True
    max_exp = 0
    total = Fraction(0)
    for x, y in zip(a, b):
        sign = (x ^ y) >> 7
        if fmt.nan[x] or fmt.nan[y]:
            nan_in = True
            all_neg_zero = False
            continue
        x_zero = not fmt.inf[x] and fmt.value[x] == 0
        y_zero = not fmt.inf[y] and fmt.value[y] == 0
        if fmt.inf[x] or fmt.inf[y]:
            all_neg_zero = False
            if x_zero or y_zero:
                invalid = True
            elif sign:
                neg_inf = True
            else:
                pos_inf = True
            continue
        p = fmt.value[x] * fmt.value[y]
        if p != 0 or not sign:
            all_neg_zero = False
        if p != 0:
            max_exp = max(max_exp, fmt.exp_eff(x) + fmt.exp_eff(y))
        total += p
    s = total / Fraction(2) ** fmt.lsb
    assert s.denominator == 1 and abs(s) < 1 << (WIN_W - 1)
    side = (max_exp << 5 | nan_in << 4 | invalid << 3 | pos_inf << 2
            | neg_inf << 1 | all_neg_zero)
    return total, int(s), side, (nan_in, invalid, pos_inf, neg_inf, all_neg_zero)


def expected(total, flags, c_bits):
    nan_in, inv_prod, pos_inf, neg_inf, all_neg_zero = flags
    c_exp = c_bits >> 23 & 0xFF
    c_frac = c_bits & 0x7FFFFF
    c_sign = c_bits >> 31
    c_nan = c_exp == 0xFF and c_frac != 0
    c_inf = c_exp == 0xFF and c_frac == 0
    c_snan = c_nan and not c_frac >> 22
    has_pos = pos_inf or (c_inf and not c_sign)
    has_neg = neg_inf or (c_inf and c_sign)
    invalid = inv_prod or (has_pos and has_neg) or c_snan
    if nan_in or inv_prod or (has_pos and has_neg) or c_nan:
        return QNAN, invalid << 2
    if has_pos or has_neg:
        return (0xFF800000 if has_neg else 0x7F800000), 0
    exact = fp32_value(c_bits) + total
    if exact == 0:
        negative = all_neg_zero and c_bits == 0x80000000
        return (0x80000000 if negative else 0), 0
    bits, inexact, overflow = round_fp32(exact)
    return bits, overflow << 1 | inexact


def split(rng, s):
    """A random carry-save pair summing to s modulo 2^76, often with both halves near 2^75."""
    mode = rng.randrange(4)
    near = rng.getrandbits(rng.randint(0, 70))
    if mode == 0:
        first = (1 << (WIN_W - 1)) - 1 - near
    elif mode == 1:
        first = (1 << (WIN_W - 1)) + near
    else:
        first = rng.getrandbits(WIN_W)
    return first, (s - first) & WIN_MASK


def fp_line(rng, fmt, a, b, c_bits):
    total, s, side, flags = dot(fmt, a, b)
    result, fflags = expected(total, flags, c_bits)
    first, second = split(rng, s)
    return f"{fmt.code} {first:019x} {second:019x} {side:03x} {c_bits:08x} {result:08x} {fflags:x}"


def int_line(rng):
    code = rng.choice((0, 1))
    first = rng.getrandbits(WIN_W)
    second = rng.getrandbits(WIN_W)
    c_bits = rng.getrandbits(32)
    result = (c_bits + first + second) & 0xFFFFFFFF
    side = rng.getrandbits(11)
    return f"{code} {first:019x} {second:019x} {side:03x} {c_bits:08x} {result:08x} 0"


def products(fmt, pairs):
    """Byte vectors from (a, b) values, padded with zero products."""
    a = [fmt.byte(x) if not isinstance(x, int) else x for x, _ in pairs]
    b = [fmt.byte(y) if not isinstance(y, int) else y for _, y in pairs]
    a += [0x00] * (64 - len(a))
    b += [0x00] * (64 - len(b))
    return a, b


def directed(rng, e4m3, e5m2):
    two = Fraction(2)
    lines = []

    def add(fmt, pairs, c):
        a, b = products(fmt, pairs)
        c_bits = c if isinstance(c, int) else fp32_bits(c)
        lines.append(fp_line(rng, fmt, a, b, c_bits))

    # one window LSB against a C below the window
    lsb4 = [(two ** -9, two ** -9)]
    add(e4m3, lsb4, two ** -19)
    add(e4m3, lsb4, two ** -30)
    add(e4m3, lsb4, -two ** -19)
    add(e4m3, lsb4, -two ** -30)
    add(e4m3, lsb4, two ** -45)
    add(e4m3, lsb4, two ** -46)
    add(e4m3, lsb4, -two ** -46)
    add(e4m3, lsb4, fp32_bits(-two ** -18))
    add(e5m2, [(two ** -10, two ** -10)], -(two ** -20 + two ** -43))
    add(e5m2, [(two ** -16, two ** -16)], two ** -60)
    add(e5m2, [(two ** -16, two ** -16)], -(two ** -59))

    # products that cancel against a tiny C
    cancel4 = [(two ** 3, Fraction(3, 2)), (-two ** 3, Fraction(3, 2))]
    cancel5 = [(two ** 10, Fraction(7, 4)), (-two ** 10, Fraction(7, 4))]
    for fmt, pairs in ((e4m3, cancel4), (e5m2, cancel5), (e4m3, []), (e5m2, [])):
        add(fmt, pairs, two ** -60)
        add(fmt, pairs, two ** -40 * (1 + two ** -23))
        add(fmt, pairs, -(two ** -40) * (1 + two ** -23))
        add(fmt, pairs, 0x00000001)
        add(fmt, pairs, 0x807FFFFF)
        add(fmt, pairs, 0x00400000)
        add(fmt, pairs, 0x7F7FFFFF)

    # exact zeros and their signs
    max4 = [(Fraction(448), Fraction(448)), (Fraction(-448), Fraction(448))]
    for c in (0x00000000, 0x80000000):
        add(e4m3, max4, c)
        add(e4m3, [(0x80, 0x00)] * 64, c)
        add(e4m3, [(0x80, 0x00)] * 63 + [(0x00, 0x00)], c)
        add(e5m2, [(0x00, 0x80)] * 64, c)
        add(e4m3, [], c)
    add(e4m3, lsb4, -two ** -18)
    add(e5m2, [(two ** -10, two ** -10)], -two ** -20)

    # ties to even
    add(e4m3, lsb4, two ** 6)
    add(e4m3, lsb4, two ** 6 + two ** -17)
    add(e4m3, [(-two ** -9, two ** -9)], -(two ** 6 + two ** -17))
    add(e5m2, [(two ** -12, two ** -12)], Fraction(1))
    add(e5m2, [(two ** -12, two ** -12)], Fraction(1) + two ** -23)

    # negative powers of two and a carry through every bit
    add(e4m3, [(two ** -5, -two ** -5)], 0)
    add(e4m3, [(two ** -5, -two ** -5)], two ** -30)
    add(e5m2, [(two ** 15, -two ** 15)] * 64, 0)
    add(e5m2, [(two ** -10, -two ** -10)], two ** -44)

    # C near overflow, with and without cancellation
    max5 = [(Fraction(57344), Fraction(-57344))] * 64
    for c in (0x7F7FFFFF, 0xFF7FFFFF, 0x7F000000, 0xFF000000, 0x5F000000, 0x5F7FFFFF):
        add(e5m2, max5, c)
        add(e5m2, [(Fraction(57344), Fraction(57344))] * 64, c)
        add(e4m3, [(Fraction(448), Fraction(-448))] * 64, c)
    add(e5m2, max5, fp32_bits(Fraction(57344) ** 2 * 64))

    # special values
    one = Fraction(1)
    specials = [
        (e4m3, [(0x7F, one)], 0),
        (e4m3, [(0xFF, 0x00)], 0x80000000),
        (e4m3, [(0x7F, one)], 0x7F800000),
        (e4m3, [(one, one)], 0x7F800001),
        (e4m3, [(one, one)], 0x7FC00001),
        (e4m3, [(one, one)], 0xFFA00000),
        (e4m3, [(one, one)], 0xFF800000),
        (e4m3, [(one, -one)], 0x7F800000),
        (e5m2, [(0x7E, one)], 0),
        (e5m2, [(0x7D, one)], 0x7F800001),
        (e5m2, [(0x7C, 0x00)], 0),
        (e5m2, [(0x7C, 0x80)], 0x7FC00000),
        (e5m2, [(0x7C, one)], 0),
        (e5m2, [(0xFC, one)], 0),
        (e5m2, [(0x7C, -one)], 0x3F800000),
        (e5m2, [(0x7C, one), (0x7C, -one)], 0),
        (e5m2, [(0x7C, one), (0x7C, one)], 0xFF800000),
        (e5m2, [(0x7C, one)], 0x7F800000),
        (e5m2, [(0xFC, 0xFC)], 0xFF800000),
        (e5m2, [(one, one)], 0x7F800000),
        (e5m2, [], 0xFF800000),
        (e5m2, [(0x7C, 0x00), (0x7E, one)], 0),
        (e5m2, [(0x7C, one)], 0xFFC00000),
        (e5m2, [(0x7C, one)], 0x7F800010),
    ]
    for fmt, pairs, c in specials:
        add(fmt, pairs, c)
    return lines


def random_byte(rng, fmt, small):
    while True:
        b = rng.randrange(256)
        if b not in fmt.finite:
            continue
        if small and fmt.exp_eff(b) > 3:
            continue
        return b


def random_c(rng, total, fmt):
    """An FP32 C placed against the sum: near the window LSB, near the sum, or anywhere."""
    mode = rng.randrange(6)
    sign = rng.choice((1, -1))
    if mode == 0:
        e = rng.randint(fmt.lsb - 31, fmt.lsb + 3)
    elif mode in (1, 2) and total != 0:
        e = abs(total).numerator.bit_length() - abs(total).denominator.bit_length()
        e += rng.randint(-30, 30) if mode == 1 else rng.randint(-2, 2)
    elif mode == 3 and total != 0:
        # near cancellation
        c = -total * (1 + Fraction(rng.randint(-64, 64), 1 << rng.randint(10, 40)))
        if abs(c) < Fraction(2) ** 127:
            return fp32_bits(c)
        e = 0
    elif mode == 4:
        return rng.getrandbits(32) & 0xFF7FFFFF if rng.random() < 0.5 else rng.getrandbits(32)
    else:
        e = rng.randint(-149, 127)
    e = max(min(e, 127), -149)
    mant = Fraction(rng.getrandbits(24) | 1 << 23, 1 << 23)
    c = sign * mant * Fraction(2) ** e
    if abs(c) >= Fraction(2) ** 128:
        c = sign * Fraction(2) ** 127
    return fp32_bits(c)


def random_fp(rng, fmt):
    small = rng.random() < 0.3
    sparse = rng.random() < 0.3
    a = []
    b = []
    for _ in range(64):
        if sparse and rng.random() < 0.9:
            a.append(rng.choice((0x00, 0x80)))
            b.append(random_byte(rng, fmt, small))
        else:
            a.append(random_byte(rng, fmt, small))
            b.append(random_byte(rng, fmt, small))
    total, _, _, _ = dot(fmt, a, b)
    c_bits = random_c(rng, total, fmt)
    if (c_bits >> 23 & 0xFF) == 0xFF and rng.random() < 0.9:
        c_bits &= 0xBFFFFFFF
    return fp_line(rng, fmt, a, b, c_bits)


def write(path, lines, seed):
    with open(path, "w", encoding="ascii") as out:
        out.write(f"# Generated by dv/scripts/gen_res_lane.py --seed {seed}, do not edit.\n")
        out.write("# fmt sum carry side c result fflags\n")
        for line in lines:
            out.write(line + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=2000, help="vectors per FP format")
    parser.add_argument("--out", default="dv/tests/cases")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    e4m3 = Fp8("e4m3")
    e5m2 = Fp8("e5m2")
    write(f"{args.out}/res_lane_directed.txt", directed(rng, e4m3, e5m2), args.seed)
    lines = []
    for _ in range(args.random):
        lines.append(random_fp(rng, e4m3))
        lines.append(random_fp(rng, e5m2))
        if rng.random() < 0.1:
            lines.append(int_line(rng))
    write(f"{args.out}/res_lane_random.txt", lines, args.seed)


if __name__ == "__main__":
    main()
