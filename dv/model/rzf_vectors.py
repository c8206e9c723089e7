#!/usr/bin/env python3
"""Test vectors for the unit testbenches of the compute units.

    rzf_vectors.py OUT_DIR [--count N] [--seed S]

writes the files below into OUT_DIR (created if missing). Every line is one
vector of blank-separated hexadecimal fields without prefix; a field that
packs several elements holds element n at bits W*n+W-1 .. W*n (element 0 in
the least significant bits), as in the RTL buses, and is written with its
full width in digits. FP32 fields are 8 digits, BF16 4, P16 6 (the top 24
bits of the FP32 pattern), flags 1. Lines that start with '#' are comments.
The same seed gives the same files.

dot4.txt
    kind a b result
    kind 0: a and b are 4 BF16 (16 digits each), W = 16.
    kind 1: a is 4 BF16 (V), b is 4 P16 (24 digits), W = 24.
    kind 2: a is 4 BF16, b is 4 FP32 (32 digits); each product is rounded
    with R32 first (checksum columns).
    result is the FP32 dot4.

score_pe.txt
    d q k s
    d is the head dimension (2 digits); q and k are d BF16 each (d*4
    digits); s is the FP32 score with the two-partial-sum schedule.

score_checksum.txt
    d q x cs
    the checksum column of the score array: q is d BF16, x is d FP32 (ksum
    or kabs, d*8 digits), cs the FP32 result with R32-rounded products and
    the score PE schedule.

exp2.txt
    y result

softmax_row.txt
    first bias_on causal row_pos key_base len_k offset c m_old l_old s b
    mask x m_new l_new alpha p
    One row of one slice. first, bias_on and causal are flags; row_pos,
    key_base, len_k and offset are 8 digits (offset two's complement); c is
    scale (*) LOG2E; s is 16 FP32 scores (128 digits); b is 16 BF16 bias
    values (64 digits, ignored unless bias_on). mask is 16 bits (4 digits,
    bit j set when key j is masked); x is the 16 FP32 values after masking;
    p is 16 P16 (96 digits). With first set, m_old and l_old are ignored
    (given as -inf and +0).

output_pe.txt
    first alpha o_old p v o_new
    One output PE column over one tile: p is 16 P16 (96 digits), v the 16
    BF16 V values of the column (64 digits). With first set, o_old is
    ignored (the base is +0).

output_checksum.txt
    first alpha c_old p x cx
    The checksum column of the output array: x is 16 FP32 (vsum or vabs,
    128 digits), products rounded with R32. With first set, c_old is +0.

tile_checksum.txt
    d k v ksum kabs vsum vabs
    k and v are tiles of 16 keys of d BF16 (key j at bits 16dj and up, 64d
    digits each); ksum and kabs are d FP32, vsum and vabs 16 FP32.

check.txt
    observed expected bound pass finite
    One checksum comparison: pass is |observed (-) expected| <= (bound (*)
    2^-17) (+) 2^-116, finite is 1 when that tolerance is finite (a check
    with finite 0 is skipped).

recip_lg.txt
    l recip lg
    recip(l) and lg(l) for positive l.

normalizer_row.txt
    d out_fp32 m l o out lse flags c a
    o is d FP32 (d*8 digits); out is the output row as written to memory,
    d BF16 (d*4 digits) or with out_fp32 d FP32 (d*8 digits); lse the FP32
    log-sum-exp; flags bit 0 NaN row, bit 1 fully masked row, bit 2 an
    infinite output element; c and a the row state's C and A, the output
    array's sums of o, which the drain check passes.
"""

import argparse
import sys
from pathlib import Path

import numpy as np

import rzf_arith as fa

HEAD_DIMS = (32, 48, 64, 80, 96, 112, 128)


def pack(values, width):
    """Hex string of values packed element 0 first at the low end."""
    total = 0
    for index, value in enumerate(np.asarray(values).ravel().tolist()):
        total |= (int(value) & ((1 << width) - 1)) << (width * index)
    digits = width * np.asarray(values).size // 4
    return f"{total:0{digits}x}"


