#!/usr/bin/env python3
"""Write the softmax unit vectors dv/att_tests/cases/smx_*.hex from exact arithmetic."""

import argparse
import math
import random
import struct
from collections import Counter
from decimal import Decimal, localcontext
from fractions import Fraction

ROWS = 8
TOKENS = 16
ENTRIES = 1024
GRID = 1024
P_ZERO_N = 17
CEIL_EMPTY = -32767  # block maximum of a block with no token
RANGE_LIMIT = 1 << 15
RECORD_TAG = 0xB
END_WORD = 0xE0000000
FILES = ("table", "round", "range", "mask", "rescale", "ltie", "random")

# RECORD LAYOUT
# One 32-bit word per line, one record per block in issue order, and END_WORD at the end.
#   header: [31:28] RECORD_TAG, [27:20] idle cycles before the block, [19:16] G,
#           [15:8] q_nan per row, [4] k_nan, [3] last, [2] first, [1] d128, [0] bank
#   mask:   [15:0] token mask, [23:16] rows whose weights and rescale are checked,
#           [31:24] rows whose final l is checked (last blocks only)
#   t[row][token], 128 words, row-major
#   rescale[row], 8 words
#   p[row][token], 128 words
#   l[row], 8 words, final l on a last block, else 0
#   flags:  [7:0] row_nan, [8] invalid, [9] range (last blocks only)
RECORD_WORDS = 2 + ROWS * TOKENS + ROWS + ROWS * TOKENS + ROWS + 1

cover = Counter()


# EXP2 TABLE
# Decimal with 60 digits puts each entry well inside 10^-40 of its true value. No entry but
# T[0] is rational, so a distance of at least 10^-30 from the midpoint makes the rounding sure.
def exp2_table():
    table = []
    with localcontext() as ctx:
        ctx.prec = 60
        for r in range(ENTRIES):
            value = Decimal(65536) * Decimal(2) ** (Decimal(-r) / ENTRIES)
            whole = int(value)
            rest = value - whole
            if r == 0:
                assert value == 65536
                table.append(whole)
                continue
            assert abs(rest - Decimal("0.5")) > Decimal("1e-30"), r
            table.append(whole + 1 if rest > Decimal("0.5") else whole)
    return table


EXP2 = exp2_table()


# FP32
def fp32_bits(value):
    """Bits of a value that FP32 holds exactly."""
    if value == 0:
        return 0
    sign = 1 if value < 0 else 0
    a = abs(Fraction(value))
    e = floor_log2(a)
    if e < -126:
        mant = a * 2**149
        assert mant.denominator == 1 and mant < 1 << 23
        return sign << 31 | int(mant)
    mant = a * Fraction(2) ** (23 - e)
    assert mant.denominator == 1 and e <= 127, value
    return sign << 31 | (e + 127) << 23 | (int(mant) - (1 << 23))


def fp32_near(x):
    """Bits of the FP32 value nearest to a float."""
    return struct.unpack("<I", struct.pack("<f", x))[0]


def fp32_value(bits):
    """Exact value, or None for infinities and NaNs."""
    exp = bits >> 23 & 0xFF
    frac = bits & 0x7FFFFF
    if exp == 0xFF:
        return None
    mant = frac if exp == 0 else frac | 1 << 23
    value = Fraction(mant) * Fraction(2) ** (max(exp, 1) - 150)
    return -value if bits >> 31 else value


def floor_log2(a):
    e = a.numerator.bit_length() - a.denominator.bit_length()
    return e - 1 if a < Fraction(2) ** e else e


def round_fp32(x, step, counts):
    """Nearest-even FP32 bits of a value x > 0 in the normal range."""
    e = floor_log2(x)
    scaled = x / Fraction(2) ** (e - 23)
    if scaled - math.floor(scaled) == Fraction(1, 2):
        counts[step] += 1
    mant = round(scaled)
    if mant == 1 << 24:
        mant >>= 1
        e += 1
    assert -126 <= e <= 127
    return (e + 127) << 23 | (mant - (1 << 23))


