#!/usr/bin/env python3
import argparse
import pathlib
import random
import sys
from fractions import Fraction

ROWS = 16
ROW_BYTES = 64
WORD_MASK = 0xFFFFFFFF
QNAN = 0x7FC00000
POS_INF = 0x7F800000
NEG_INF = 0xFF800000
FP32_MAX = 0x7F7FFFFF
FORMATS = ("INT8", "INT4", "E4M3", "E5M2")

# FP8 bytes by class
E4M3_NAN = (0x7F, 0xFF)
E5M2_NAN = (0x7D, 0x7E, 0x7F, 0xFD, 0xFE, 0xFF)
E5M2_INF = (0x7C, 0xFC)


# FP8 DECODE
# Returns ("nan", None), ("inf", sign) or ("num", Fraction), from the bit fields alone.
def fp8_decode(byte, fmt):
    sign = -1 if byte & 0x80 else 1
    if fmt == "E4M3":
        exponent = (byte >> 3) & 0xF
        fraction = byte & 0x7
        if exponent == 0xF and fraction == 0x7:
            return "nan", None
        if exponent == 0:
            return "num", sign * Fraction(fraction, 8) * Fraction(1, 2 ** 6)
        return "num", sign * Fraction(8 + fraction, 8) * Fraction(2) ** (exponent - 7)
    exponent = (byte >> 2) & 0x1F
    fraction = byte & 0x3
    if exponent == 0x1F:
        return ("inf", sign) if fraction == 0 else ("nan", None)
    if exponent == 0:
        return "num", sign * Fraction(fraction, 4) * Fraction(1, 2 ** 14)
    return "num", sign * Fraction(4 + fraction, 4) * Fraction(2) ** (exponent - 15)


# FP32 WORDS
def fp32_decode(word):
    sign = -1 if word >> 31 else 1
    exponent = (word >> 23) & 0xFF
    fraction = word & 0x7FFFFF
    if exponent == 0xFF:
        return ("inf", sign) if fraction == 0 else ("nan", None)
    if exponent == 0:
        return "num", sign * Fraction(fraction) * Fraction(2) ** -149
    return "num", sign * Fraction((1 << 23) | fraction) * Fraction(2) ** (exponent - 150)


def floor_log2(value):
    exponent = value.numerator.bit_length() - value.denominator.bit_length()
    while Fraction(2) ** exponent > value:
        exponent -= 1
    while Fraction(2) ** (exponent + 1) <= value:
        exponent += 1
    return exponent


def fp32_round(value):
    """Nearest-even FP32 word of a nonzero Fraction, with inexact and overflow."""
    sign = 0x80000000 if value < 0 else 0
    magnitude = abs(value)
    exponent = max(floor_log2(magnitude), -126)
    unit = Fraction(2) ** (exponent - 23)
    units, rest = divmod(magnitude, unit)
    units = int(units)
    half = unit / 2
    if rest > half or (rest == half and units & 1):
        units += 1
    if units == 1 << 24:
        units >>= 1
        exponent += 1
    inexact = rest != 0
    if exponent > 127:
        return sign | POS_INF, True, True
    if units < 1 << 23:
        return sign | units, inexact, False
    return sign | ((exponent + 127) << 23) | (units - (1 << 23)), inexact, False


def fp_element(a_bytes, b_bytes, c_word, fmt):
    """One FP8 output word and its (invalid, overflow, inexact) flags."""
    nan_input = False
    invalid = False
    plus_inf = False
    minus_inf = False
    every_product_minus_zero = True
    exact = Fraction(0)

    for a_byte, b_byte in zip(a_bytes, b_bytes):
        a_kind, a_value = fp8_decode(a_byte, fmt)
        b_kind, b_value = fp8_decode(b_byte, fmt)
        if a_kind == "nan" or b_kind == "nan":
            nan_input = True
            every_product_minus_zero = False
            continue
        if a_kind == "inf" or b_kind == "inf":
            other_kind, other_value = (b_kind, b_value) if a_kind == "inf" else (a_kind, a_value)
            every_product_minus_zero = False
            if other_kind == "num" and other_value == 0:
                invalid = True
            elif (a_byte ^ b_byte) & 0x80:
                minus_inf = True
            else:
                plus_inf = True
            continue
        product = a_value * b_value
        if product != 0 or not (a_byte ^ b_byte) & 0x80:
            every_product_minus_zero = False
        exact += product

    c_kind, c_value = fp32_decode(c_word)
    signalling = c_kind == "nan" and not c_word & 0x00400000
    if c_kind == "inf":
        plus_inf |= c_value > 0
        minus_inf |= c_value < 0
    both_infinities = plus_inf and minus_inf
    flag_invalid = invalid or both_infinities or signalling
    if nan_input or invalid or both_infinities or c_kind == "nan":
        return QNAN, (flag_invalid, False, False)
    if plus_inf:
        return POS_INF, (False, False, False)
    if minus_inf:
        return NEG_INF, (False, False, False)

    total = exact + c_value
    if total == 0:
        minus_zero = every_product_minus_zero and c_word == 0x80000000
        return (0x80000000 if minus_zero else 0), (False, False, False)
    word, inexact, overflow = fp32_round(total)
    return word, (False, overflow, inexact)


