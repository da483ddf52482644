from collections import Counter
from dataclasses import dataclass
from fractions import Fraction

import ml_dtypes
import numpy as np

MASK64 = (1 << 64) - 1
ROW_BYTES = 64
BLOCK = 16
FP8_TYPES = (ml_dtypes.float8_e4m3fn, ml_dtypes.float8_e5m2)
FP32_QNAN = 0x7FC00000
BF16_QNAN = 0x7FC0

STATUS_OK, STATUS_ERROR = 0, 1
FLAG_INVALID, FLAG_RANGE, FLAG_OVERFLOW = 1, 2, 4
(CAUSE_NONE, CAUSE_DESC_ALIGN, CAUSE_G, CAUSE_D, CAUSE_FORMAT, CAUSE_PAGE, CAUSE_SHIFT,
 CAUSE_RANGE, CAUSE_ALIGN, CAUSE_STRIDE, CAUSE_RESERVED, CAUSE_SCORE_SCALE,
 CAUSE_OUT_SCALE) = range(13)

# Ties met by each rounding step, for the coverage summary of the generator
ties = Counter()


# EXP2 TABLE
# T[r] is the integer nearest to 2^(16 - r/1024). A tie needs a rational value, so only
# r = 0 could tie, and it is exact. The bracket k^1024 <= 2^(16384 - r) < (k+1)^1024 and the
# midpoint test (2k+1)^1024 < 2^(17408 - r) are done on integers.
def exp2_entry(r):
    k = int(round(2.0 ** (16 - r / 1024)))
    while k ** 1024 > 1 << (16384 - r):
        k -= 1
    while (k + 1) ** 1024 <= 1 << (16384 - r):
        k += 1
    if k ** 1024 == 1 << (16384 - r):
        return k
    return k + 1 if (2 * k + 1) ** 1024 < 1 << (17408 - r) else k


EXP2_TABLE = [exp2_entry(r) for r in range(1024)]


# EXACT ROUNDING
def floor_log2(a):
    e = a.numerator.bit_length() - a.denominator.bit_length()
    return e - 1 if a < Fraction(2) ** e else e


def rne_int(x, step=None):
    n = x.numerator // x.denominator
    rest = x - n
    if rest == Fraction(1, 2) and step:
        ties[step] += 1
    return n + 1 if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and n & 1) else n


# Rounds x to a binary format with 8 exponent bits and `man` fraction bits and returns its
# bits. An exact zero takes zero_sign, a nonzero x keeps its own sign.
def round_bits(x, man, zero_sign=0, step=None):
    width = 9 + man
    if x == 0:
        return zero_sign << (width - 1)
    sign = int(x < 0)
    a = abs(x)
    quantum = max(floor_log2(a), -126) - man
    n = rne_int(a / Fraction(2) ** quantum, step)
    if n >> (man + 1):
        n >>= 1
        quantum += 1
    biased = quantum + man + 127 if n >> man else 0
    if biased >= 255:
        return (sign << (width - 1)) | (0xFF << man)
    return (sign << (width - 1)) | (biased << man) | (n & ((1 << man) - 1))


def fp32(x, zero_sign=0, step=None):
    return round_bits(x, 23, zero_sign, step)


def fp32_value(bits):
    return Fraction(float(np.uint32(bits).view(np.float32)))


def fp32_finite(bits):
    return (bits >> 23) & 0xFF != 0xFF


def fp32_sign(bits):
    return bits >> 31


def is_inf(bits, man):
    return (bits >> man) & 0xFF == 0xFF and bits & ((1 << man) - 1) == 0


def f32(bits):
    return np.uint32(bits).view(np.float32)


# FP8 DECODE
# Returns each element times 2^16 as a Python int (exact in both formats) and a mask of
# NaN and infinity elements, which count as 0.
def fp8_decode(data, fmt):
    values = np.asarray(data, dtype=np.uint8).view(FP8_TYPES[fmt]).astype(np.float64)
    bad = ~np.isfinite(values)
    scaled = np.where(bad, 0.0, values) * 65536.0
    ints = np.array([int(v) for v in scaled.ravel()], dtype=object).reshape(values.shape)
    return ints, bad


