#!/usr/bin/env python3
import argparse
import math
import pathlib
from fractions import Fraction

import ml_dtypes
import numpy as np

ROWS = 16
ROW_BYTES = 64
QNAN = 0x7FC00000
FP32_MAX = 0x7F7FFFFF

FP8_TYPES = {"E4M3": ml_dtypes.float8_e4m3fn, "E5M2": ml_dtypes.float8_e5m2}


# TILE TEXT
def row_hex(row_bytes):
    return bytes(row_bytes[::-1]).hex()


def words_to_bytes(words):
    return np.asarray(words, dtype="<u4").view(np.uint8).reshape(ROWS, ROW_BYTES)


def write_case(out, name, fmt, a_signed, b_signed, a, b, c_words, d_words, flags):
    out.append(f"case {name} {fmt} {int(a_signed)} {int(b_signed)}")
    c = words_to_bytes(c_words)
    d = words_to_bytes(d_words)
    for key, tile in (("a", a), ("b", b), ("c", c), ("d", d)):
        for r in range(ROWS):
            out.append(f"{key} {r} {row_hex(tile[r])}")
    nv, of, nx = flags
    out.append(f"flags {int(nv)} {int(of)} {int(nx)}")
    out.append("")


# INTEGER REFERENCE
def int_elements(tile, int4, signed):
    tile = np.asarray(tile, dtype=np.uint8)
    if int4:
        low = tile & 0xF
        high = tile >> 4
        values = np.stack([low, high], axis=2).reshape(ROWS, 2 * ROW_BYTES).astype(np.int64)
        if signed:
            values = np.where(values >= 8, values - 16, values)
    else:
        values = tile.astype(np.int64)
        if signed:
            values = np.where(values >= 128, values - 256, values)
    return values


def int_expected(a, b, c_words, int4, a_signed, b_signed):
    products = int_elements(a, int4, a_signed) @ int_elements(b, int4, b_signed).T
    total = (np.asarray(c_words, dtype=np.int64) + products) % (1 << 32)
    return total.astype(np.uint32)


# FP REFERENCE
def fp8_value(byte, fmt):
    x = np.array([byte], dtype=np.uint8).view(FP8_TYPES[fmt])[0]
    value = float(x)
    if math.isnan(value):
        return "nan", None
    if math.isinf(value):
        return ("+inf" if value > 0 else "-inf"), None
    return "finite", Fraction(value)


def fp8_byte(value, fmt):
    x = np.array([value], dtype=FP8_TYPES[fmt])
    assert float(x[0]) == value, (value, fmt)
    return int(x.view(np.uint8)[0])


def fp32_value(word):
    return Fraction(float(np.array([word], dtype=np.uint32).view(np.float32)[0]))


def fp32_bits(value):
    bits = int(np.array([value], dtype=np.float32).view(np.uint32)[0])
    assert fp32_value(bits) == Fraction(value)
    return bits


def round_fp32(value):
    """RNE of a nonzero Fraction into FP32 bits, with inexact and overflow."""
    sign = value < 0
    magnitude = -value if sign else value
    exponent = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    while Fraction(2) ** exponent > magnitude:
        exponent -= 1
    while Fraction(2) ** (exponent + 1) <= magnitude:
        exponent += 1
    quantum = Fraction(2) ** (max(exponent, -126) - 23)
    scaled = magnitude / quantum
    kept = math.floor(scaled)
    rest = scaled - kept
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and kept % 2 == 1):
        kept += 1
    rounded = kept * quantum
    inexact = rest != 0
    if rounded >= Fraction(2) ** 128:
        return (int(sign) << 31) | 0x7F800000, True, True
    if rounded < Fraction(2) ** -126:
        biased, fraction = 0, int(rounded / Fraction(2) ** -149)
    else:
        top = rounded.numerator.bit_length() - rounded.denominator.bit_length()
        while Fraction(2) ** top > rounded:
            top -= 1
        while Fraction(2) ** (top + 1) <= rounded:
            top += 1
        biased = top + 127
        fraction = int(rounded / Fraction(2) ** (top - 23)) - (1 << 23)
    return (int(sign) << 31) | (biased << 23) | fraction, inexact, False