def int_element(a_bytes, b_bytes, c_word, fmt, a_signed, b_signed):
    def values(row, signed):
        if fmt == "INT4":
            nibbles = []
            for byte in row:
                nibbles += [byte & 0xF, byte >> 4]
            return [n - 16 if signed and n & 0x8 else n for n in nibbles]
        return [b - 256 if signed and b & 0x80 else b for b in row]

    total = c_word + sum(x * y for x, y in zip(values(a_bytes, a_signed), values(b_bytes, b_signed)))
    return total & WORD_MASK


def element(fmt, a_signed, b_signed, a_bytes, b_bytes, c_word):
    if fmt in ("E4M3", "E5M2"):
        return fp_element(a_bytes, b_bytes, c_word, fmt)
    return int_element(a_bytes, b_bytes, c_word, fmt, a_signed, b_signed), (False, False, False)


# TEXT
def row_hex(row_bytes):
    return bytes(reversed(row_bytes)).hex()


def words_row_hex(words):
    return "".join(f"{w:08x}" for w in reversed(words))


def parse_row(text):
    return list(reversed(bytes.fromhex(text)))


# STIMULUS
class Draw:
    def __init__(self, seed):
        self.rng = random.Random(seed)

    def pick(self, items):
        return self.rng.choice(items)

    def fp8_value_byte(self, fmt, exponent_low=0, exponent_high=None):
        """Finite nonzero-or-zero FP8 byte with a biased exponent in a range."""
        if fmt == "E4M3":
            high = 15 if exponent_high is None else exponent_high
            exponent = self.rng.randint(exponent_low, high)
            fraction = self.rng.randint(0, 6 if exponent == 15 else 7)
            return (self.rng.randint(0, 1) << 7) | (exponent << 3) | fraction
        high = 30 if exponent_high is None else exponent_high
        exponent = self.rng.randint(exponent_low, high)
        return (self.rng.randint(0, 1) << 7) | (exponent << 2) | self.rng.randint(0, 3)

    def fp8_byte(self, fmt, special_pct):
        roll = self.rng.randint(0, 99)
        if roll < special_pct:
            pool = E4M3_NAN if fmt == "E4M3" else E5M2_NAN + E5M2_INF + E5M2_INF
            return self.pick(pool)
        if roll < special_pct + 15:
            return self.pick((0x00, 0x80))
        if roll < special_pct + 30:
            return self.fp8_value_byte(fmt, 0, 0)
        if roll < special_pct + 40:
            top = 15 if fmt == "E4M3" else 30
            return self.fp8_value_byte(fmt, top, top)
        return self.fp8_value_byte(fmt)

    def fp32_word(self):
        roll = self.rng.randint(0, 99)
        sign = self.rng.randint(0, 1) << 31
        if roll < 8:
            return sign
        if roll < 16:
            return sign | self.rng.randint(1, 0x7FFFFF)
        if roll < 20:
            return sign | self.pick((0x00000001, 0x007FFFFF, 0x00800000, 0x00800001))
        if roll < 26:
            return sign | self.pick((FP32_MAX, FP32_MAX - 1, 0x7F000000))
        if roll < 29:
            return sign | POS_INF
        if roll < 32:
            return sign | 0x7F800000 | self.rng.randint(1, 0x7FFFFF)
        if roll < 60:
            return sign | (self.rng.randint(100, 160) << 23) | self.rng.randint(0, 0x7FFFFF)
        return self.rng.getrandbits(32)

    def sparse_row(self, fmt, lanes):
        row = [self.pick((0x00, 0x80)) if self.rng.randint(0, 3) == 0 else 0 for _ in range(ROW_BYTES)]
        for _ in range(lanes):
            row[self.rng.randrange(ROW_BYTES)] = self.fp8_value_byte(fmt)
        return row


def fp8_of(value, fmt):
    """FP8 byte that holds value exactly, found by search over the 256 codes."""
    for byte in range(256):
        kind, decoded = fp8_decode(byte, fmt)
        if kind == "num" and decoded == value and (value != 0 or byte == 0):
            return byte
    raise ValueError(f"{value} is not an {fmt} value")


