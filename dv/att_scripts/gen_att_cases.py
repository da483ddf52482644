#!/usr/bin/env python3
import argparse
import pathlib
import sys

import numpy as np

import att_ref
from att_ref import MASK64, Desc, make_config

E4M3, E5M2 = 0, 1
MAX_BYTE = (0x7E, 0x7B)
SUBNORMAL_BYTES = ((0x01, 0x02, 0x03, 0x04, 0x05, 0x06, 0x07), (0x01, 0x02, 0x03))
NAN_BYTES = ((0x7F, 0xFF), (0x7D, 0x7E, 0x7F, 0xFD, 0xFE, 0xFF))
INF_BYTES = ((), (0x7C, 0xFC))
FP32_ONE = 0x3F800000
CASE_FILES = ("att_formats", "att_shapes", "att_special", "att_errors")


def fp32_bits(value):
    return int(np.float32(value).view(np.uint32))


def fp8_byte(value, fmt):
    data = np.array([value], dtype=np.float32).astype(att_ref.FP8_TYPES[fmt])
    assert float(data[0]) == value, (value, fmt)
    return int(data.view(np.uint8)[0])


# VALUES
def normal_bytes(rng, fmt, shape, sigma=1.0, special=0.0, pool="mixed"):
    limit = (448.0, 57344.0)[fmt]
    values = np.clip(rng.normal(0.0, sigma, shape), -limit, limit).astype(np.float32)
    data = values.astype(att_ref.FP8_TYPES[fmt]).view(np.uint8).copy()
    if special:
        pick = rng.random(shape) < special
        extra = (MAX_BYTE[fmt], 0x00, 0x80) if pool == "mixed" else ()
        pool = np.array(SUBNORMAL_BYTES[fmt] + extra, dtype=np.uint8)
        signs = rng.integers(0, 2, shape, dtype=np.uint8) << 7
        data[pick] = pool[rng.integers(0, len(pool), int(pick.sum()))] | signs[pick]
    return data


def poison_bytes(rng, fmt, shape):
    pool = np.array(NAN_BYTES[fmt] + INF_BYTES[fmt], dtype=np.uint8)
    return pool[rng.integers(0, len(pool), shape)]


# MEMORY IMAGE
class Memory(dict):
    def write(self, addr, data):
        for i, byte in enumerate(bytes(data)):
            a = (addr + i) & MASK64
            self.setdefault(a & ~63, bytearray(64))[a & 63] = byte

    def fill_row(self, addr, rng):
        self[addr & ~63] = bytearray(rng.integers(0, 256, 64, dtype=np.uint8).tobytes())