def h8(value):
    return f"{int(value) & 0xFFFFFFFF:08x}"


def p16_field(bits):
    return np.asarray(bits, dtype=np.uint32) >> 8


# ----------------------------------------------------------------------------
# Operand sources


def bf16_values(rng, shape, spread=8, special=0.0):
    """BF16 patterns with exponents spread around 1.0, some zeros, denormals and specials."""
    exponent = rng.integers(127 - spread, 127 + spread + 1, shape)
    bits = (rng.integers(0, 2, shape) << 15) | (exponent << 7) | rng.integers(0, 128, shape)
    pick = rng.random(shape)
    bits = np.where(pick < special * 0.4, rng.choice([0x0000, 0x8000, 0x0003, 0x8041], shape), bits)
    odd = (pick >= special * 0.4) & (pick < special)
    bits = np.where(odd, rng.choice([0x7F80, 0xFF80, 0x7FC0, 0xFFC1, 0x7F7F, 0x0080], shape), bits)
    return bits.astype(np.uint16)


def f32_values(rng, shape, spread=8):
    exponent = rng.integers(127 - spread, 127 + spread + 1, shape).astype(np.uint32)
    bits = (rng.integers(0, 2, shape).astype(np.uint32) << 31) | (exponent << 23)
    return (bits | rng.integers(0, 1 << 23, shape).astype(np.uint32)).astype(np.uint32)


def probabilities(rng, shape):
    """P16 values as the softmax makes them: exp2 of non-positive x, some zeros."""
    x = -np.abs(rng.standard_normal(shape)) * rng.choice([1.0, 4.0, 30.0], shape)
    x = np.where(rng.random(shape) < 0.1, -np.inf, x)
    return fa.p16(fa.exp2(x.astype(np.float32).view(np.uint32)))


# ----------------------------------------------------------------------------
# Files


def dot4_lines(rng, count):
    lines = []
    for kind in range(3):
        a = bf16_values(rng, (count, 4), spread=10, special=0.05)
        # cancellation: some b lanes mirror a with the sign flipped
        if kind == 0:
            b = bf16_values(rng, (count, 4), spread=10, special=0.05)
            mirror = rng.random((count, 4)) < 0.2
            b = np.where(mirror, a ^ np.uint16(0x8000), b).astype(np.uint16)
            result = fa.dot4(*fa.bf16_products(a, b))
            fields = [pack(row, 16) for row in b]
        elif kind == 1:
            b = probabilities(rng, (count, 4))
            result = fa.dot4(*fa.p16_products(b, a))
            fields = [pack(p16_field(row), 24) for row in b]
        else:
            b = f32_values(rng, (count, 4), spread=60)
            result = fa.dot4(*fa.rounded_products(fa.bf16_to_f32(a), b))
            fields = [pack(row, 32) for row in b]
        for row in range(count):
            lines.append(f"{kind} {pack(a[row], 16)} {fields[row]} {h8(result[row])}")
    return lines


def score_pe_lines(rng, count):
    lines = []
    for index in range(count):
        d = HEAD_DIMS[index % len(HEAD_DIMS)]
        q = bf16_values(rng, (1, d), spread=3, special=0.002)
        k = bf16_values(rng, (1, d), spread=3, special=0.002)
        s = fa.scores(q, k)[0, 0]
        lines.append(f"{d:02x} {pack(q, 16)} {pack(k, 16)} {h8(s)}")
    return lines


def score_checksum_lines(rng, count):
    lines = []
    for index in range(count):
        d = HEAD_DIMS[index % len(HEAD_DIMS)]
        q = bf16_values(rng, (1, d), spread=3, special=0.002)
        x = f32_values(rng, (1, d), spread=6)
        product, exponent = fa.rounded_products(fa.bf16_to_f32(q), x)
        cs = fa.score_schedule(product, exponent)[0]
        lines.append(f"{d:02x} {pack(q, 16)} {pack(x, 32)} {h8(cs)}")
    return lines