def fp_element(a_row, b_row, c_word, fmt):
    """One output: bits and (invalid, overflow, inexact)."""
    nan_in = invalid = pos_inf = neg_inf = False
    all_neg_zero = True
    total = Fraction(0)
    for a_byte, b_byte in zip(a_row, b_row):
        a_kind, a_value = fp8_value(int(a_byte), fmt)
        b_kind, b_value = fp8_value(int(b_byte), fmt)
        negative = bool((int(a_byte) ^ int(b_byte)) & 0x80)
        if a_kind == "nan" or b_kind == "nan":
            nan_in = True
            all_neg_zero = False
        elif (a_kind != "finite" and b_value == 0) or (b_kind != "finite" and a_value == 0):
            invalid = True
            all_neg_zero = False
        elif a_kind != "finite" or b_kind != "finite":
            pos_inf |= not negative
            neg_inf |= negative
            all_neg_zero = False
        else:
            product = a_value * b_value
            if product != 0 or not negative:
                all_neg_zero = False
            total += product

    c_exponent = (c_word >> 23) & 0xFF
    c_fraction = c_word & 0x7FFFFF
    c_negative = bool(c_word >> 31)
    c_nan = c_exponent == 0xFF and c_fraction != 0
    c_signalling = c_nan and not (c_fraction >> 22)
    if c_exponent == 0xFF and c_fraction == 0:
        pos_inf |= not c_negative
        neg_inf |= c_negative
    opposite = pos_inf and neg_inf
    flag_invalid = invalid or opposite or c_signalling
    if nan_in or invalid or opposite or c_nan:
        return QNAN, (flag_invalid, False, False)
    if pos_inf:
        return 0x7F800000, (False, False, False)
    if neg_inf:
        return 0xFF800000, (False, False, False)

    total += fp32_value(c_word)
    if total == 0:
        c_is_zero = (c_word & 0x7FFFFFFF) == 0
        return (0x80000000 if all_neg_zero and c_negative and c_is_zero else 0), (False, False, False)
    bits, inexact, overflow = round_fp32(total)
    return bits, (False, overflow, inexact)


def fp_expected(a, b, c_words, fmt):
    d = np.zeros((ROWS, ROWS), dtype=np.uint32)
    flags = [False, False, False]
    for i in range(ROWS):
        for j in range(ROWS):
            bits, element_flags = fp_element(a[i], b[j], int(c_words[i][j]), fmt)
            d[i][j] = bits
            flags = [old or new for old, new in zip(flags, element_flags)]
    return d, flags


# CASE BUILDERS
class Builder:
    def __init__(self, fmt, seed):
        self.fmt = fmt
        self.rng = np.random.default_rng(seed)
        self.lines = []

    def tile(self, row=None):
        if row is None:
            return np.zeros((ROWS, ROW_BYTES), dtype=np.uint8)
        return np.tile(np.asarray(row, dtype=np.uint8), (ROWS, 1))

    def words(self, value=0):
        return np.full((ROWS, ROWS), value, dtype=np.uint32)

    def random_bytes(self):
        return self.rng.integers(0, 256, size=(ROWS, ROW_BYTES), dtype=np.uint8)

    def random_words(self):
        return self.rng.integers(0, 1 << 32, size=(ROWS, ROWS), dtype=np.uint64).astype(np.uint32)

    def add(self, name, a, b, c_words, a_signed=0, b_signed=0):
        if self.fmt in FP8_TYPES:
            d, flags = fp_expected(a, b, c_words, self.fmt)
            # signedness is ignored by FP ops, so the vectors vary it
            a_signed, b_signed = self.rng.integers(0, 2, size=2)
        else:
            d = int_expected(a, b, c_words, self.fmt == "INT4", a_signed, b_signed)
            flags = (False, False, False)
        write_case(self.lines, name, self.fmt, a_signed, b_signed, a, b, c_words, d, flags)


SIGN_NAMES = {(0, 0): "uu", (0, 1): "us", (1, 0): "su", (1, 1): "ss"}