# REFERENCE
class Command:
    def __init__(self, bank, g):
        self.bank = bank
        self.g = g
        self.blocks = []

    def block(self, t, mask=0xFFFF, q_nan=0, k_nan=0, gap=0, d128=0):
        self.blocks.append(dict(t=t, mask=mask, q_nan=q_nan, k_nan=k_nan, gap=gap, d128=d128))


def weight(neg_x, counts):
    n, r = divmod(neg_x, GRID)
    if n >= P_ZERO_N:
        counts["n_17_up"] += 1
        return 0
    exact = Fraction(EXP2[r], 2**n)
    if exact.denominator == 2:
        counts["p_tie"] += 1
    if n == 0:
        counts[f"r_{r}"] += 1
    if n == 16:
        counts["n_16"] += 1
    return round(exact)


def evaluate(cmd, counts):
    """Expected records of every block of one command."""
    m = [0] * ROWS
    l_bits = [0] * ROWS
    broken = [False] * ROWS  # a token out of range, so the row's values are not checked
    range_row = [False] * ROWS
    q_nan = 0
    k_nan = 0
    records = []
    for index, blk in enumerate(cmd.blocks):
        first = index == 0
        last = index == len(cmd.blocks) - 1
        tokens = [j for j in range(TOKENS) if blk["mask"] >> j & 1]
        q_nan |= blk["q_nan"]
        k_nan |= blk["k_nan"]
        rescale = [0] * ROWS
        p = [[0] * TOKENS for _ in range(ROWS)]
        for row in range(ROWS):
            values = [fp32_value(blk["t"][row][j]) for j in tokens]
            out = [v is None or abs(v) >= RANGE_LIMIT for v in values]
            if any(out):
                broken[row] = True
                if row < cmd.g:
                    range_row[row] = True
                    counts["range_row"] += 1
                else:
                    counts["range_beyond_g"] += 1
            if broken[row]:
                continue
            block_max = max((math.ceil(v) for v in values), default=CEIL_EMPTY)
            if first:
                m[row] = block_max
            elif block_max > m[row]:
                rescale[row] = block_max - m[row]
                m[row] = block_max
            if not first:
                step = rescale[row]
                counts["raise_0" if step == 0 else "raise_1" if step == 1 else
                       "raise_small" if step < 24 else "raise_window" if step < 64 else
                       "raise_past"] += 1
            for j, v in zip(tokens, values):
                grid = v * GRID
                if grid - math.floor(grid) == Fraction(1, 2):
                    counts["x_tie"] += 1
                p[row][j] = weight(m[row] * GRID - round(grid), counts)
            total = Fraction(sum(p[row]), 65536)
            old = 0 if first else fp32_value(l_bits[row])
            exact = old / Fraction(2) ** rescale[row] + total
            l_bits[row] = 0 if exact == 0 else round_fp32(exact, "l_tie_last" if last else "l_tie",
                                                          counts)
        check = sum(1 << row for row in range(ROWS) if not broken[row])
        row_nan = sum(1 << row for row in range(ROWS)
                      if range_row[row] or q_nan >> row & 1 or k_nan)
        flags = row_nan | (q_nan != 0 or k_nan != 0) << 8 | any(range_row) << 9
        records.append(dict(
            header=(RECORD_TAG << 28 | blk["gap"] << 20 | cmd.g << 16 | blk["q_nan"] << 8
                    | blk["k_nan"] << 4 | last << 3 | first << 2 | blk["d128"] << 1 | cmd.bank),
            mask=blk["mask"] | check << 16 | (check if last else 0) << 24,
            t=blk["t"], rescale=rescale, p=p,
            l=l_bits if last else [0] * ROWS,
            flags=flags if last else 0))
    return records


# STIMULUS HELPERS
def row_of(values):
    """FP32 bits of a row given as exact values (Fraction) or as bits (int)."""
    return [fp32_bits(v) if isinstance(v, Fraction) else v for v in values]


def spread_row(rng, top, depth):
    """A row whose maximum is near top, the other tokens up to depth below it."""
    return [fp32_near(top - rng.random() * depth) for _ in range(TOKENS)]


def random_block(rng, tops, depth=12.0):
    return [spread_row(rng, tops[row], depth) for row in range(ROWS)]