def exp2_lines(rng, count):
    specials = [0x7FC00000, 0xFFC00001, 0xFF800000, 0x7F800000, 0, 0x80000000]
    values = [-127.0, -126.0, -1.0, 1.0, 127.0, 127.99999, 128.0, -126.99999, 2.0**-27, -(2.0**-27), -(2.0**-26)]
    y = np.concatenate(
        [
            np.array(specials, dtype=np.uint32),
            np.array(values, dtype=np.float32).view(np.uint32),
            rng.uniform(-126.0, 0.0, count).astype(np.float32).view(np.uint32),
            rng.uniform(-131.0, 131.0, count // 4).astype(np.float32).view(np.uint32),
            (-(2.0 ** -rng.uniform(0, 28, count // 4))).astype(np.float32).view(np.uint32),
            rng.integers(0, 1 << 32, count // 8, dtype=np.uint64).astype(np.uint32),
        ]
    )
    result = fa.exp2(y)
    return [f"{h8(a)} {h8(b)}" for a, b in zip(y, result)]


def softmax_row_lines(rng, count):
    lines = []
    for _ in range(count):
        first = rng.random() < 0.3
        bias_on = rng.random() < 0.4
        causal = rng.random() < 0.5
        len_k = int(rng.integers(1, 200))
        key_base = int(rng.integers(0, max(1, -(-len_k // 16)))) * 16
        row_pos = int(rng.integers(0, 200))
        offset = int(rng.integers(-40, 40))
        scale = np.float32(rng.choice([0.125, 0.0883883, 1.0, 0.3, 2.0**-20, 40.0]))
        c = fa.scale_constant(np.uint32(scale.view(np.uint32)))

        s = (rng.standard_normal(16) * rng.choice([1.0, 8.0, 60.0])).astype(np.float32).view(np.uint32)
        if rng.random() < 0.05:
            s[rng.integers(0, 16)] = rng.choice([0x7FC00000, 0x7F800000, 0xFF800000, 0x80000000])
        b = bf16_values(rng, (16,), spread=4, special=0.02)

        if first:
            m_old, l_old = fa.F32_NEG_INF, 0
        else:
            m_old = rng.choice(
                [
                    fa.F32_NEG_INF,
                    int(np.float32(rng.standard_normal() * 10).view(np.uint32)),
                    int(np.float32(-130.0).view(np.uint32)),
                    int(np.float32(200.0).view(np.uint32)),
                ]
            )
            l_old = 0 if m_old == fa.F32_NEG_INF else int(np.float32(rng.uniform(1.0, 300.0)).view(np.uint32))

        keys = key_base + np.arange(16)
        mask = keys >= len_k
        if causal:
            mask |= keys > row_pos + offset
        x = fa.softmax_x(s[None], c, mask[None], b[None] if bias_on else None)
        m_old_row = np.array([m_old], dtype=np.uint32)
        m_new, l_new, alpha, p = fa.softmax_step(x, m_old_row, np.array([l_old], dtype=np.uint32))
        mask_bits = int(np.sum(mask.astype(np.int64) << np.arange(16)))
        lines.append(
            " ".join(
                [
                    f"{int(first)}",
                    f"{int(bias_on)}",
                    f"{int(causal)}",
                    h8(row_pos),
                    h8(key_base),
                    h8(len_k),
                    h8(offset),
                    h8(c),
                    h8(m_old),
                    h8(l_old),
                    pack(s, 32),
                    pack(b, 16),
                    f"{mask_bits:04x}",
                    pack(x[0], 32),
                    h8(m_new[0]),
                    h8(l_new[0]),
                    h8(alpha[0]),
                    pack(p16_field(p[0]), 24),
                ]
            )
        )
    return lines


def output_pe_lines(rng, count):
    first = rng.random(count) < 0.25
    y = -np.abs(rng.standard_normal(count)) * rng.choice([0.5, 10.0, 140.0], count)
    alpha = fa.exp2(y.astype(np.float32).view(np.uint32))
    alpha = np.where(rng.random(count) < 0.2, np.uint32(fa.F32_ONE), alpha).astype(np.uint32)
    o_old = f32_values(rng, (count,), spread=6)
    p = probabilities(rng, (count, 16))
    v = bf16_values(rng, (count, 16), spread=6, special=0.01)
    lines = []
    for row in range(count):
        one = slice(row, row + 1)
        new = fa.output_pe(p[one], v[row].reshape(16, 1), alpha[one], o_old[row].reshape(1, 1), first[one])
        old = 0 if first[row] else o_old[row]
        probability = pack(p16_field(p[row]), 24)
        lines.append(f"{int(first[row])} {h8(alpha[row])} {h8(old)} {probability} {pack(v[row], 16)} {h8(new[0, 0])}")
    return lines


def output_checksum_lines(rng, count):
    lines = []
    first = rng.random(count) < 0.25
    alpha = fa.exp2((-np.abs(rng.standard_normal(count)) * 8).astype(np.float32).view(np.uint32))
    c_old = f32_values(rng, (count,), spread=8)
    p = probabilities(rng, (count, 16))
    x = f32_values(rng, (count, 16), spread=10)
    for row in range(count):
        old = np.uint32(0) if first[row] else c_old[row]
        product, exponent = fa.rounded_products(p[row], x[row])
        terms = fa.dot4(product.reshape(4, 4), exponent.reshape(4, 4))
        total = fa.fmul(alpha[row], old)
        for g in range(4):
            total = fa.fadd(total, terms[g])
        probability = pack(p16_field(p[row]), 24)
        lines.append(f"{int(first[row])} {h8(alpha[row])} {h8(old)} {probability} {pack(x[row], 32)} {h8(total)}")
    return lines


def tile_checksum_lines(rng, count):
    lines = []
    for index in range(count):
        d = HEAD_DIMS[index % len(HEAD_DIMS)]
        k = bf16_values(rng, (16, d), spread=5, special=0.002)
        v = bf16_values(rng, (16, d), spread=5, special=0.002)
        ksum, kabs, vsum, vabs = fa.tile_checksums(k, v)
        sums = " ".join(pack(values, 32) for values in (ksum, kabs, vsum, vabs))
        lines.append(f"{d:02x} {pack(k, 16)} {pack(v, 16)} {sums}")
    return lines


def check_lines(rng, count):
    expected = f32_values(rng, (count,), spread=20)
    bound = fa.f32_abs(fa.fmul(expected, np.uint32(0x3F800000 + (5 << 23))))
    # observed near expected, with differences around the tolerance
    offset = fa.fmul(bound, (rng.uniform(-2.0, 2.0, count) * 2.0**-17).astype(np.float32).view(np.uint32))
    observed = fa.fadd(expected, offset)
    pick = rng.random(count)
    observed = np.where(pick < 0.03, np.uint32(fa.F32_POS_INF), observed).astype(np.uint32)
    bound = np.where((pick > 0.97), np.uint32(fa.F32_NAN), bound).astype(np.uint32)
    tiny = rng.random(count) < 0.1
    expected = np.where(tiny, np.uint32(0), expected).astype(np.uint32)
    observed = np.where(tiny, (rng.uniform(0, 2, count) * 2.0**-116).astype(np.float32).view(np.uint32), observed)
    passes, finite = fa.check_passes(observed, expected, bound)
    rows = zip(observed, expected, bound, passes, finite)
    return [f"{h8(o)} {h8(e)} {h8(b)} {int(ok)} {int(fin)}" for o, e, b, ok, fin in rows]


def recip_lg_lines(rng, count):
    l = np.concatenate(
        [
            np.array([fa.F32_ONE, 0x3FFC0554, 0x40000000, 0x4F800000, fa.F32_POS_INF], dtype=np.uint32),
            rng.integers(fa.F32_ONE, 0x4F800000, count, dtype=np.uint32),
        ]
    ).astype(np.uint32)
    return [f"{h8(a)} {h8(b)} {h8(c)}" for a, b, c in zip(l, fa.recip(l), fa.lg(l))]


def normalizer_row_lines(rng, count):
    lines = []
    for index in range(count):
        d = HEAD_DIMS[index % len(HEAD_DIMS)]
        out_fp32 = bool(index % 2)
        kind = rng.random()
        m = np.float32(rng.standard_normal() * 20).view(np.uint32)
        l = np.float32(rng.uniform(1.0, 2000.0)).view(np.uint32)
        o = f32_values(rng, (1, d), spread=10)
        if kind < 0.05:
            m, l = np.uint32(fa.F32_NEG_INF), np.uint32(0)
        elif kind < 0.08:
            m = np.uint32(fa.F32_NAN)
        elif kind < 0.11:
            o[0, rng.integers(0, d)] = fa.F32_POS_INF
        elif kind < 0.13:
            o[0, :4] = [0x7F7FFFFF, 0xFF7FFFFF, 0x00800000, 0x80800000]
            l = np.uint32(fa.F32_ONE)
        lines.append(normalizer_row_line(d, out_fp32, m, l, o))
    return lines


def normalizer_row_line(d, out_fp32, m, l, o):
    """One normalizer vector: the row's inputs, its output row, LSE and flags, and the sums of O."""
    out, lse, masked = fa.normalize(np.array([m]), np.array([l]), o)
    if out_fp32:
        row, nonfinite = pack(out[0], 32), out[0]
    else:
        rounded = fa.f32_to_bf16(out[0])
        row, nonfinite = pack(rounded, 16), fa.bf16_to_f32(rounded)
    nan_row = bool(fa.f32_is_nan(out[0]).all())
    flags = int(nan_row) | (int(masked[0]) << 1) | (int(fa.f32_is_inf(nonfinite).any()) << 2)
    c_sum = fa.chunk_sum(o)
    a_sum = fa.chunk_sum(fa.f32_abs(o))
    return (f"{d:02x} {int(out_fp32)} {h8(m)} {h8(l)} {pack(o[0], 32)} {row} {h8(lse[0])} {flags:x} "
            f"{h8(c_sum[0])} {h8(a_sum[0])}")


GENERATORS = {
    "dot4.txt": (dot4_lines, 1.0),
    "score_pe.txt": (score_pe_lines, 0.25),
    "score_checksum.txt": (score_checksum_lines, 0.1),
    "exp2.txt": (exp2_lines, 2.0),
    "softmax_row.txt": (softmax_row_lines, 0.5),
    "output_pe.txt": (output_pe_lines, 0.5),
    "output_checksum.txt": (output_checksum_lines, 0.25),
    "tile_checksum.txt": (tile_checksum_lines, 0.05),
    "check.txt": (check_lines, 0.5),
    "recip_lg.txt": (recip_lg_lines, 1.0),
    "normalizer_row.txt": (normalizer_row_lines, 0.25),
}


def generate(out_dir, count=2000, seed=1):
    out_dir = Path(out_dir)
    out_dir.mkdir(parents=True, exist_ok=True)
    for index, (name, (generator, share)) in enumerate(GENERATORS.items()):
        rng = np.random.default_rng([seed, index])
        lines = generator(rng, max(8, int(count * share)))
        (out_dir / name).write_text("\n".join(lines) + "\n")


def main(argv):
    parser = argparse.ArgumentParser(description="Write unit-test vectors from the reference model.")
    parser.add_argument("out_dir")
    parser.add_argument("--count", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv[1:])
    generate(args.out_dir, args.count, args.seed)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