def int8_cases(builder):
    for (a_signed, b_signed), tag in SIGN_NAMES.items():
        for n in range(2):
            builder.add(f"int8_random_{tag}_{n}", builder.random_bytes(), builder.random_bytes(),
                        builder.random_words(), a_signed, b_signed)

    # Booth edge digits: -128, -1, 127 and alternating bits
    edges = np.array([0x80, 0xFF, 0x7F, 0x55, 0xAA, 0x01, 0x00, 0x81], dtype=np.uint8)
    for (a_signed, b_signed), tag in SIGN_NAMES.items():
        a = builder.rng.choice(edges, size=(ROWS, ROW_BYTES))
        b = builder.rng.choice(edges, size=(ROWS, ROW_BYTES))
        builder.add(f"int8_booth_edges_{tag}", a, b, builder.random_words(), a_signed, b_signed)

    builder.add("int8_min_times_min_all_k", builder.tile([0x80] * 64), builder.tile([0x80] * 64),
                builder.random_words(), 1, 1)
    builder.add("int8_min_times_max_unsigned", builder.tile([0x80] * 64),
                builder.tile([0xFF] * 64), builder.words(0), 1, 0)
    builder.add("int8_max_unsigned_all_k", builder.tile([0xFF] * 64), builder.tile([0xFF] * 64),
                builder.words(0xFFFFFFFF), 0, 0)

    # wrap-around of C in both directions
    c = builder.words(0x7FFFFFF0)
    c[8:] = 0x80000005
    a = builder.tile([0x7F] * 64)
    a[8:] = 0x80
    builder.add("int8_c_wraps", a, builder.tile([0x7F] * 64), c, 1, 1)
    builder.add("int8_c_wraps_unsigned", builder.tile([0xFF] * 64), builder.tile([0xFF] * 64),
                builder.words(0xFFF00000), 0, 0)


def int4_cases(builder):
    for (a_signed, b_signed), tag in SIGN_NAMES.items():
        for n in range(2):
            builder.add(f"int4_random_{tag}_{n}", builder.random_bytes(), builder.random_bytes(),
                        builder.random_words(), a_signed, b_signed)

    builder.add("int4_min_times_min_all_k", builder.tile([0x88] * 64), builder.tile([0x88] * 64),
                builder.random_words(), 1, 1)

    # mixed signs: -8 against 15 and a low/high nibble split
    builder.add("int4_mixed_min_times_max", builder.tile([0x88] * 64), builder.tile([0xFF] * 64),
                builder.words(0), 1, 0)
    builder.add("int4_mixed_max_times_min", builder.tile([0xFF] * 64), builder.tile([0x88] * 64),
                builder.words(0), 0, 1)
    builder.add("int4_mixed_nibbles_su", builder.tile([0x8F] * 64), builder.tile([0xF8] * 64),
                builder.words(5), 1, 0)
    builder.add("int4_mixed_nibbles_us", builder.tile([0x8F] * 64), builder.tile([0xF8] * 64),
                builder.words(5), 0, 1)
    builder.add("int4_low_nibble_only", builder.tile([0x07] * 64), builder.tile([0x09] * 64),
                builder.words(0), 1, 1)

    c = builder.words(0x7FFFFFFF)
    c[::2] = 0x80000000
    builder.add("int4_c_wraps", builder.tile([0x77] * 64), builder.tile([0x77] * 64), c, 1, 1)
    builder.add("int4_c_wraps_down", builder.tile([0x88] * 64), builder.tile([0x77] * 64), c, 1, 1)


# FP HELPERS
def finite_random_bytes(builder, low_exponent=None, high_exponent=None):
    """Random FP8 bytes without NaN or infinity, optionally within an exponent range."""
    fmt = builder.fmt
    exponent_bits = 4 if fmt == "E4M3" else 5
    fraction_bits = 7 - exponent_bits
    low = 0 if low_exponent is None else low_exponent
    high = (1 << exponent_bits) - (1 if fmt == "E4M3" else 2) if high_exponent is None else high_exponent
    exponent = builder.rng.integers(low, high + 1, size=(ROWS, ROW_BYTES))
    fraction = builder.rng.integers(0, 1 << fraction_bits, size=(ROWS, ROW_BYTES))
    if fmt == "E4M3":
        fraction = np.where(exponent == 15, np.minimum(fraction, 6), fraction)
    sign = builder.rng.integers(0, 2, size=(ROWS, ROW_BYTES))
    return ((sign << 7) | (exponent << fraction_bits) | fraction).astype(np.uint8)


def random_fp32(builder, low_exponent, high_exponent, shape=(ROWS, ROWS)):
    exponent = builder.rng.integers(low_exponent + 127, high_exponent + 128, size=shape)
    exponent = np.clip(exponent, 0, 254)
    fraction = builder.rng.integers(0, 1 << 23, size=shape)
    sign = builder.rng.integers(0, 2, size=shape)
    return ((sign << 31) | (exponent << 23) | fraction).astype(np.uint32)