class Writer:
    def __init__(self, rng):
        self.rng = rng
        self.commands = []
        self.bank = 0

    def command(self, g=ROWS):
        cmd = Command(self.bank, g)
        self.bank ^= 1
        self.commands.append(cmd)
        return cmd

    def write(self, path, seed):
        lines = [f"// Generated by dv/att_scripts/gen_smx_cases.py --seed {seed}, do not edit."]
        count = 0
        for number, cmd in enumerate(self.commands):
            for rec in evaluate(cmd, cover):
                lines.append(f"// block {count}, command {number}, bank {cmd.bank}")
                words = [rec["header"], rec["mask"]]
                words += [rec["t"][row][j] for row in range(ROWS) for j in range(TOKENS)]
                words += rec["rescale"]
                words += [rec["p"][row][j] for row in range(ROWS) for j in range(TOKENS)]
                words += rec["l"]
                words.append(rec["flags"])
                assert len(words) == RECORD_WORDS
                lines += [f"{w & 0xFFFFFFFF:08x}" for w in words]
                count += 1
        lines.append(f"{END_WORD:08x}")
        with open(path, "w", encoding="ascii") as out:
            out.write("\n".join(lines) + "\n")
        return count


# CASES
def table_cases(w):
    """Every entry at n = 0, then every entry at a few shifts, in rows topped by an integer."""
    pairs = [(0, r) for r in range(ENTRIES)]
    pairs += [(16, r) for r in range(0, ENTRIES, 3)]
    pairs += [(n, w.rng.randrange(ENTRIES)) for n in range(1, 18) for _ in range(12)]
    tops = [0, 5, -9, 200, -3000, 7000, 1, -1]
    while pairs:
        cmd = w.command()
        for _ in range(4):
            t = []
            for row in range(ROWS):
                top = tops[row]
                values = [Fraction(top)]
                for _ in range(TOKENS - 1):
                    n, r = pairs.pop(0) if pairs else (0, 0)
                    values.append(top - n - Fraction(r, GRID))
                t.append(row_of(values))
            cmd.block(t)
            if not pairs:
                break


def round_cases(w):
    rng = w.rng
    # ties of x on the 2^-10 grid, and one FP32 step either side
    for top in (0, 3, -40, 1000):
        cmd = w.command()
        t = []
        for row in range(ROWS):
            values = [Fraction(top)]
            for _ in range(TOKENS - 1):
                k = rng.randrange(1, 4 * GRID)
                tie = top - Fraction(2 * k + 1, 2 * GRID)
                bits = fp32_bits(tie) + rng.choice((-1, 0, 0, 1))
                values.append(bits)
            t.append(row_of(values))
        cmd.block(t)
    # ties of p: T[r] / 2^n ending in exactly one half, and one unit either side
    for _ in range(3):
        cmd = w.command()
        t = []
        for row in range(ROWS):
            values = [Fraction(0)]
            for _ in range(TOKENS - 1):
                n = rng.randrange(1, 17)
                offset = rng.choice((0, 0, 1, -1))
                choices = [r for r in range(ENTRIES)
                           if (EXP2[r] - offset) % 2**n == 2 ** (n - 1)] or [0]
                values.append(-n - Fraction(rng.choice(choices), GRID))
            t.append(row_of(values))
        cmd.block(t)
    # n = 16 and 17 at the edges
    cmd = w.command()
    edges = [Fraction(0), -16 - Fraction(1023, GRID), Fraction(-16), Fraction(-17),
             -17 - Fraction(1, GRID), -15 - Fraction(1023, GRID), Fraction(-18), Fraction(-100)]
    cmd.block([row_of(edges + edges) for _ in range(ROWS)])
    # subnormals, zeros and scores next to integers
    cmd = w.command()
    small = [0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF, 0x00000000, 0x80000000,
             0x00400000, 0x80400000]
    near = []
    for k in (-3, 0, 2, 77):
        near += [fp32_bits(Fraction(k)), fp32_bits(Fraction(k)) + 1,
                 fp32_bits(Fraction(k) + Fraction(1, 1 << 16)),
                 fp32_bits(Fraction(k) - Fraction(1, 1 << 16)),
                 fp32_bits(Fraction(k) + Fraction(1, 2 * GRID))]
    t = [small * 2, near[:16], near[4:], near[::-1][:16]] + [small[::-1] * 2] * 4
    # a row whose maximum is an integer plus half a grid step
    for row, k in zip(range(4, ROWS), (-3, 0, 2, 77)):
        t[row][5] = fp32_bits(Fraction(k) + Fraction(1, 2 * GRID))
    cmd.block(t)
    cmd.block([[x ^ 0x80000000 if x else x for x in row] for row in t])
    # the largest scores in range
    cmd = w.command()
    below = fp32_bits(Fraction(RANGE_LIMIT) - Fraction(1, 512))
    t = []
    for row in range(ROWS):
        sign = 0x80000000 if row & 1 else 0
        values = [below | sign] + [fp32_near((rng.random() * 40000 - 20000))
                                   for _ in range(TOKENS - 1)]
        t.append(values)
    cmd.block(t)
    cmd.block([[below | 0x80000000] + row[1:] for row in t])
    cmd.block([[below] + row[1:] for row in t])