def lowest_bit(value):
    """Largest power of two that divides a nonzero dyadic Fraction."""
    if value.denominator > 1:
        return Fraction(1, value.denominator)
    numerator = abs(value.numerator)
    return Fraction(numerator & -numerator)


def fp32_of(value):
    word, inexact, _ = fp32_round(Fraction(value))
    assert not inexact, value
    return word


def largest(fmt):
    return Fraction(448) if fmt == "E4M3" else Fraction(57344)


def smallest(fmt):
    return Fraction(1, 2 ** 9) if fmt == "E4M3" else Fraction(1, 2 ** 16)


# ELEMENT CASES
def special_mix_elements(fmt):
    """Every mix of product classes against every C class."""
    one = fp8_of(Fraction(1), fmt)
    minus_one = one | 0x80
    nan = E4M3_NAN[0] if fmt == "E4M3" else 0x7E
    product_sets = {
        "finite": [],
        "nan_input": [(nan, one)],
        "nan_times_zero": [(nan, 0x00)],
        "nan_times_nan": [(nan, nan | 0x80)],
    }
    if fmt == "E5M2":
        product_sets.update({
            "plus_inf": [(0x7C, one)],
            "minus_inf": [(0x7C, minus_one)],
            "inf_times_minus_inf": [(0x7C, 0xFC)],
            "both_inf": [(0x7C, one), (0xFC, one)],
            "inf_times_zero": [(0x7C, 0x00)],
            "minus_inf_times_minus_zero": [(0xFC, 0x80)],
            "inf_times_nan": [(0x7C, 0x7F)],
            "inf_times_nan_and_minus_inf": [(0x7C, 0x7F), (0xFC, one)],
            "inf_times_zero_and_nan": [(0x7C, 0x80), (0x7D, one)],
            "inf_times_subnormal": [(0xFC, 0x01)],
        })
    c_words = [0x00000000, 0x80000000, fp32_of(3), fp32_of(-5), POS_INF, NEG_INF, 0x7FC00000,
               0xFFC00001, 0x7F800001, 0xFFBFFFFF, 0x00000001, FP32_MAX | 0x80000000]
    cases = []
    for name, products in product_sets.items():
        for c_word in c_words:
            a = [one] * 4 + [0] * (ROW_BYTES - 4)
            b = [one, minus_one, one, one] + [0] * (ROW_BYTES - 4)
            for lane, (x, y) in enumerate(products):
                a[8 + lane * 9] = x
                b[8 + lane * 9] = y
            cases.append((f"{fmt.lower()}_mix_{name}", a, b, c_word))
    return cases


def zero_sign_elements(fmt, draw):
    """Exact zeros: every product sign pattern of zero products and of cancelling pairs."""
    big = fp8_of(largest(fmt), fmt)
    cases = []
    for c_word in (0x00000000, 0x80000000):
        for pattern in ("all_minus", "all_plus", "one_plus", "cancel", "cancel_minus_zeros"):
            if pattern == "all_minus":
                a = [0x00] * ROW_BYTES
                b = [0x80] * ROW_BYTES
                a[7] = 0x80
                b[7] = 0x00
            elif pattern == "all_plus":
                a = [0x80] * ROW_BYTES
                b = [0x80] * ROW_BYTES
            elif pattern == "one_plus":
                a = [0x80] * ROW_BYTES
                b = [0x00] * ROW_BYTES
                b[draw.rng.randrange(ROW_BYTES)] = 0x80
            elif pattern == "cancel":
                a = [big] * ROW_BYTES
                b = [big, big | 0x80] * 32
            else:
                a = [0x00] * ROW_BYTES
                b = [0x80] * ROW_BYTES
                a[3], b[3] = big, big
                a[40], b[40] = big, big | 0x80
            cases.append((f"{fmt.lower()}_zero_{pattern}", a, b, c_word))
    return cases