def cancelling_pair(builder, a):
    """B rows whose lanes k and k+32 cancel against A rows that repeat in the halves."""
    a = a.copy()
    a[:, 32:] = a[:, :32]
    b = finite_random_bytes(builder)
    b[:, 32:] = b[:, :32] ^ 0x80
    return a, b


def fp_common_cases(builder, fmt):
    name = fmt.lower()
    one = fp8_byte(1.0, fmt)
    largest = 448.0 if fmt == "E4M3" else 57344.0
    smallest = 2.0 ** -9 if fmt == "E4M3" else 2.0 ** -16

    builder.add(f"{name}_random_full_range", finite_random_bytes(builder), finite_random_bytes(builder),
                random_fp32(builder, -20, 30))
    builder.add(f"{name}_random_small", finite_random_bytes(builder, 0, 3),
                finite_random_bytes(builder, 0, 3), random_fp32(builder, -60, -10))
    a, b = cancelling_pair(builder, finite_random_bytes(builder))
    a[:, 0] = finite_random_bytes(builder, 0, 2)[:, 0]
    builder.add(f"{name}_random_near_cancel", a, b, random_fp32(builder, -50, -5))

    # maxima cancelling to an exact zero, with C variants that must come back unchanged
    a = builder.tile([fp8_byte(largest, fmt)] * 64)
    b = builder.tile([fp8_byte(largest, fmt)] * 32 + [fp8_byte(-largest, fmt)] * 32)
    c = builder.words(0)
    c[0, :] = 0x80000000
    c[1, :] = fp32_bits(2.0 ** -60)
    c[2, :] = fp32_bits(2.0 ** -40 * (1 + 2.0 ** -23))
    c[3, :] = FP32_MAX
    c[4, :] = FP32_MAX | 0x80000000
    c[5, :] = FP32_MAX - 1
    c[6, :] = 0x00000001
    c[7, :] = 0x807FFFFF
    c[8:, :] = random_fp32(builder, -149, 127)[8:, :]
    builder.add(f"{name}_max_cancel_exact", a, b, c)

    # every product -0 against +0 products and mixed zeros
    a = builder.tile([0x00] * 64)
    a[8:12] = 0x80
    a[12:, ::2] = 0x80
    b = builder.tile([0x80] * 64)
    b[4:8] = 0x00
    c = builder.words(0x80000000)
    c[:, 8:] = 0
    c[:, 12:] = random_fp32(builder, -149, -127, (ROWS, 4))
    builder.add(f"{name}_zero_signs", a, b, c)

    # all-zero operands with a small C, including subnormals and -0
    c = random_fp32(builder, -149, -100)
    c[:, 0] = 0x80000000
    c[:, 1] = 0x00000001
    c[:, 2] = fp32_bits(2.0 ** -40 * (1 + 2.0 ** -23))
    builder.add(f"{name}_zero_tile_small_c", builder.tile(), builder.tile(), c)

    # cancelling products with a small C, subnormal results
    a, b = cancelling_pair(builder, finite_random_bytes(builder))
    c = random_fp32(builder, -149, -20)
    c[0, :] = fp32_bits(2.0 ** -60)
    c[1, :] = 0x80000000
    builder.add(f"{name}_cancel_small_c", a, b, c)

    # C near overflow with a small nonzero sum
    a = builder.tile([fp8_byte(largest, fmt)] * 64)
    b = builder.tile([fp8_byte(largest, fmt)] * 33 + [fp8_byte(-largest, fmt)] * 31)
    c = builder.words(FP32_MAX)
    c[8:, :] = FP32_MAX | 0x80000000
    c[4:8, :] = 0x7F7FFF00
    builder.add(f"{name}_c_near_overflow", a, b, c)

    # largest sum against the largest C, the nearest that FP8 products get to overflow
    builder.add(f"{name}_largest_sum_largest_c", builder.tile([fp8_byte(largest, fmt)] * 64),
                builder.tile([fp8_byte(largest, fmt)] * 64), builder.words(FP32_MAX))

    # ties to even: 2^24 plus an odd sum of one
    a = builder.tile([one] + [0] * 63)
    b = builder.tile([one] + [0] * 63)
    c = builder.words(fp32_bits(2.0 ** 24))
    c[:, 1] = fp32_bits(2.0 ** 24 + 2)
    c[:, 2] = fp32_bits(-(2.0 ** 24))
    c[:, 3] = fp32_bits(-(2.0 ** 24 + 2))
    c[:, 4] = fp32_bits(2.0 ** 25)
    builder.add(f"{name}_ties_to_even", a, b, c)

    # products at the window LSB
    a = builder.tile([fp8_byte(smallest, fmt)] + [0] * 63)
    b = builder.tile([fp8_byte(smallest, fmt)] + [0] * 63)
    lsb = smallest * smallest
    c = builder.words(0)
    exact = [lsb / 2, lsb * 2.0 ** -12, -lsb / 2, -lsb * 2.0 ** -12, -lsb, lsb * 2.0 ** -23,
             -lsb * 2.0 ** -23, -lsb * 2.0 ** -24, 3 * lsb]
    for j, value in enumerate(exact):
        c[:, j] = fp32_bits(value)
    builder.add(f"{name}_window_lsb_exact", a, b, c)
    c = builder.words(fp32_bits(lsb * 2.0 ** -28))
    c[:, 1] = fp32_bits(-lsb * 2.0 ** -28)
    c[:, 2] = fp32_bits(lsb * (2.0 ** -24 + 2.0 ** -47))
    c[:, 3] = fp32_bits(-lsb * (2.0 ** -24 + 2.0 ** -47))
    c[:, 4] = fp32_bits(lsb * 2.0 ** -24)
    builder.add(f"{name}_window_lsb_rounded", a, b, c)

    # NaN inputs only: no flag
    nan = 0x7F if fmt == "E4M3" else 0x7E
    a = builder.tile([one] * 64)
    a[0, 5] = nan
    a[3, 63] = nan | 0x80
    b = builder.tile([one] * 64)
    b[7, 0] = nan
    c = builder.words(fp32_bits(1.0))
    builder.add(f"{name}_nan_inputs", a, b, c)

    # NaN in C
    c = builder.words(fp32_bits(3.0))
    c[0, :4] = [0x7FC00000, 0xFFC00000, 0x7FFFFFFF, 0x7FC00001]
    builder.add(f"{name}_c_quiet_nan", builder.tile([one] * 64), builder.tile([one] * 64), c)
    c = builder.words(fp32_bits(3.0))
    c[1, 1] = 0x7F800001
    c[2, 2] = 0xFFBFFFFF
    builder.add(f"{name}_c_signalling_nan", builder.tile([one] * 64), builder.tile([one] * 64), c)

    # infinite C with finite products
    c = builder.words(0x7F800000)
    c[8:] = 0xFF800000
    builder.add(f"{name}_c_infinite", builder.tile([one] * 64), builder.tile([one] * 64), c)


