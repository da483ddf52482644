#!/usr/bin/env python3
import argparse
import random
import struct
from collections import Counter
from fractions import Fraction
from pathlib import Path

import ml_dtypes
import numpy as np

E4M3, E5M2 = 0, 1
FP8_TYPES = (ml_dtypes.float8_e4m3fn, ml_dtypes.float8_e5m2)
BLOCK = 16
G_MAX = 8
ELEM_UNIT = 16  # every FP8 value is an integer multiple of 2^-16
WINDOW_LSB = 32  # every product is an integer multiple of 2^-32
FP32_INF = 0x7F800000
E4M3_ONE = 0x38
TARGET_BITS = 32  # the largest E5M2 element is 7 x 2^29 units
BLOCK_MAGIC = 0x514B0001
LANE_MAGIC = 0x514C0001
ACC_W = 72

# Roundings met, for the summary and the coverage checks at the end
events = Counter()


# FP8
def fp8_units(byte, fmt):
    value = float(np.array([byte], dtype=np.uint8).view(FP8_TYPES[fmt])[0])
    if not np.isfinite(value):
        return None
    units = Fraction(value) * (1 << ELEM_UNIT)
    assert units.denominator == 1
    return int(units)


UNITS = [[fp8_units(b, fmt) for b in range(256)] for fmt in (E4M3, E5M2)]
FINITE = [[b for b in range(256) if UNITS[fmt][b] is not None] for fmt in (E4M3, E5M2)]
NONFINITE = [[b for b in range(256) if UNITS[fmt][b] is None] for fmt in (E4M3, E5M2)]
MAX_BYTE = (0x7E, 0x7B)
MIN_SUB_BYTE = (0x01, 0x01)


# FP32
def floor_log2(a):
    e = a.numerator.bit_length() - a.denominator.bit_length()
    return e - 1 if a < Fraction(2) ** e else e


def fp32_bits_of_exact(value):
    return struct.unpack("<I", struct.pack("<f", float(value)))[0]


def fp32_value(bits):
    sign = -1 if bits >> 31 else 1
    exp = (bits >> 23) & 0xFF
    frac = bits & 0x7FFFFF
    assert exp != 0xFF
    if exp == 0:
        return sign * Fraction(frac) * Fraction(2) ** -149
    return sign * Fraction(frac | 1 << 23) * Fraction(2) ** (exp - 150)


def rne_fp32(x, zero_sign, tag):
    """Bits of x rounded to FP32, ties to even, subnormals kept, overflow to infinity."""
    sign = 1 if x < 0 else 0
    if x == 0:
        return zero_sign << 31
    a = abs(x)
    quantum = Fraction(2) ** (max(floor_log2(a), -126) - 23)
    steps = a / quantum
    whole = steps.numerator // steps.denominator
    rest = steps - whole
    if rest == Fraction(1, 2):
        events[f"{tag} tie {'up' if whole & 1 else 'even'}"] += 1
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and whole & 1):
        whole += 1
    value = whole * quantum
    if value >= Fraction(2) ** 128:
        events[f"{tag} overflow{' by rounding' if a < Fraction(2) ** 128 else ''}"] += 1
        return sign << 31 | FP32_INF
    if value == 0:
        events[f"{tag} underflow to zero"] += 1
        return sign << 31
    if value < Fraction(2) ** -126:
        events[f"{tag} subnormal"] += 1
    return sign << 31 | fp32_bits_of_exact(value)


def score_t(window_sum, scale_bits):
    """t from the exact sum in units of 2^-32."""
    s_bits = rne_fp32(Fraction(window_sum, 1 << WINDOW_LSB), 0, "s")
    if window_sum == 0:
        events["s zero"] += 1
    s = fp32_value(s_bits)
    scale = fp32_value(scale_bits)
    zero_sign = (s_bits >> 31) ^ (scale_bits >> 31)
    return rne_fp32(s * scale, zero_sign, "t")


# CASES
class Command:
    def __init__(self, g, d128, q_fmt, k_fmt, scale_bits):
        self.g = g
        self.d128 = d128
        self.d = 128 if d128 else 64
        self.q_fmt = q_fmt
        self.k_fmt = k_fmt
        self.scale_bits = scale_bits
        self.q = [[0] * self.d for _ in range(G_MAX)]
        self.blocks = []

    def add_block(self, k_rows, mask=0xFFFF):
        self.blocks.append({"k": k_rows, "mask": mask})