# DESCRIPTOR
@dataclass
class Desc:
    q_addr: int = 0
    o_addr: int = 0
    bt_addr: int = 0
    k_base: int = 0
    v_base: int = 0
    start: int = 0
    end: int = 16
    stride: int = 64
    score_scale: int = 0x3F800000
    out_scale: int = 0x3F800000
    config: int = 0

    FIELDS = ((0, 8, "q_addr"), (8, 8, "o_addr"), (16, 8, "bt_addr"), (24, 8, "k_base"),
              (32, 8, "v_base"), (40, 4, "start"), (44, 4, "end"), (48, 4, "stride"),
              (52, 4, "score_scale"), (56, 4, "out_scale"), (60, 4, "config"))

    def to_row(self):
        row = bytearray(ROW_BYTES)
        for offset, size, name in self.FIELDS:
            row[offset:offset + size] = getattr(self, name).to_bytes(size, "little")
        return bytes(row)

    @classmethod
    def from_row(cls, row):
        return cls(**{name: int.from_bytes(row[offset:offset + size], "little")
                      for offset, size, name in cls.FIELDS})

    def cfg(self, lsb, width):
        return (self.config >> lsb) & ((1 << width) - 1)

    g = property(lambda self: self.cfg(0, 4))
    d = property(lambda self: 64 << self.cfg(4, 2))
    q_fmt = property(lambda self: self.cfg(6, 2))
    k_fmt = property(lambda self: self.cfg(8, 2))
    v_fmt = property(lambda self: self.cfg(10, 2))
    bf16_out = property(lambda self: self.cfg(12, 1))
    page_code = property(lambda self: self.cfg(13, 3))
    page_shift = property(lambda self: self.cfg(16, 6))


def make_config(g=1, d=64, q=0, k=0, v=0, bf16_out=0, page_code=0, page_shift=12, fence=0,
                reserved=0):
    return (g | ({64: 0, 128: 1}.get(d, d) << 4) | (q << 6) | (k << 8) | (v << 10)
            | (bf16_out << 12) | (page_code << 13) | (page_shift << 16) | (fence << 22)
            | (reserved << 23))


def check(desc_addr, desc):
    if desc_addr & 63:
        return CAUSE_DESC_ALIGN
    rules = (
        (CAUSE_G, not 1 <= desc.g <= 8),
        (CAUSE_D, desc.cfg(4, 2) > 1),
        (CAUSE_FORMAT, max(desc.q_fmt, desc.k_fmt, desc.v_fmt) > 1),
        (CAUSE_PAGE, desc.page_code > 4),
        (CAUSE_SHIFT, desc.page_shift < 6),
        (CAUSE_RANGE, desc.end <= desc.start),
        (CAUSE_ALIGN, (desc.q_addr | desc.o_addr | desc.k_base | desc.v_base) & 63
         or desc.bt_addr & 3),
        (CAUSE_STRIDE, desc.stride & 63),
        (CAUSE_RESERVED, desc.config >> 23),
        (CAUSE_SCORE_SCALE, not fp32_finite(desc.score_scale)),
        (CAUSE_OUT_SCALE, not fp32_finite(desc.out_scale)
         or (desc.out_scale >> 23) & 0xFF >= 126 + 127),
    )
    return next((cause for cause, failed in rules if failed), CAUSE_NONE)