def aligned(rng, align=64):
    return int(rng.integers(0, 1 << 58)) << 6 | int(rng.integers(0, 64 // align)) * align


# CASE
# q: G x D bytes or None; kv(token) -> (K bytes, V bytes) or None; poison places NaN and
# infinity in the rows the command must not read.
def build(name, seed, g=4, d=64, fmts=(E4M3, E4M3, E4M3), bf16_out=0, start=0, end=16,
          page_code=0, page_shift=12, stride=None, score_scale=None, out_scale=FP32_ONE,
          q=None, kv=None, sigma=1.0, special=0.0, ppn=None, bases=None, config=None,
          desc_addr=None, desc_fields=None, poison=True, pool="mixed"):
    rng = np.random.default_rng(seed)
    q_fmt, k_fmt, v_fmt = fmts
    stride = d if stride is None else stride
    if score_scale is None:
        score_scale = fp32_bits(4.0 / (d ** 0.5 * sigma * sigma))
    desc = Desc(q_addr=aligned(rng), o_addr=aligned(rng), bt_addr=aligned(rng, 4),
                k_base=aligned(rng), v_base=aligned(rng), start=start, end=end, stride=stride,
                score_scale=score_scale, out_scale=out_scale,
                config=make_config(g, d, q_fmt, k_fmt, v_fmt, bf16_out, page_code, page_shift)
                if config is None else config)
    for field, value in (bases or {}).items():
        setattr(desc, field, value)
    for field, value in (desc_fields or {}).items():
        setattr(desc, field, value)
    desc_addr = aligned(rng) if desc_addr is None else desc_addr
    memory = Memory()
    memory.write(desc_addr & ~63, desc.to_row())
    if att_ref.check(desc_addr, desc):
        return emit(name, desc_addr, memory)

    # page table
    tokens_per_page = 16 << desc.page_code
    pages = range(start // tokens_per_page, (end - 1) // tokens_per_page + 1)
    table = {}
    for page in pages:
        table[page] = int(rng.integers(0, 1 << 32)) if ppn is None else ppn(page)
        memory.fill_row(att_ref.bt_entry_addr(desc, page), rng)

    # rows never read
    if poison:
        memory.write(desc.q_addr + g * d, poison_bytes(rng, q_fmt, 64))
        for token in (start - 1, end):
            if start <= token < end or token >> 4 not in (start >> 4, (end - 1) >> 4):
                continue
            for rows, fmt in zip(att_ref.token_rows(desc, table.__getitem__, token), fmts[1:]):
                for addr in rows:
                    memory.write(addr, poison_bytes(rng, fmt, 64))

    # rows read
    for page, number in table.items():
        memory.write(att_ref.bt_entry_addr(desc, page), number.to_bytes(4, "little"))
    if q is None:
        q = normal_bytes(rng, q_fmt, (g, d), sigma, special, pool)
    memory.write(desc.q_addr, np.asarray(q, dtype=np.uint8).tobytes())
    for token in range(start, end):
        if kv is None:
            k_row = normal_bytes(rng, k_fmt, d, sigma, special, pool)
            v_row = normal_bytes(rng, v_fmt, d, sigma, special, pool)
        else:
            k_row, v_row = kv(token)
        k_rows, v_rows = att_ref.token_rows(desc, table.__getitem__, token)
        memory.write(k_rows[0], np.asarray(k_row, dtype=np.uint8).tobytes())
        memory.write(v_rows[0], np.asarray(v_row, dtype=np.uint8).tobytes())
    memory.write(desc_addr & ~63, desc.to_row())
    return emit(name, desc_addr, memory)


def row_hex(data):
    return bytes(data[::-1]).hex()


# Records, one a line: case, command, row (may be read), junk (never read), report, line
# (row, range, l, r), out (expected O row) and end.
def emit(name, desc_addr, memory):
    result = att_ref.run(desc_addr, memory)
    lines = [f"case {name}", f"command {desc_addr:016x}"]
    for addr in sorted(memory):
        kind = "row" if addr in result["reads"] else "junk"
        lines.append(f"{kind} {addr:016x} {row_hex(memory[addr])}")
    lines.append(f"report {result['status']:x} {result['cause']:x} {result['flags']:x}")
    for g, range_row in enumerate(result.get("range_row", [])):
        l_bits, r_bits = (0, 0) if range_row else (result["l"][g], result["r"][g])
        lines.append(f"line {g:x} {int(range_row)} {l_bits:08x} {r_bits:08x}")
    for addr, data in result["o_rows"]:
        lines.append(f"out {addr:016x} {row_hex(data)}")
    lines.append("end")
    return "\n".join(lines) + "\n", result


# CASE LISTS
def format_cases():
    cases = []
    for combo in range(8):
        fmts = ((combo >> 2) & 1, (combo >> 1) & 1, combo & 1)
        g = combo + 1
        d = 128 if combo & 1 else 64
        start = 3 + 5 * combo
        cases.append(build(f"fmt_q{fmts[0]}k{fmts[1]}v{fmts[2]}_g{g}_d{d}", 100 + combo, g=g,
                           d=d, fmts=fmts, bf16_out=((combo + 1) >> 1) & 1, start=start,
                           end=start + 10 + combo, page_code=combo % 5, special=0.05,
                           pool="subnormal"))
    return cases


def shape_cases():
    cases = []
    cases.append(build("g8_d128_three_blocks_fp32", 200, g=8, d=128, fmts=(E4M3, E5M2, E4M3),
                       start=13, end=34, page_code=0, page_shift=20))
    cases.append(build("g1_d64_four_blocks_bf16", 201, g=1, d=64, bf16_out=1, start=40, end=90,
                       page_code=1, page_shift=6))
    cases.append(build("g2_d64_one_token", 202, g=2, d=64, start=37, end=38, page_code=4))
    cases.append(build("g3_d128_full_block", 203, g=3, d=128, start=32, end=48, page_code=2,
                       bf16_out=1))
    cases.append(build("g5_d64_shift63", 204, g=5, d=64, start=10, end=34, page_code=0,
                       page_shift=63, ppn=lambda page: page * 7 + 1))
    cases.append(build("g6_d128_stride64_overlap", 205, g=6, d=128, start=2, end=20,
                       page_code=1, stride=64, bf16_out=1))
    cases.append(build("g7_d64_stride0", 206, g=7, d=64, start=250, end=270, page_code=4,
                       stride=0, page_shift=40))
    cases.append(build("g4_d64_wide_stride_wrap", 207, g=4, d=64, start=1015, end=1035,
                       page_code=3, stride=0x40000, page_shift=16,
                       bases=dict(k_base=MASK64 + 1 - 0x200000, v_base=MASK64 + 1 - 0x40)))
    cases.append(build("g8_d64_large_tokens", 208, g=8, d=64, start=0xFFFFFFF0 - 12,
                       end=0xFFFFFFFF, page_code=1, fmts=(E5M2, E5M2, E5M2), bf16_out=1))
    return cases


def special_cases():
    cases = []
    rng = np.random.default_rng(300)

    def e5m2_row(values, size=128):
        row = np.zeros(size, dtype=np.uint8)
        row[:len(values)] = [fp8_byte(value, E5M2) for value in values]
        return row

    def e4m3_row(values, size=64):
        row = np.zeros(size, dtype=np.uint8)
        row[:len(values)] = [fp8_byte(value, E4M3) for value in values]
        return row

    # extreme inputs and scales
    cases.append(build("max_inputs_e5m2", 301, g=2, d=64, fmts=(E5M2, E5M2, E5M2), start=0,
                       end=20, score_scale=fp32_bits(2.0 ** -27), special=0.5, sigma=3000.0))
    cases.append(build("subnormal_inputs", 302, g=4, d=128, fmts=(E5M2, E4M3, E5M2), start=10,
                       end=22, special=0.9, sigma=1e-4, score_scale=fp32_bits(2.0 ** 30),
                       pool="subnormal"))
    cases.append(build("subnormal_scales_bf16", 303, g=3, d=64, start=0, end=16, bf16_out=1,
                       score_scale=0x00000005, out_scale=0x00000003))
    cases.append(build("negative_scales", 304, g=4, d=64, start=6, end=26,
                       score_scale=fp32_bits(-0.75), out_scale=fp32_bits(-3.5)))
    cases.append(build("zero_scales", 305, g=2, d=64, start=9, end=20, score_scale=0x80000000,
                       out_scale=0x00000000))

    # full cancellation: pairs of tokens with opposite K and V
    def cancel(token):
        base = np.random.default_rng(token // 2).normal(0, 1, 64).astype(np.float32)
        k_row = base.astype(att_ref.FP8_TYPES[E4M3]).view(np.uint8).copy()
        k_row[32:] = k_row[:32] ^ 0x80
        return k_row, k_row ^ (0x80 * (token & 1))
    q_equal = np.full((4, 64), fp8_byte(1.0, E4M3), dtype=np.uint8)
    cases.append(build("full_cancellation", 306, g=4, d=64, start=8, end=24, q=q_equal,
                       kv=cancel, bf16_out=1))

    # rounding ties of s, the 2^-10 grid, p and O, and a 2^-32 product just past a tie of s
    tie_kv = {
        16: ([2.0 ** 14, 2.0 ** -10, 0.0], [2.0 ** 15, 1.0, 1.25]),
        17: ([0.0, 0.0, -1.0], [2.0 ** -8, 2.0 ** -16, 0.5]),
        18: ([0.0, 0.0, -5 * 2.0 ** -11], [0.0, 0.0, 2.0 ** -14]),
        19: ([0.0, 0.0, -7 * 2.0 ** -11], [0.0, -1.0, 0.0]),
        20: ([2.0 ** 14, 3 * 2.0 ** -10, -16.0], [0.0, 2.0 ** -16, -2.0 ** -16]),
        21: ([2.0 ** 14, 2.0 ** -10, 0.0, 2.0 ** -16], [0.0, 0.0, 0.0, 1.0]),
    }
    q_ties = np.stack([e5m2_row([1.0, 1.0, 0.0, 2.0 ** -16]), e5m2_row([0.0, 0.0, 1.0])])
    cases.append(build("ties_score_grid_p_o", 307, g=2, d=128, fmts=(E5M2, E5M2, E5M2), start=16,
                       end=22, score_scale=FP32_ONE, q=q_ties, bf16_out=1,
                       kv=lambda t: tuple(e5m2_row(values) for values in tie_kv[t])))

    # Row 0 rescales O by 2^-150 into the subnormal range, to a negative zero, and from
    # -(1 + 2^-23) to just past a tie. Row 1 rescales l = 1 + 2^-16 by 2^-8 so that the next
    # l is a tie.
    rescale_kv = {
        14: ([0.0, 0.0, 0.0, 0.0], [-1.0, -1.5, 2.0 ** 15, 1.0, -1.0]),
        15: ([-7.0, 0.0, 0.0, -16.0], [0.0, 0.0, 2.0 ** -16, -1.0, -2.0 ** -16]),
        16: ([0.0, 0.0, 0.0, 8.0], [0.0, 0.0, 1.0, 0.0]),
        17: ([128.0, 16.0, 6.0, 0.0], [0.0, 0.0, 0.0, 0.0]),
    }
    quiet = ([-2.0 ** 14, 0.0, 0.0, -2.0 ** 14], [1.0])
    q_rescale = np.stack([e5m2_row([1.0, 1.0, 1.0], 64), e5m2_row([0.0, 0.0, 0.0, 1.0], 64)])
    cases.append(build("rescale_subnormal_o_l_tie", 308, g=2, d=64, fmts=(E5M2, E5M2, E5M2),
                       start=14, end=18, score_scale=FP32_ONE, q=q_rescale, page_code=0,
                       kv=lambda t: tuple(e5m2_row(values, 64)
                                          for values in rescale_kv.get(t, quiet))))

    # ties of r (odd subnormal quotient, l = 2) and of the BF16 output
    q_one = e4m3_row([1.0])[None, :]

    def two_tokens(token):
        return e4m3_row([]), e4m3_row([1.0 + 2 ** -3, 3 * 2.0 ** -9, -(1.0 + 2 ** -3), 0.5])
    cases.append(build("ties_r_subnormal", 309, g=1, d=64, start=0, end=2, q=q_one,
                       kv=two_tokens, out_scale=0x00000003, score_scale=FP32_ONE))
    cases.append(build("ties_out_bf16", 310, g=1, d=64, start=0, end=2, q=q_one, kv=two_tokens,
                       out_scale=fp32_bits(1.0 + 2 ** -5), score_scale=FP32_ONE, bf16_out=1))

    # tie of t: s = 1 + 2^-23 scaled by 1.5
    cases.append(build("ties_t", 330, g=1, d=64, fmts=(E5M2, E5M2, E4M3), start=3, end=5,
                       q=e5m2_row([1.0, 2.0 ** -8], 64)[None, :], score_scale=fp32_bits(1.5),
                       kv=lambda t: (e5m2_row([1.0, 2.0 ** -15], 64), e4m3_row([0.5, -t]))))

    # NaN and infinity in range
    def poison_rows(fmt, rate, seed):
        local = np.random.default_rng(seed)

        def row(size=64):
            data = normal_bytes(local, fmt, size)
            pick = local.random(size) < rate
            data[pick] = poison_bytes(local, fmt, int(pick.sum()))
            return data
        return row
    q_nan = normal_bytes(rng, E4M3, (3, 64))
    q_nan[1, 7] = 0x7F
    cases.append(build("nan_q_row1_e4m3", 311, g=3, d=64, q=q_nan, start=3, end=19))
    q_inf = normal_bytes(rng, E5M2, (2, 128))
    q_inf[0, 100] = 0xFC
    cases.append(build("inf_q_row0_e5m2_bf16", 312, g=2, d=128, fmts=(E5M2, E4M3, E4M3), q=q_inf,
                       start=0, end=16, bf16_out=1))
    def k_poison(token, fmt, size, byte):
        k_row = normal_bytes(rng, fmt, size)
        if token == 20:
            k_row[size - 9] = byte
        return k_row, normal_bytes(rng, fmt, size)
    cases.append(build("nan_k_in_range", 313, g=4, d=128, bf16_out=1, fmts=(E4M3, E5M2, E5M2),
                       start=5, end=24, kv=lambda t: k_poison(t, E5M2, 128, 0xFE)))
    cases.append(build("inf_k_in_range", 326, g=2, d=64, fmts=(E5M2, E5M2, E5M2), start=18,
                       end=22, kv=lambda t: k_poison(t, E5M2, 64, 0x7C)))
    cases.append(build("nan_k_e4m3", 327, g=3, d=64, start=19, end=23,
                       kv=lambda t: k_poison(t, E4M3, 64, 0xFF)))
    v_poison = poison_rows(E5M2, 0.05, 314)
    cases.append(build("nan_inf_v_in_range", 314, g=3, d=64, fmts=(E4M3, E4M3, E5M2), start=10,
                       end=24, kv=lambda t: (normal_bytes(rng, E4M3, 64), v_poison())))
    v_nan = poison_rows(E4M3, 0.05, 315)
    cases.append(build("nan_v_e4m3_bf16", 315, g=2, d=64, start=16, end=30, bf16_out=1,
                       kv=lambda t: (normal_bytes(rng, E4M3, 64), v_nan())))
    cases.append(build("nan_masked_only", 316, g=2, d=128, fmts=(E5M2, E5M2, E5M2), start=7,
                       end=18, page_code=2))

    # range: t = 2^15 - 2^-9 passes, 2^15 and -2^15 fail, and a row fails in a later block
    below = float(np.nextafter(np.float32(2.0 ** 15), np.float32(0)))
    q_edges = np.stack([e5m2_row([1.0], 64), e5m2_row([1.0, 1.0], 64),
                        e5m2_row([-1.0, -1.0], 64), e5m2_row([0.0, 0.0, 1.0], 64)])
    cases.append(build("range_edges", 317, g=4, d=64, fmts=(E5M2, E5M2, E5M2), q=q_edges,
                       start=0, end=16, score_scale=fp32_bits(below / 256),
                       kv=lambda t: (e5m2_row([256.0, 2.0 ** -15, 0.5 * t], 64) if t == 0
                                     else e5m2_row([0.0, 0.0, -0.25 * (t % 4)], 64),
                                     normal_bytes(rng, E5M2, 64))))
    q_range = normal_bytes(rng, E4M3, (4, 64))
    q_range[2] = e4m3_row([448.0])
    q_range[3] = e4m3_row([-448.0])
    cases.append(build("range_two_rows_later_block", 318, g=4, d=64, q=q_range, start=26, end=40,
                       score_scale=fp32_bits(2.0 ** 16 / 448.0 / 448.0),
                       kv=lambda t: (e4m3_row([448.0 if t == 33 else 1.0]),
                                     normal_bytes(rng, E4M3, 64))))
    cases.append(build("range_infinite_t", 319, g=2, d=64, start=0, end=20,
                       score_scale=0x7F7FFFFF, fmts=(E5M2, E5M2, E4M3), sigma=100.0))

    # overflow of the output in FP32 and BF16, and the largest out_scale with l = 1/2
    out_max = 0x7E7FFFFF
    cases.append(build("overflow_fp32", 320, g=3, d=64, fmts=(E4M3, E4M3, E5M2), start=0, end=16,
                       out_scale=out_max, sigma=20000.0))

    def bf16_edge(token):
        return e4m3_row([]), e4m3_row([4.0, 4.5, 5.0, -4.5, 3.5, -5.0])
    cases.append(build("overflow_bf16_edge", 321, g=1, d=64, q=np.zeros((1, 64), np.uint8),
                       start=0, end=1, kv=bf16_edge, bf16_out=1, score_scale=FP32_ONE,
                       out_scale=fp32_bits(float.fromhex("0x1.ffp127") / 4.5)))
    q_half = np.stack([e4m3_row([1.0]), e4m3_row([1.0])])

    def half_l(token):
        return e4m3_row([2.0 ** -9]), (e4m3_row([]) if token == 7
                                        else normal_bytes(rng, E4M3, 64))
    cases.append(build("out_scale_max_l_half_zero_v", 322, g=2, d=64, q=q_half, start=7, end=8,
                       kv=half_l, out_scale=out_max, score_scale=fp32_bits(2.0 ** -2)))
    cases.append(build("out_scale_min_bf16", 323, g=2, d=64, q=q_half, start=7, end=9,
                       kv=half_l, out_scale=0xFE7FFFFF, score_scale=fp32_bits(2.0 ** -2),
                       bf16_out=1))
    cases.append(build("large_rescale_e5m2", 324, g=8, d=64, fmts=(E5M2, E5M2, E5M2), start=9,
                       end=40, sigma=40.0, score_scale=fp32_bits(2.0 ** -2)))
    return cases


def error_cases():
    good = make_config(2, 64)
    specs = [
        ("desc_align", dict(desc_addr=0x1000 + 8)),
        ("g_zero", dict(config=make_config(0, 64))),
        ("g_nine", dict(config=make_config(9, 64, page_code=7))),
        ("d_code_2", dict(config=make_config(2, 2))),
        ("d_code_3_and_format", dict(config=make_config(2, 3, v=2))),
        ("format_q", dict(config=make_config(2, 64, q=3))),
        ("format_v", dict(config=make_config(2, 64, v=2, page_code=5))),
        ("page_code_5", dict(config=make_config(2, 64, page_code=5, page_shift=5))),
        ("page_code_7", dict(config=make_config(2, 64, page_code=7))),
        ("shift_5", dict(config=make_config(2, 64, page_shift=5), desc_fields=dict(end=0))),
        ("shift_0", dict(config=make_config(2, 64, page_shift=0))),
        ("range_equal", dict(desc_fields=dict(start=40, end=40, stride=3))),
        ("range_below", dict(desc_fields=dict(start=0xFFFFFFFF, end=1))),
        ("align_q", dict(desc_fields=dict(q_addr=0x1020))),
        ("align_bt", dict(desc_fields=dict(bt_addr=0x1002, stride=32))),
        ("align_v", dict(desc_fields=dict(v_base=0x1001))),
        ("stride_32", dict(desc_fields=dict(stride=0x1020))),
        ("reserved_bit23", dict(config=good | 1 << 23, desc_fields=dict(score_scale=0x7FC00000))),
        ("reserved_bit31", dict(config=good | 1 << 31)),
        ("score_scale_inf", dict(desc_fields=dict(score_scale=0xFF800000, out_scale=0x7F800000))),
        ("score_scale_nan", dict(desc_fields=dict(score_scale=0x7FC00001))),
        ("out_scale_2p126", dict(desc_fields=dict(out_scale=0x7E800000))),
        ("out_scale_minus_2p126", dict(desc_fields=dict(out_scale=0xFE800000))),
        ("out_scale_nan", dict(desc_fields=dict(out_scale=0x7FFFFFFF))),
    ]
    return [build(f"error_{name}", 400 + i, g=2, d=64, **spec) for i, (name, spec) in
            enumerate(specs)]


def exp2_lines():
    return "".join(f"{value:05x}\n" for value in att_ref.EXP2_TABLE)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="dv/att_tests/cases")
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    groups = dict(zip(CASE_FILES, (format_cases, shape_cases, special_cases, error_cases)))
    header = "# Generated by dv/att_scripts/gen_att_cases.py\n"
    causes = set()
    for file_name, make in groups.items():
        cases = make()
        text = header + "".join(text for text, _ in cases)
        (out / f"{file_name}.txt").write_text(text)
        causes |= {result["cause"] for _, result in cases}
        flags = [result["flags"] for _, result in cases if result["status"] == 0]
        print(f"{file_name}: {len(cases)} cases, {len(text)} bytes, flags {sorted(set(flags))}")
    generated = "// Generated by dv/att_scripts/gen_att_cases.py, do not edit.\n"
    (out / "att_ref_index.txt").write_text(
        generated + "".join(f"{name}.txt\n" for name in CASE_FILES))
    (out / "att_ref_exp2.txt").write_text(generated + exp2_lines())
    print("ties:", dict(sorted(att_ref.ties.items())))
    print("causes:", sorted(causes))
    missing = {"score", "t", "grid", "p", "l", "o", "r", "out", "out_bf16"} - set(att_ref.ties)
    if missing or causes != set(range(13)):
        print(f"missing ties {sorted(missing)} or causes", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