def tie_elements(fmt, draw, count):
    """Sums exactly half an FP32 unit from a representable value, and just off it."""
    cases = []
    exponent_top = 15 if fmt == "E4M3" else 30
    for n in range(count):
        a = [0] * ROW_BYTES
        b = [0] * ROW_BYTES
        a[n % ROW_BYTES] = draw.fp8_value_byte(fmt, 1, exponent_top) & 0x7F
        b[n % ROW_BYTES] = draw.fp8_value_byte(fmt, 1, exponent_top) & 0x7F
        product = fp8_decode(a[n % ROW_BYTES], fmt)[1] * fp8_decode(b[n % ROW_BYTES], fmt)[1]
        # C whose unit is twice the lowest set bit of the product puts the sum on a tie
        unit = 2 * lowest_bit(product)
        c_value = draw.rng.randint(1 << 23, (1 << 24) - 1) * unit
        if draw.rng.randint(0, 1):
            c_value = -c_value
        shape = n % 4
        if shape == 1:
            # a second product below the rounding point breaks the tie
            lane = (n + 17) % ROW_BYTES
            a[lane] = fp8_of(smallest(fmt), fmt) | (0x80 if draw.rng.randint(0, 1) else 0)
            b[lane] = fp8_of(smallest(fmt), fmt)
        elif shape == 2:
            # the product negated, so the tie lies below C
            a[n % ROW_BYTES] |= 0x80
        cases.append((f"{fmt.lower()}_tie_{shape}", a, b, fp32_of(c_value)))
    return cases


def boundary_elements(fmt, draw):
    """C at the FP32 overflow and subnormal boundaries, with sums that reach them."""
    big = fp8_of(largest(fmt), fmt)
    tiny = fp8_of(smallest(fmt), fmt)
    one = fp8_of(Fraction(1), fmt)
    cases = []
    rows = {
        "max_sum": ([big] * ROW_BYTES, [big] * ROW_BYTES),
        "max_minus_sum": ([big] * ROW_BYTES, [big | 0x80] * ROW_BYTES),
        "one_lsb": ([tiny] + [0] * 63, [tiny] + [0] * 63),
        "minus_one_lsb": ([tiny] + [0] * 63, [tiny | 0x80] + [0] * 63),
        "zero": ([0] * ROW_BYTES, [0x80] * ROW_BYTES),
        "cancel_to_one": ([big, big, one] + [0] * 61, [big, big | 0x80, one] + [0] * 61),
    }
    c_words = [FP32_MAX, FP32_MAX | 0x80000000, FP32_MAX - 1, 0x7F7FFFFE | 0x80000000,
               0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF, 0x00800000, 0x80800000,
               0x00400000, fp32_of(Fraction(1, 2 ** 126)), fp32_of(-Fraction(1, 2 ** 120))]
    for name, (a, b) in rows.items():
        for c_word in c_words:
            cases.append((f"{fmt.lower()}_edge_{name}", list(a), list(b), c_word))
    return cases


def binade_elements(fmt, draw, count):
    """C at a power of two, or one unit below it, against a sum near half a unit of the
    binade below or above, so the result crosses a binade edge or rounds back onto it."""
    low, high = (-9, 8) if fmt == "E4M3" else (-16, 15)
    tiny = fp8_of(smallest(fmt), fmt)
    cases = []
    for n in range(count):
        i = draw.rng.randint(low + 2, high)
        j = draw.rng.randint(low + 2, high)
        product_exponent = i + j
        a = [0] * ROW_BYTES
        b = [0] * ROW_BYTES
        a[n % 32] = fp8_of(Fraction(2) ** i, fmt)
        b[n % 32] = fp8_of(Fraction(2) ** j, fmt)
        shape = n % 6
        top = Fraction(2) ** (product_exponent + 25)
        if shape == 0:
            c_value = top  # minus the product is a tie that goes back to C
        elif shape == 1:
            c_value = top  # a tiny product more takes the tie down
            a[40], b[40] = tiny | 0x80, tiny
        elif shape == 2:
            c_value = top  # a tiny product less keeps it at C
            a[40], b[40] = tiny, tiny
        elif shape == 3:
            c_value = top / 2  # exact one unit below
        else:
            # one unit below the power of two, plus half a unit, rounds up across the edge
            c_value = top - Fraction(2) ** (product_exponent + 1)
            if shape == 5:
                a[40], b[40] = tiny | 0x80, tiny
        if shape <= 3:
            a[n % 32] |= 0x80
        if draw.rng.randint(0, 1):
            a[n % 32] ^= 0x80
            if a[40]:
                a[40] ^= 0x80
            c_value = -c_value
        cases.append((f"{fmt.lower()}_binade_{shape}", a, b, fp32_of(c_value)))
    return cases