# ARITHMETIC
# q: G x D bytes; k, v: blocks x 16 x D bytes; mask: blocks x 16. Masked tokens are ignored.
def attend(desc, q, k, v, mask, crosscheck=True):
    g_rows, depth = desc.g, desc.d
    q_int, q_bad = fp8_decode(q, desc.q_fmt)
    k_int, k_bad = fp8_decode(k, desc.k_fmt)
    v_int, v_bad = fp8_decode(v, desc.v_fmt)
    mask = np.asarray(mask, dtype=bool)
    scale = fp32_value(desc.score_scale)
    scale_sign = fp32_sign(desc.score_scale)

    q_nan = q_bad.any(axis=1)
    k_nan = bool(k_bad[mask].any())
    elem_nan = v_bad[mask].any(axis=0)
    range_row = np.zeros(g_rows, dtype=bool)
    m = [0] * g_rows
    l_bits = [0] * g_rows
    o_bits = [[0] * depth for _ in range(g_rows)]

    for b in range(len(mask)):
        tokens = [j for j in range(BLOCK) if mask[b][j]]
        scores = q_int.dot(k_int[b].T)
        for g in range(g_rows):
            t_bits = {}
            for j in tokens:
                s = fp32(Fraction(int(scores[g][j]), 1 << 32), step="score")
                t = fp32(fp32_value(s) * scale, zero_sign=fp32_sign(s) ^ scale_sign, step="t")
                if crosscheck:
                    with np.errstate(over="ignore"):
                        assert np.float32(f32(s) * f32(desc.score_scale)).view(np.uint32) == t
                t_bits[j] = t
                if not fp32_finite(t) or abs(fp32_value(t)) >= 1 << 15:
                    range_row[g] = True
            if range_row[g]:
                continue

            # weights
            t_value = {j: fp32_value(t_bits[j]) for j in tokens}
            block_max = max(-((-t_value[j]).numerator // (-t_value[j]).denominator)
                            for j in tokens)
            m_new = block_max if b == 0 else max(m[g], block_max)
            rescale = Fraction(1, 1 << (m_new - m[g])) if b else Fraction(0)
            m[g] = m_new
            p = [0] * BLOCK
            for j in tokens:
                minus_x = m_new * 1024 - rne_int(t_value[j] * 1024, step="grid")
                n, r = divmod(minus_x, 1024)
                p[j] = rne_int(Fraction(EXP2_TABLE[r], 1 << n), step="p") if n < 17 else 0

            # sum and accumulators
            l_bits[g] = fp32(fp32_value(l_bits[g]) * rescale + Fraction(sum(p), 1 << 16),
                             step="l")
            for d in range(depth):
                pv = sum(p[j] * v_int[b][j][d] for j in tokens)
                o_bits[g][d] = fp32(fp32_value(o_bits[g][d]) * rescale + Fraction(pv, 1 << 32),
                                    step="o")

    # normalize and format
    out_scale = fp32_value(desc.out_scale)
    flags = 0
    if q_nan.any() or k_nan or elem_nan.any():
        flags |= FLAG_INVALID
    if range_row.any():
        flags |= FLAG_RANGE
    man, nan = (7, BF16_QNAN) if desc.bf16_out else (23, FP32_QNAN)
    r_bits = [0] * g_rows
    out = [[nan] * depth for _ in range(g_rows)]
    for g in range(g_rows):
        if range_row[g]:
            continue
        r_bits[g] = fp32(out_scale / fp32_value(l_bits[g]), zero_sign=fp32_sign(desc.out_scale),
                         step="r")
        if crosscheck:
            assert np.float32(f32(desc.out_scale) / f32(l_bits[g])).view(np.uint32) == r_bits[g]
        if q_nan[g] or k_nan:
            continue
        for d in range(depth):
            if elem_nan[d]:
                continue
            zero_sign = fp32_sign(o_bits[g][d]) ^ fp32_sign(r_bits[g])
            product = fp32_value(o_bits[g][d]) * fp32_value(r_bits[g])
            out[g][d] = round_bits(product, man, zero_sign, step="out_bf16" if man == 7 else "out")
            if crosscheck and man == 23:
                exact = np.float64(f32(o_bits[g][d])) * np.float64(f32(r_bits[g]))
                with np.errstate(over="ignore"):
                    assert np.float32(exact).view(np.uint32) == out[g][d]
            if is_inf(out[g][d], man):
                flags |= FLAG_OVERFLOW
    return dict(out=out, l=l_bits, r=r_bits, range_row=list(range_row), flags=flags)


# ADDRESSES
def bt_entry_addr(desc, page):
    return (desc.bt_addr + 4 * page) & MASK64


# Port rows of the K and V rows of a token, with table(page) giving the page number
def token_rows(desc, table, token):
    n = 4 + desc.page_code
    offset = ((table(token >> n) << desc.page_shift) + (token & ((1 << n) - 1)) * desc.stride)
    halves = range(desc.d // 64)
    return ([(desc.k_base + offset + 64 * h) & MASK64 for h in halves],
            [(desc.v_base + offset + 64 * h) & MASK64 for h in halves])


# COMMAND
# Runs one command against a memory of 64-byte rows (addr -> bytes) without faults. Returns
# the report, the O rows to write, per-row results and the set of rows the command may read.
def run(desc_addr, memory):
    def read(addr, size):
        data = bytearray()
        for a in range(addr, addr + size, ROW_BYTES):
            reads.add(a & MASK64)
            data += memory[a & MASK64]
        return bytes(data)

    reads = set()
    desc = None
    cause = CAUSE_DESC_ALIGN
    if desc_addr & 63 == 0:
        desc = Desc.from_row(read(desc_addr, ROW_BYTES))
        cause = check(desc_addr, desc)
    if cause:
        return dict(status=STATUS_ERROR, cause=cause, flags=0, o_rows=[], reads=reads, desc=desc)

    g_rows, depth = desc.g, desc.d
    q = np.frombuffer(read(desc.q_addr, g_rows * depth), dtype=np.uint8).reshape(g_rows, depth)

    def table(page):
        addr = bt_entry_addr(desc, page)
        row = read(addr & ~63, ROW_BYTES)
        return int.from_bytes(row[addr & 63:(addr & 63) + 4], "little")

    first_block, last_block = desc.start >> 4, (desc.end - 1) >> 4
    blocks = last_block - first_block + 1
    k = np.zeros((blocks, BLOCK, depth), dtype=np.uint8)
    v = np.zeros_like(k)
    mask = np.zeros((blocks, BLOCK), dtype=bool)
    for b in range(blocks):
        for j in range(BLOCK):
            token = 16 * (first_block + b) + j
            if not desc.start <= token < desc.end:
                continue
            mask[b][j] = True
            k_rows, v_rows = token_rows(desc, table, token)
            k[b][j] = np.frombuffer(b"".join(read(a, 64) for a in k_rows), dtype=np.uint8)
            v[b][j] = np.frombuffer(b"".join(read(a, 64) for a in v_rows), dtype=np.uint8)

    result = attend(desc, q, k, v, mask)
    size = 2 if desc.bf16_out else 4
    image = b"".join(e.to_bytes(size, "little") for row in result["out"] for e in row)
    o_rows = [((desc.o_addr + offset) & MASK64, image[offset:offset + ROW_BYTES])
              for offset in range(0, len(image), ROW_BYTES)]
    return dict(status=STATUS_OK, cause=CAUSE_NONE, o_rows=o_rows, reads=reads, desc=desc,
                **result)