def range_cases(w):
    rng = w.rng
    limit = fp32_bits(Fraction(RANGE_LIMIT))
    specials = [limit, limit | 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00001,
                fp32_bits(Fraction(1 << 20)), 0x7F7FFFFF]
    for g in (8, 5, 3, 1):
        cmd = w.command(g)
        for b in range(3):
            t = random_block(rng, [rng.randrange(-20, 20) for _ in range(ROWS)])
            mask = 0xFFFF if b != 1 else 0x0FF0
            for row in range(ROWS):
                if rng.random() < 0.4:
                    t[row][rng.randrange(TOKENS)] = rng.choice(specials)
                # masked specials raise nothing
                if b == 1:
                    t[row][0] = specials[row]
            q_nan = rng.randrange(1 << g) if rng.random() < 0.3 else 0
            cmd.block(t, mask=mask, q_nan=q_nan, k_nan=int(rng.random() < 0.2))
    # rows at and beyond G with scores out of range
    for g in range(1, ROWS):
        cmd = w.command(g)
        t = random_block(rng, [rng.randrange(-5, 5) for _ in range(ROWS)])
        for row in range(g, ROWS):
            t[row][rng.randrange(TOKENS)] = rng.choice(specials)
        cmd.block(t)
        t = random_block(rng, [rng.randrange(-5, 5) for _ in range(ROWS)])
        cmd.block(t, q_nan=1 << (g - 1))


def mask_cases(w):
    rng = w.rng
    for j in range(TOKENS):
        if j % 4 == 0:
            cmd = w.command()
        t = random_block(rng, [rng.randrange(-50, 50) for _ in range(ROWS)])
        # the one valid token is not the largest of the row
        for row in range(ROWS):
            t[row][(j + 1) % TOKENS] = fp32_bits(Fraction(500))
        cmd.block(t, mask=1 << j)
    for _ in range(3):
        cmd = w.command()
        for _ in range(3):
            cmd.block(random_block(rng, [rng.randrange(-9, 9) for _ in range(ROWS)]),
                      mask=rng.randrange(1, 1 << TOKENS))
    # stub blocks with no token: last of a command, and a command of their own
    cmd = w.command()
    cmd.block(random_block(rng, [3] * ROWS), mask=0xF00F)
    cmd.block(random_block(rng, [9] * ROWS), mask=0)
    cmd = w.command()
    cmd.block(random_block(rng, [1] * ROWS), mask=0)