def sticky_elements(fmt, draw, count):
    """A sum of a power of two and half a unit of the binade below or above it, against a C
    that lies wholly below the rounding point, so only the sign of C decides."""
    low, high = (-9, 8) if fmt == "E4M3" else (-16, 15)
    c_exponents = (-149, -140, -126, -100, -60, -59, -58, -50, -46, -45, -44, -41)
    cases = []
    for n in range(count):
        exponent = draw.rng.randint(2 * low + 25, 2 * high)
        half_unit = exponent - 25 if n % 2 == 0 else exponent - 24
        a = [0] * ROW_BYTES
        b = [0] * ROW_BYTES
        for lane, value in ((n % 16, exponent), (16 + n % 48, half_unit)):
            first = max(low, value - high)
            i = draw.rng.randint(first, min(high, value - low))
            a[lane] = fp8_of(Fraction(2) ** i, fmt)
            b[lane] = fp8_of(Fraction(2) ** (value - i), fmt)
        if n % 2 == 0:
            a[16 + n % 48] |= 0x80
        if n % 4 >= 2:
            a[n % 16] ^= 0x80
            a[16 + n % 48] ^= 0x80
        roll = draw.rng.randint(0, 5)
        if roll == 0:
            c_word = draw.pick((0x00000000, 0x80000000))
        else:
            c_value = Fraction(2) ** draw.pick(c_exponents)
            c_word = fp32_of(-c_value if draw.rng.randint(0, 1) else c_value)
        cases.append((f"{fmt.lower()}_sticky_{n % 4}", a, b, c_word))
    return cases


def random_fp_elements(fmt, draw, count):
    cases = []
    for n in range(count):
        kind = n % 4
        if kind == 0:
            a = [draw.fp8_byte(fmt, 3) for _ in range(ROW_BYTES)]
            b = [draw.fp8_byte(fmt, 3) for _ in range(ROW_BYTES)]
            c_word = draw.fp32_word()
        elif kind == 1:
            a = draw.sparse_row(fmt, draw.rng.randint(1, 4))
            b = draw.sparse_row(fmt, draw.rng.randint(1, 4))
            c_word = draw.fp32_word()
        elif kind == 2:
            # pairs of lanes that cancel, one lane left over
            a = [draw.fp8_value_byte(fmt) for _ in range(ROW_BYTES)]
            a[32:] = a[:32]
            b = [draw.fp8_value_byte(fmt) for _ in range(ROW_BYTES)]
            b[32:] = [x ^ 0x80 for x in b[:32]]
            b[draw.rng.randrange(32, 64)] = draw.fp8_value_byte(fmt, 0, 3)
            c_word = draw.fp32_word()
        else:
            a = [draw.fp8_value_byte(fmt) for _ in range(ROW_BYTES)]
            b = [draw.fp8_value_byte(fmt) for _ in range(ROW_BYTES)]
            c_word = draw.rng.getrandbits(32)
        cases.append((f"{fmt.lower()}_random_{kind}", a, b, c_word))
    return cases