def max_cancel_zero_c(builder, fmt):
    """Maxima that cancel in three lane orders against C of +0 and -0, and one quadrant that adds up."""
    largest = 448.0 if fmt == "E4M3" else 57344.0
    pos = fp8_byte(largest, fmt)
    neg = fp8_byte(-largest, fmt)
    a = builder.tile([pos] * 64)
    a[8:] = [pos, neg] * 32
    b = builder.tile([pos] * 32 + [neg] * 32)
    b[8:] = [neg, pos] * 32
    c = builder.words(0)
    c[:, 1::2] = 0x80000000
    builder.add(f"{fmt.lower()}_max_cancel_zero_c", a, b, c)


def tie_broken_by_c(builder, fmt):
    """A sum half an FP32 unit above a representable value, pushed either way by a subnormal C."""
    if fmt == "E4M3":
        big, small, tiny = 128.0, 2.0 ** -8, 2.0 ** -9
    else:
        big, small, tiny = 1.0, 2.0 ** -8, 2.0 ** -16
    a = builder.tile([fp8_byte(1.0, fmt), fp8_byte(tiny, fmt)] + [0] * 62)
    a[8:, 1] = fp8_byte(3 * tiny, fmt)
    b = builder.tile([fp8_byte(big, fmt), fp8_byte(small, fmt)] + [0] * 62)
    c = builder.words(0)
    c[:, :12] = [0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF,
                 0x00800000, 0x80800000, fp32_bits(2.0 ** -100), fp32_bits(-(2.0 ** -100)),
                 0x00000002, 0x80000002]
    c[:, 12:] = random_fp32(builder, -149, -127, (ROWS, 4))
    builder.add(f"{fmt.lower()}_tie_broken_by_c", a, b, c)