def random_row(rng, fmt, length, span=None):
    pool = FINITE[fmt] if span is None else span
    return [rng.choice(pool) for _ in range(length)]


def window_sum(cmd, q_row, k_row):
    total = 0
    for q, k in zip(q_row, k_row):
        qu = UNITS[cmd.q_fmt][q]
        ku = UNITS[cmd.k_fmt][k]
        if qu is not None and ku is not None:
            total += qu * ku
    return total


def e5m2_terms(units):
    """E5M2 bytes whose exact sum is units x 2^-16."""
    sign = 0x80 if units < 0 else 0
    rest = abs(units)
    terms = []
    while rest:
        shift = max(rest.bit_length() - 3, 0)
        sig = rest >> shift
        rest -= sig << shift
        if sig < 4:
            assert shift == 0
            terms.append(sign | sig)
        else:
            assert shift <= 29
            terms.append(sign | (shift + 1) << 2 | (sig - 4))
    return terms


def crafted_command(targets, scale_bits, length=16):
    """Q row g holds 1.0 over elements 16g..16g+15, so score (g, j) sums K row j there."""
    cmd = Command(G_MAX, True, E4M3, E5M2, scale_bits)
    for g in range(G_MAX):
        for i in range(length):
            cmd.q[g][length * g + i] = E4M3_ONE
    k_rows = [[0] * 128 for _ in range(BLOCK)]
    for g in range(G_MAX):
        for j in range(BLOCK):
            parts = targets[g][j]
            terms = []
            for part in parts:
                terms += e5m2_terms(part)
            assert len(terms) <= length, (parts, terms)
            for i, byte in enumerate(terms):
                k_rows[j][length * g + i] = byte
    cmd.add_block(k_rows)
    return cmd


def top_bit_value(rng, bits):
    return rng.getrandbits(bits - 1) | 1 << (bits - 1)


def s_tie_targets(rng):
    targets = []
    for g in range(G_MAX):
        row = []
        for j in range(BLOCK):
            kind = (g * BLOCK + j) % 8
            sig = top_bit_value(rng, 24)
            low = rng.randrange(0, TARGET_BITS - 24)
            tie = (sig << (low + 1)) | (1 << low)
            if kind == 0:
                row.append([(sig & ~1) << (low + 1) | 1 << low])
            elif kind == 1:
                row.append([(sig | 1) << (low + 1) | 1 << low])
            elif kind == 2:
                row.append([tie + 1])
            elif kind == 3:
                row.append([-tie])
            elif kind == 4:
                row.append([tie - 1 if low else tie * 2 - 1])
            elif kind == 5:
                x = top_bit_value(rng, 20) << rng.randrange(0, TARGET_BITS - 20)
                row.append([x, -x])
            elif kind == 6:
                x = top_bit_value(rng, 6) << (TARGET_BITS - 6)
                row.append([x, -x + (1 << rng.randrange(0, 8))])
            else:
                row.append([top_bit_value(rng, rng.randrange(1, TARGET_BITS + 1)) *
                            rng.choice((1, -1))])
        targets.append(row)
    return targets