def int_elements(fmt, draw, count):
    extremes = (0x00, 0x01, 0x7F, 0x80, 0x81, 0xFF, 0x88, 0x77, 0x8F, 0xF8)
    c_edges = (0x00000000, 0x7FFFFFFF, 0x80000000, 0xFFFFFFFF, 0x7FFFFFF0, 0x80000005)
    cases = []
    for n in range(count):
        if n % 3 == 0:
            a = [draw.rng.getrandbits(8) for _ in range(ROW_BYTES)]
            b = [draw.rng.getrandbits(8) for _ in range(ROW_BYTES)]
        elif n % 3 == 1:
            a = [draw.pick(extremes) for _ in range(ROW_BYTES)]
            b = [draw.pick(extremes) for _ in range(ROW_BYTES)]
        else:
            a = [draw.pick((0x80, 0x88, 0xFF))] * ROW_BYTES
            b = [draw.pick((0x80, 0x88, 0xFF))] * ROW_BYTES
        c_word = draw.pick(c_edges) if draw.rng.randint(0, 1) else draw.rng.getrandbits(32)
        signs = (n // 3) % 4
        cases.append((f"{fmt.lower()}_{n % 3}", a, b, c_word, signs >> 1, signs & 1))
    return cases


def element_cases(seed, count):
    draw = Draw(seed)
    out = []
    for fmt in ("E4M3", "E5M2"):
        fp_cases = special_mix_elements(fmt) + zero_sign_elements(fmt, draw)
        fp_cases += boundary_elements(fmt, draw) + tie_elements(fmt, draw, count // 4)
        fp_cases += binade_elements(fmt, draw, count // 4) + sticky_elements(fmt, draw, count // 4)
        fp_cases += random_fp_elements(fmt, draw, count)
        out += [(name, fmt, 0, 0, a, b, c) for name, a, b, c in fp_cases]
    for fmt in ("INT8", "INT4"):
        out += [(name, fmt, sa, sb, a, b, c)
                for name, a, b, c, sa, sb in int_elements(fmt, draw, count // 4)]
    return out


def write_elements(path, cases):
    lines = ["# Generated by dv/scripts/gen_num_cases.py",
             "# name fmt a_signed b_signed a b c expected nv of nx"]
    for name, fmt, a_signed, b_signed, a, b, c_word in cases:
        word, (nv, of, nx) = element(fmt, a_signed, b_signed, a, b, c_word)
        lines.append(f"{name} {fmt} {a_signed} {b_signed} {row_hex(a)} {row_hex(b)} "
                     f"{c_word:08x} {word:08x} {int(nv)} {int(of)} {int(nx)}")
    path.write_text("\n".join(lines) + "\n")


# TILE CASES
def tile_expected(fmt, a_signed, b_signed, a_rows, b_rows, c_rows):
    d_rows = []
    flags = [False, False, False]
    for i in range(ROWS):
        row = []
        for j in range(ROWS):
            word, element_flags = element(fmt, a_signed, b_signed, a_rows[i], b_rows[j],
                                          c_rows[i][j])
            row.append(word)
            flags = [x or y for x, y in zip(flags, element_flags)]
        d_rows.append(row)
    return d_rows, flags


def tile_case(lines, name, fmt, a_signed, b_signed, a_rows, b_rows, c_rows):
    d_rows, (nv, of, nx) = tile_expected(fmt, a_signed, b_signed, a_rows, b_rows, c_rows)
    lines.append(f"case {name} {fmt} {a_signed} {b_signed}")
    for key, rows in (("a", a_rows), ("b", b_rows)):
        for r in range(ROWS):
            lines.append(f"{key} {r} {row_hex(rows[r])}")
    for key, rows in (("c", c_rows), ("d", d_rows)):
        for r in range(ROWS):
            lines.append(f"{key} {r} {words_row_hex(rows[r])}")
    lines.append(f"flags {int(nv)} {int(of)} {int(nx)}")
    lines.append("")


def mma_cases(seed):
    """Whole-tile corner cases: every A row against every B row, with a C word per pair."""
    draw = Draw(seed + 1)
    lines = []
    for fmt in ("E4M3", "E5M2"):
        name = fmt.lower()
        one = fp8_of(Fraction(1), fmt)
        big = fp8_of(largest(fmt), fmt)
        tiny = fp8_of(smallest(fmt), fmt)
        nan = E4M3_NAN[0] if fmt == "E4M3" else 0x7E

        # rows of one class each, so the 16 x 16 outputs cross every pair of classes
        a_rows = [[0] * ROW_BYTES for _ in range(ROWS)]
        a_rows[0] = [big] * ROW_BYTES
        a_rows[1] = [big | 0x80] * ROW_BYTES
        a_rows[2] = [big, big | 0x80] * 32
        a_rows[3] = [tiny] + [0] * 63
        a_rows[4] = [0x80] * ROW_BYTES
        a_rows[5] = [0x00] * ROW_BYTES
        a_rows[6] = [one] * ROW_BYTES
        a_rows[7] = [nan] + [one] * 63
        a_rows[8] = [0x7C if fmt == "E5M2" else big] + [0] * 63
        a_rows[9] = [0xFC if fmt == "E5M2" else big | 0x80] + [one] * 63
        for r in range(10, ROWS):
            a_rows[r] = [draw.fp8_byte(fmt, 2) for _ in range(ROW_BYTES)]
        b_rows = [list(row) for row in a_rows]
        b_rows[2] = [big] * ROW_BYTES
        b_rows[4] = [0x00] * ROW_BYTES
        b_rows[5] = [0x80] * ROW_BYTES
        for r in range(10, ROWS):
            b_rows[r] = [draw.fp8_byte(fmt, 2) for _ in range(ROW_BYTES)]
        c_pool = [0x00000000, 0x80000000, FP32_MAX, FP32_MAX | 0x80000000, POS_INF, NEG_INF,
                  0x7FC00000, 0x7F800001, 0x00000001, 0x807FFFFF, 0x00800000, fp32_of(2 ** 24),
                  fp32_of(-(2 ** 30)), fp32_of(Fraction(1, 2 ** 30)), 0x3F800000, 0xBF800001]
        c_rows = [[c_pool[(i + 3 * j) % len(c_pool)] for j in range(ROWS)] for i in range(ROWS)]
        tile_case(lines, f"num_{name}_class_cross", fmt, 1, 0, a_rows, b_rows, c_rows)

        # S is 1 in every output, or 1 plus or minus the smallest product where an A row with
        # the smallest value meets an odd B row, against C of 2^24 plus an even offset
        a_rows = [[one, 0] + [0] * 62 for _ in range(ROWS)]
        b_rows = [[one, 0] + [0] * 62 for _ in range(ROWS)]
        for r in range(ROWS):
            if r % 4 >= 2:
                a_rows[r][1] = tiny | (0x80 if r % 8 >= 4 else 0)
            if r % 2:
                b_rows[r][1] = tiny
        c_rows = []
        for i in range(ROWS):
            row = []
            for j in range(ROWS):
                value = Fraction((1 << 24) + 2 * ((i + j) % 4))
                row.append(fp32_of(value if (i // 2 + j // 2) % 2 == 0 else -value))
            c_rows.append(row)
        tile_case(lines, f"num_{name}_ties", fmt, 0, 0, a_rows, b_rows, c_rows)

        # S is plus or minus 2^e, with or without a tiny product, against C at a power of two
        # of the other sign or one unit below a power of two of the same sign
        low, high = (-9, 8) if fmt == "E4M3" else (-16, 15)
        a_rows = []
        for i in range(ROWS):
            row = [one | (0x80 if i % 2 else 0), [0, tiny | 0x80, tiny][(i // 2) % 3]] + [0] * 62
            a_rows.append(row)
        exponents = [low + 2 + (j * (high - low - 2)) // (ROWS - 1) for j in range(ROWS)]
        b_rows = [[fp8_of(Fraction(2) ** e, fmt), tiny] + [0] * 62 for e in exponents]
        c_rows = []
        for i in range(ROWS):
            sign = -1 if i % 2 else 1
            row = []
            for j, e in enumerate(exponents):
                shape = (i + j) % 3
                if shape == 0:
                    value = -sign * Fraction(2) ** (e + 25)
                elif shape == 1:
                    value = -sign * Fraction(2) ** (e + 24)
                else:
                    value = sign * (Fraction(2) ** (e + 25) - Fraction(2) ** (e + 1))
                row.append(fp32_of(value))
            c_rows.append(row)
        tile_case(lines, f"num_{name}_binade", fmt, 1, 1, a_rows, b_rows, c_rows)

        # S is 2^k plus or minus half a unit of the binade below or above 2^k, against C
        # words that lie wholly below the rounding point
        a_rows = []
        for i in range(ROWS):
            x = 3 + i % 6
            lane0 = fp8_of(Fraction(2) ** x, fmt) | (0x80 if i % 4 >= 2 else 0)
            lane1 = fp8_of(Fraction(2) ** (x - 12), fmt) | (0x80 if i % 2 else 0)
            a_rows.append([lane0, lane1] + [0] * 62)
        b_rows = []
        for j in range(ROWS):
            y = 4 + j % 5
            b_rows.append([fp8_of(Fraction(2) ** y, fmt),
                           fp8_of(Fraction(2) ** (y - 13 + (j // 8)), fmt)] + [0] * 62)
        c_tiny = [0x00000000, 0x80000000, 0x00000001, 0x80000001, fp32_of(Fraction(1, 2 ** 100)),
                  fp32_of(-Fraction(1, 2 ** 100)), fp32_of(Fraction(1, 2 ** 46)),
                  fp32_of(-Fraction(1, 2 ** 46)), fp32_of(Fraction(1, 2 ** 60)),
                  fp32_of(-Fraction(1, 2 ** 60)), 0x00800000, 0x80800000]
        c_rows = [[c_tiny[(i * 5 + j) % len(c_tiny)] for j in range(ROWS)] for i in range(ROWS)]
        tile_case(lines, f"num_{name}_sticky", fmt, 0, 1, a_rows, b_rows, c_rows)

        # sparse random tiles against C by class
        for n in range(3):
            a_rows = [draw.sparse_row(fmt, draw.rng.randint(1, 3)) for _ in range(ROWS)]
            b_rows = [draw.sparse_row(fmt, draw.rng.randint(1, 3)) for _ in range(ROWS)]
            c_rows = [[draw.fp32_word() for _ in range(ROWS)] for _ in range(ROWS)]
            tile_case(lines, f"num_{name}_sparse_{n}", fmt, n & 1, 1, a_rows, b_rows, c_rows)

        # dense random tiles with special bytes
        a_rows = [[draw.fp8_byte(fmt, 3) for _ in range(ROW_BYTES)] for _ in range(ROWS)]
        b_rows = [[draw.fp8_byte(fmt, 3) for _ in range(ROW_BYTES)] for _ in range(ROWS)]
        c_rows = [[draw.fp32_word() for _ in range(ROWS)] for _ in range(ROWS)]
        tile_case(lines, f"num_{name}_dense", fmt, 1, 1, a_rows, b_rows, c_rows)

    for fmt in ("INT8", "INT4"):
        name = fmt.lower()
        extremes = (0x80, 0x7F, 0xFF, 0x00, 0x88, 0x77, 0x8F, 0xF8, 0x01, 0x81)
        for signs in range(4):
            a_rows = [[draw.pick(extremes)] * ROW_BYTES if r < 4 else
                      [draw.pick(extremes) for _ in range(ROW_BYTES)] for r in range(ROWS)]
            b_rows = [[draw.pick(extremes)] * ROW_BYTES if r < 4 else
                      [draw.pick(extremes) for _ in range(ROW_BYTES)] for r in range(ROWS)]
            c_rows = [[draw.pick((0x7FFFFFFF, 0x80000000, 0xFFFFFFFF, 0x00000000))
                       for _ in range(ROWS)] for _ in range(ROWS)]
            tile_case(lines, f"num_{name}_extremes_{signs}", fmt, signs >> 1, signs & 1,
                      a_rows, b_rows, c_rows)
    return lines


def element_tiles(seed, count):
    """Tiles whose diagonal holds drawn element cases, with every other output crossing the
    A row of one case with the B row and C word of another."""
    draw = Draw(seed + 2)
    lines = []
    for n in range(count):
        fmt = ("E4M3", "E5M2")[n % 2]
        pool = special_mix_elements(fmt) + zero_sign_elements(fmt, draw)
        pool += boundary_elements(fmt, draw) + tie_elements(fmt, draw, 32)
        pool += binade_elements(fmt, draw, 32) + sticky_elements(fmt, draw, 32)
        pool += random_fp_elements(fmt, draw, 32)
        picks = [draw.pick(pool) for _ in range(ROWS)]
        a_rows = [list(pick[1]) for pick in picks]
        b_rows = [list(pick[2]) for pick in picks]
        c_rows = [[picks[(i + j) % ROWS][3] if i != j else picks[i][3] for j in range(ROWS)]
                  for i in range(ROWS)]
        tile_case(lines, f"num_{fmt.lower()}_elements_{n}", fmt, 1, 0, a_rows, b_rows, c_rows)
    return lines


# SELF CHECK AGAINST THE OTHER VECTOR FILES
def check_case_file(path):
    """Recomputes every case of a vector file and returns the number of disagreements."""
    bad = 0
    cases = 0
    current = None
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        if fields[0] == "case":
            current = {"name": fields[1], "fmt": fields[2], "a_signed": int(fields[3]),
                       "b_signed": int(fields[4]), "a": {}, "b": {}, "c": {}, "d": {}}
        elif fields[0] in "abcd":
            current[fields[0]][int(fields[1])] = fields[2]
        elif fields[0] == "flags":
            cases += 1
            a_rows = [parse_row(current["a"][r]) for r in range(ROWS)]
            b_rows = [parse_row(current["b"][r]) for r in range(ROWS)]
            c_rows = [words_of(current["c"][r]) for r in range(ROWS)]
            d_rows = [words_of(current["d"][r]) for r in range(ROWS)]
            seen, flags = tile_expected(current["fmt"], current["a_signed"], current["b_signed"],
                                        a_rows, b_rows, c_rows)
            want_flags = [bool(int(x)) for x in fields[1:4]]
            if seen != d_rows or flags != want_flags:
                bad += 1
                print(f"{path.name}: {current['name']} disagrees")
    return cases, bad


def words_of(text):
    data = parse_row(text)
    return [int.from_bytes(bytes(data[4 * j:4 * j + 4]), "little") for j in range(ROWS)]


def main():
    root = pathlib.Path(__file__).resolve().parents[1]
    parser = argparse.ArgumentParser(description="Write the arithmetic vectors of the num tests.")
    parser.add_argument("--out", default=str(root / "tests" / "cases"))
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--count", type=int, default=400, help="random FP elements per format")
    parser.add_argument("--elements-only", action="store_true")
    parser.add_argument("--tiles", type=int, default=8, help="tiles of drawn element cases")
    parser.add_argument("--check", nargs="*", metavar="FILE",
                        help="recompute the cases of these vector files instead")
    args = parser.parse_args()

    if args.check is not None:
        failed = 0
        for name in args.check:
            cases, bad = check_case_file(pathlib.Path(name))
            print(f"{name}: {cases} cases, {bad} disagree")
            failed += bad
        return 1 if failed else 0

    out_dir = pathlib.Path(args.out)
    out_dir.mkdir(parents=True, exist_ok=True)
    write_elements(out_dir / "num_elements.txt", element_cases(args.seed, args.count))
    if not args.elements_only:
        text = ["# Generated by dv/scripts/gen_num_cases.py", ""] + mma_cases(args.seed)
        text += element_tiles(args.seed, args.tiles)
        (out_dir / "num_mma.txt").write_text("\n".join(text))
    return 0


if __name__ == "__main__":
    sys.exit(main())