def e4m3_cases(builder):
    fp_common_cases(builder, "E4M3")
    max_cancel_zero_c(builder, "E4M3")
    tie_broken_by_c(builder, "E4M3")

    # the top binade is finite: times zero it gives a zero product, times one its own value
    top = [0x78, 0x79, 0x7A, 0x7B, 0x7C, 0x7D, 0x7E, 0xF8, 0xF9, 0xFA, 0xFB, 0xFC, 0xFD, 0xFE]
    a = builder.tile([top[k % len(top)] for k in range(64)])
    for i in range(ROWS):
        a[i] = np.roll(a[i], i)
    b = builder.tile([0x00, 0x80] * 32)
    b[8:] = fp8_byte(1.0, "E4M3")
    c = builder.words(0)
    c[:, 1::2] = 0x80000000
    builder.add("e4m3_top_binade_finite", a, b, c)


def e5m2_cases(builder):
    fp_common_cases(builder, "E5M2")
    one = fp8_byte(1.0, "E5M2")
    zero = 0x00
    pos_inf = 0x7C
    neg_inf = 0xFC
    quiet_nan = 0x7E

    # infinities of one sign, with C finite or of the same sign
    a = builder.tile([pos_inf] + [one] * 63)
    b = builder.tile([one] * 64)
    b[8:, 0] = fp8_byte(-2.0, "E5M2")
    c = random_fp32(builder, -10, 10)
    c[:, 0] = 0x7F800000
    c[:, 9] = 0xFF800000
    builder.add("e5m2_inf_one_sign", a, b, c)

    # infinity times zero against a quiet NaN input
    a = builder.tile([pos_inf, one] + [one] * 62)
    a[4:, 1] = quiet_nan
    b = builder.tile([zero, one] + [one] * 62)
    builder.add("e5m2_inf_times_zero_nan", a, b, builder.words(fp32_bits(1.0)))

    # opposite infinities among the products
    a = builder.tile([pos_inf, pos_inf] + [one] * 62)
    b = builder.tile([one, fp8_byte(-1.0, "E5M2")] + [one] * 62)
    builder.add("e5m2_opposite_inf_products", a, b, builder.words(0))

    # infinite products against an infinite C
    a = builder.tile([neg_inf] + [one] * 63)
    b = builder.tile([one] * 64)
    c = builder.words(fp32_bits(2.0))
    c[:, ::2] = 0x7F800000
    c[:, 1::4] = 0xFF800000
    builder.add("e5m2_inf_against_c", a, b, c)

    # C = -(2^-20 + 2^-43) against one product 2^-20
    a = builder.tile([fp8_byte(2.0 ** -16, "E5M2")] + [0] * 63)
    b = builder.tile([fp8_byte(2.0 ** -4, "E5M2")] + [0] * 63)
    c = builder.words(fp32_bits(-(2.0 ** -20 + 2.0 ** -43)))
    c[:, 1] = fp32_bits(-(2.0 ** -21 + 2.0 ** -44))
    c[:, 2] = fp32_bits(-(2.0 ** -20))
    builder.add("e5m2_c_below_window", a, b, c)

    max_cancel_zero_c(builder, "E5M2")
    tie_broken_by_c(builder, "E5M2")


GENERATORS = {
    "int8": ("INT8", int8_cases, 1),
    "int4": ("INT4", int4_cases, 2),
    "e4m3": ("E4M3", e4m3_cases, 3),
    "e5m2": ("E5M2", e5m2_cases, 4),
}


def main():
    parser = argparse.ArgumentParser(description="Write the MMA vector files.")
    parser.add_argument("--out", default=str(pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases"))
    args = parser.parse_args()
    out_dir = pathlib.Path(args.out)
    out_dir.mkdir(parents=True, exist_ok=True)
    for suffix, (fmt, build, seed) in GENERATORS.items():
        builder = Builder(fmt, seed)
        build(builder)
        text = ["# Generated by dv/scripts/gen_cases.py", ""] + builder.lines
        (out_dir / f"mma_{suffix}.txt").write_text("\n".join(text))


if __name__ == "__main__":
    main()