def rescale_cases(w):
    rng = w.rng
    steps = [0, 1, 2, 3, 7, 16, 22, 23, 24, 25, 26, 30, 40, 47, 60, 100, 1000, 30000]
    for start in range(0, len(steps), 6):
        cmd = w.command()
        tops = [rng.randrange(-100, 0) for _ in range(ROWS)]
        cmd.block(random_block(rng, tops, 3.0))
        for step in steps[start:start + 6]:
            tops = [top + step + rng.choice((0, 0, 1)) if top + step < 32000 else top
                    for top in tops]
            # rows whose maximum stays below m, in every other block
            lower = [top - rng.randrange(0, 5) if row % 2 else top for row, top in enumerate(tops)]
            cmd.block(random_block(rng, lower if step % 2 else tops, 3.0))
    # from the lowest to the highest maximum
    cmd = w.command()
    low = Fraction(-32767) - Fraction(1, 2)
    high = Fraction(RANGE_LIMIT) - Fraction(1, 512)
    cmd.block([[fp32_bits(low)] * TOKENS for _ in range(ROWS)])
    cmd.block([[fp32_bits(high)] + [fp32_bits(low)] * (TOKENS - 1) for _ in range(ROWS)])
    # a large rescale after l has grown, with old l bits reaching into the new sum
    for step in (18, 21, 27, 33):
        cmd = w.command()
        for _ in range(3):
            cmd.block(random_block(rng, [0] * ROWS, 0.7))
        cmd.block(random_block(rng, [step - 1] * ROWS, 20.0))


def ltie_cases(w):
    """Ties of the l rounding. With m raised by 5 and half or more of the tokens at the new
    maximum, l_old x 2^-5 + sum x 2^-16 is an integer of 25 bits in units of 2^-21, so it
    rounds off one bit, the lowest bit of the first block's sum."""
    rng = w.rng
    ties = Counter()
    while ties["l_tie_last"] < 40:
        cmd = w.command(rng.randrange(1, ROWS + 1))
        top = rng.randrange(-6, 6)
        cmd.block(random_block(rng, [top] * ROWS, rng.choice((0.5, 2.0, 8.0))))
        for _ in range(rng.randrange(1, 3)):
            top += 5
            t = random_block(rng, [top - 1] * ROWS, 4.0)
            for row in range(ROWS):
                for j in rng.sample(range(TOKENS), rng.randrange(8, TOKENS)):
                    t[row][j] = fp32_bits(Fraction(top))
            cmd.block(t, gap=rng.choice((0, 0, 0, 5)))
        evaluate(cmd, ties)


def random_cases(w, count):
    rng = w.rng
    for _ in range(count):
        cmd = w.command(rng.randrange(1, ROWS + 1))
        tops = [rng.uniform(-300, 300) for _ in range(ROWS)]
        blocks = rng.randrange(1, 6)
        for b in range(blocks):
            tops = [top + rng.choice((0, 0, 0.5, 3, -2)) for top in tops]
            mask = 0xFFFF if rng.random() < 0.6 else rng.randrange(1, 1 << TOKENS)
            gap = 0 if rng.random() < 0.7 else rng.randrange(1, 60)
            q_nan = rng.randrange(1 << cmd.g) if rng.random() < 0.1 else 0
            cmd.block(random_block(rng, tops, rng.choice((1.0, 8.0, 30.0))), mask=mask,
                      q_nan=q_nan, k_nan=int(rng.random() < 0.05), gap=gap,
                      d128=rng.randrange(2))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=16, help="random commands")
    parser.add_argument("--out", default="dv/att_tests/cases")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    makers = dict(table=table_cases, round=round_cases, range=range_cases, mask=mask_cases,
                  rescale=rescale_cases, ltie=ltie_cases,
                  random=lambda w: random_cases(w, args.random))
    for name in FILES:
        w = Writer(rng)
        makers[name](w)
        blocks = w.write(f"{args.out}/smx_{name}.hex", args.seed)
        print(f"smx_{name}.hex: {blocks} blocks")

    # Coverage the bench relies on, so that a change here cannot drop it silently
    missing = [r for r in range(ENTRIES) if cover[f"r_{r}"] == 0]
    assert not missing, f"table entries never used at n = 0: {missing[:8]}"
    for name, least in (("x_tie", 50), ("p_tie", 50), ("n_16", 50), ("n_17_up", 50),
                        ("l_tie", 10), ("l_tie_last", 40), ("range_row", 10),
                        ("range_beyond_g", 10), ("raise_0", 50), ("raise_1", 8),
                        ("raise_small", 8), ("raise_window", 8), ("raise_past", 8)):
        assert cover[name] >= least, f"{name}: {cover[name]} < {least}"
    print(" ".join(f"{k}={v}" for k, v in sorted(cover.items()) if not k.startswith("r_")))


if __name__ == "__main__":
    main()