def tie_significand(rng, sig_b):
    """A 24-bit significand m whose product with sig_b ends exactly half way."""
    zeros = (sig_b & -sig_b).bit_length() - 1
    odd = sig_b >> zeros
    while True:
        lead = rng.getrandbits(1)
        modulus = 1 << (23 + lead - zeros)
        base = (1 << (22 + lead - zeros)) * pow(odd, -1, modulus) % modulus
        m = base + modulus * rng.randrange(0, (1 << 24) // modulus + 1)
        if 1 << 23 <= m < 1 << 24 and (m * sig_b) >> 47 == lead:
            return m


def t_tie_targets(rng, scale_bits):
    sig_b = (scale_bits & 0x7FFFFF) | 1 << 23
    targets = []
    for g in range(G_MAX):
        row = []
        for j in range(BLOCK):
            shift = rng.randrange(0, TARGET_BITS - 23)
            if (g * BLOCK + j) % 4 == 3:
                m = top_bit_value(rng, 24)
            else:
                m = tie_significand(rng, sig_b)
            row.append([(m << shift) * rng.choice((1, -1))])
        targets.append(row)
    return targets


def edge_targets(rng, scale_bits, t_low, t_high):
    """Exact s values whose products with the scale fall in [t_low, t_high)."""
    scale = abs(fp32_value(scale_bits))
    targets = []
    for g in range(G_MAX):
        row = []
        for j in range(BLOCK):
            while True:
                exp = rng.randrange(floor_log2(t_low), floor_log2(t_high) + 1)
                goal = Fraction(2) ** exp * (1 + Fraction(rng.getrandbits(20), 1 << 20))
                if not t_low <= goal < t_high:
                    continue
                units = goal / scale * (1 << ELEM_UNIT)
                exact = units.numerator // units.denominator
                if exact <= 0:
                    continue
                trim = max(exact.bit_length() - 24, 0)
                exact = (exact >> trim) << trim
                if rng.random() < 0.5:
                    exact += 1 << trim
                if exact.bit_length() <= TARGET_BITS:
                    break
            row.append([exact * rng.choice((1, -1))])
        targets.append(row)
    return targets


def overflow_scale(rng):
    """A scale near 2^113 and a significand m for which s x scale rounds up to 2^128."""
    while True:
        sig_b = rng.getrandbits(23) | 1 << 23
        m = -(-((1 << 47) - (1 << 22)) // sig_b)
        if m * sig_b < 1 << 47 and m < 1 << 24:
            return 0x78000000 | (sig_b & 0x7FFFFF), m


def overflow_targets(rng, scale_bits, m):
    limit = Fraction(2) ** 128
    targets = edge_targets(rng, scale_bits, limit * Fraction(1023, 1024),
                           limit * Fraction(1025, 1024))
    # s = m x 2^-9 puts the product's leading bit just below 2^128.
    for g in range(G_MAX):
        for j in range(0, BLOCK, 4):
            step = (g + j) % 3
            targets[g][j] = [((m - step) << 7) * rng.choice((1, -1))]
    return targets


def fill_stale(rng, cmd):
    """Garbage in the Q rows that the walker never sends, which no result may depend on."""
    for g in range(cmd.g, G_MAX):
        cmd.q[g] = [rng.randrange(256) for _ in range(cmd.d)]


def random_command(rng, q_fmt, k_fmt, d128, g, blocks, scale_bits, masks=None):
    cmd = Command(g, d128, q_fmt, k_fmt, scale_bits)
    for row in range(g):
        cmd.q[row] = random_row(rng, q_fmt, cmd.d)
    fill_stale(rng, cmd)
    for b in range(blocks):
        k_rows = [random_row(rng, k_fmt, cmd.d) for _ in range(BLOCK)]
        cmd.add_block(k_rows, masks[b] if masks else 0xFFFF)
    return cmd


def extreme_command(rng, fmt, d128, scale_bits):
    """Maximum and minimum subnormal elements, with every sign pattern."""
    cmd = Command(G_MAX, d128, fmt, fmt, scale_bits)
    top, low = MAX_BYTE[fmt], MIN_SUB_BYTE[fmt]
    patterns = [
        lambda i: top,
        lambda i: top | 0x80,
        lambda i: low,
        lambda i: low | 0x80,
        lambda i: top if i % 2 else top | 0x80,
        lambda i: top if i < 4 else low,
        lambda i: low if i % 3 else top | 0x80,
        lambda i: rng.choice((top, low, top | 0x80, 0)),
    ]
    for g in range(G_MAX):
        cmd.q[g] = [patterns[g](i) for i in range(cmd.d)]
    k_rows = []
    for j in range(BLOCK):
        pattern = patterns[j % 8]
        row = [pattern(i) for i in range(cmd.d)]
        if j >= 8:
            row = [b ^ 0x80 if i % 5 == 0 else b for i, b in enumerate(row)]
        k_rows.append(row)
    cmd.add_block(k_rows)
    return cmd


def fp32_random(rng, exp_low, exp_high):
    sign = rng.getrandbits(1)
    return sign << 31 | rng.randrange(exp_low, exp_high + 1) << 23 | rng.getrandbits(23)


def build_commands(rng):
    cmds = []
    scale_one = 0x3F800000

    # Formats, D, G and several blocks back to back
    cmds.append(random_command(rng, E4M3, E4M3, True, 8, 3, 0x3E000000))
    cmds.append(random_command(rng, E5M2, E5M2, False, 8, 3, fp32_random(rng, 100, 130)))
    cmds.append(random_command(rng, E4M3, E5M2, True, 5, 2, fp32_random(rng, 90, 140)))
    cmds.append(random_command(rng, E5M2, E4M3, False, 3, 2, fp32_random(rng, 110, 125)))

    # Extremes of both formats at both D
    cmds.append(extreme_command(rng, E5M2, True, 0x35800000))
    cmds.append(extreme_command(rng, E4M3, True, scale_one))
    cmds.append(extreme_command(rng, E5M2, False, 0xBF800000))
    cmds.append(extreme_command(rng, E4M3, False, 0x3D000000))

    # NaN and infinity in Q (rows below and above G) and in masked and unmasked K rows
    cmd = random_command(rng, E4M3, E4M3, False, 8, 3, 0x3E800000,
                         masks=[0xFFE0, 0xFFFF, 0x01FF])
    cmd.q[1][7] = 0x7F
    cmd.q[6][63] = 0xFF
    cmd.blocks[0]["k"][2][5] = 0x7F  # masked
    cmd.blocks[1]["k"][9][40] = 0xFF
    cmd.blocks[2]["k"][12][0] = 0x7F  # masked
    cmds.append(cmd)
    cmd = random_command(rng, E5M2, E5M2, True, 8, 2, 0x3F000000, masks=[0xFFFF, 0x7FFF])
    cmd.q[0][100] = 0x7C
    cmd.q[3][5] = 0xFE
    cmd.blocks[0]["k"][3][127] = 0xFC  # second half of the token
    cmd.blocks[1]["k"][15][10] = 0x7D  # masked
    cmds.append(cmd)
    # Same bank as the command two back: rows at and above G held NaN there
    cmd = random_command(rng, E4M3, E5M2, False, 3, 1, 0x3F800000, masks=[0x0FF0])
    cmd.q[5] = [0x7F] * 64
    cmds.append(cmd)
    cmd = random_command(rng, E5M2, E4M3, True, 2, 1, 0x3F800000, masks=[0x0001])
    cmd.q[1][0] = 0xFF
    cmd.blocks[0]["k"][1][3] = 0x7F  # masked
    cmd.blocks[0]["k"][0][64] = 0x7F
    cmds.append(cmd)

    # Crafted sums: ties and cancellation of s, ties, overflow and subnormals of t
    cmds.append(crafted_command(s_tie_targets(rng), scale_one))
    cmds.append(crafted_command(s_tie_targets(rng), 0xBF800000))
    cmds.append(crafted_command(t_tie_targets(rng, 0x3FC00000), 0x3FC00000))
    scale = fp32_random(rng, 100, 140) & 0x7FFFF800 | 0x800
    cmds.append(crafted_command(t_tie_targets(rng, scale), scale))
    big, m = overflow_scale(rng)
    cmds.append(crafted_command(overflow_targets(rng, big, m), big))
    tiny = 0x00000100
    cmds.append(crafted_command(edge_targets(rng, tiny, Fraction(2) ** -151,
                                             Fraction(2) ** -125), tiny))
    sub_scale = rng.getrandbits(22) | 1
    cmds.append(crafted_command(edge_targets(rng, sub_scale, Fraction(2) ** -152,
                                             Fraction(2) ** -124), sub_scale))
    cmds.append(crafted_command(s_tie_targets(rng), 0x80000000))

    # More blocks of mixed shapes
    cmds.append(random_command(rng, E5M2, E5M2, True, 7, 2, fp32_random(rng, 120, 130),
                               masks=[0xFFF8, 0x003F]))
    cmds.append(random_command(rng, E4M3, E4M3, False, 1, 2, fp32_random(rng, 1, 10)))
    cmds.append(random_command(rng, E4M3, E5M2, False, 8, 1, 0x00000000))
    return cmds


def expected_block(cmd, block):
    t = []
    for g in range(cmd.g):
        for j in range(BLOCK):
            t.append(score_t(window_sum(cmd, cmd.q[g], block["k"][j]), cmd.scale_bits))
    q_nan = 0
    for g in range(cmd.g):
        if any(UNITS[cmd.q_fmt][b] is None for b in cmd.q[g]):
            q_nan |= 1 << g
    k_nan = any(
        block["mask"] >> j & 1 and any(UNITS[cmd.k_fmt][b] is None for b in block["k"][j])
        for j in range(BLOCK))
    return t, q_nan, int(k_nan)


def words_le(data):
    return [int.from_bytes(bytes(data[i:i + 4]), "little") for i in range(0, len(data), 4)]


HEADER = "// Generated by dv/att_scripts/gen_qk_cases.py, do not edit.\n"


def write_blocks(path, cmds):
    lines = [f"{BLOCK_MAGIC:08x}", f"{len(cmds):08x}",
             f"{sum(len(c.blocks) for c in cmds):08x}"]
    for index, cmd in enumerate(cmds):
        lines.append(f"// command {index}")
        lines.append(f"{cmd.g | cmd.d128 << 4 | cmd.q_fmt << 5 | cmd.k_fmt << 6:08x}")
        lines.append(f"{cmd.scale_bits:08x}")
        for g in range(G_MAX):
            lines += [f"{w:08x}" for w in words_le(cmd.q[g])]
    for index, cmd in enumerate(cmds):
        for number, block in enumerate(cmd.blocks):
            first = number == 0
            last = number == len(cmd.blocks) - 1
            t, q_nan, k_nan = expected_block(cmd, block)
            lines.append(f"// command {index} block {number}")
            lines.append(f"{index | block['mask'] << 8 | first << 24 | last << 25:08x}")
            for j in range(BLOCK):
                lines += [f"{w:08x}" for w in words_le(block["k"][j])]
            lines.append(f"{q_nan | k_nan << 8:08x}")
            lines += [f"{w:08x}" for w in t]
    path.write_text(HEADER + "\n".join(lines) + "\n")


# LANE VECTORS
def lane_vectors(rng, count):
    top = 128 * (57344 << ELEM_UNIT) ** 2
    vectors = []
    for n in range(count):
        kind = n % 6
        if kind == 0:
            value = rng.randrange(-top, top + 1)
        elif kind == 1:
            value = top_bit_value(rng, rng.randrange(1, 71)) * rng.choice((1, -1))
        elif kind == 2:
            sig = top_bit_value(rng, 24)
            low = rng.randrange(0, 46)
            value = (sig << (low + 1) | 1 << low) * rng.choice((1, -1))
        elif kind == 3:
            value = rng.choice((0, top, -top, 1, -1, 0))
        elif kind == 4:
            value = (top_bit_value(rng, 24) << rng.randrange(0, 47)) * rng.choice((1, -1))
        else:
            value = rng.randrange(-(1 << 40), 1 << 40)
        kind = n % 7
        if kind == 0:
            scale = fp32_random(rng, 1, 254)
        elif kind == 1:
            scale = rng.getrandbits(1) << 31 | rng.getrandbits(23)
        elif kind == 2:
            scale = fp32_random(rng, 220, 254)
        elif kind == 3:
            scale = fp32_random(rng, 1, 40)
        elif kind == 4:
            scale = rng.choice((0, 0x80000000, 0x3F800000, 0x7F7FFFFF, 0x00000001, 0x80800000))
        else:
            scale = fp32_random(rng, 100, 150)
        carry = rng.getrandbits(ACC_W)
        total = value % (1 << ACC_W)
        vectors.append(((total - carry) % (1 << ACC_W), carry, scale, score_t(value, scale)))
    return vectors


def write_lane(path, vectors):
    lines = [f"{LANE_MAGIC:08x}", f"{len(vectors):08x}"]
    for sum_word, carry, scale, t in vectors:
        for value in (sum_word, carry):
            lines += [f"{value >> 64:08x}", f"{value >> 32 & 0xFFFFFFFF:08x}",
                      f"{value & 0xFFFFFFFF:08x}"]
        lines += [f"{scale:08x}", f"{t:08x}"]
    path.write_text(HEADER + "\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description="Score path vectors of the attention engine.")
    parser.add_argument("--out", default="dv/att_tests/cases")
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--lane-count", type=int, default=700)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    cmds = build_commands(rng)
    write_blocks(out / "qk_blocks.hex", cmds)
    block_events = dict(events)
    events.clear()
    write_lane(out / "qk_lane.hex", lane_vectors(rng, args.lane_count))

    needed = ["s tie even", "s tie up", "s zero", "t tie even", "t tie up", "t overflow",
              "t overflow by rounding", "t subnormal", "t underflow to zero"]
    missing = [name for name in needed if block_events.get(name, 0) == 0]
    for name in sorted(block_events):
        print(f"blocks: {name}: {block_events[name]}")
    for name in sorted(events):
        print(f"lane: {name}: {events[name]}")
    if missing:
        raise SystemExit(f"blocks miss {', '.join(missing)}")


if __name__ == "__main__":
    main()
