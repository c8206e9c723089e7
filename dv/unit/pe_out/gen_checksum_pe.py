#!/usr/bin/env python3
"""Vectors for the output array's checksum PE.

    gen_checksum_pe.py OUT_FILE [--count N] [--seed S]

One row a line: P (16 P16, 96 digits) vsum (16 FP32) vabs (16 FP32) alpha C A
Cx Ax, all hexadecimal. Directed rows come first, each after a comment line.
Cx and Ax follow Numerics, Output checksum, computed with the FP32 operations
and dot4 of the reference model.
"""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import rzf_arith as fa  # noqa: E402
from rzf_vectors import p16_field, pack  # noqa: E402

KEYS = 16
F32_MAX = 0x7F7FFFFF
F32_MIN_NORMAL = 0x00800000
F32_NEG_ZERO = 0x80000000
F32_ONE = 0x3F800000


def expected(p, vsum, vabs, alpha, c, a):
    """Cx and Ax of rows p (n, 16) P16 as FP32 bits against vsum and vabs (n, 16)."""
    rows = p.shape[0]
    results = []
    for state, column in ((c, vsum), (a, vabs)):
        total = fa.fmul(alpha, state)
        product, exponent = fa.rounded_products(p, column)
        terms = fa.dot4(product.reshape(rows, 4, 4), exponent.reshape(rows, 4, 4))
        for group in range(4):
            total = fa.fadd(total, terms[:, group])
        results.append(total)
    return results


def f32(rng, shape, low=100, high=150, negative=True):
    exponent = rng.integers(low, high, shape).astype(np.uint32)
    bits = (exponent << 23) | rng.integers(0, 1 << 23, shape).astype(np.uint32)
    if negative:
        bits |= rng.integers(0, 2, shape).astype(np.uint32) << 31
    return bits.astype(np.uint32)


def probabilities(rng, shape):
    x = -np.abs(rng.standard_normal(shape)) * rng.choice([1.0, 8.0, 60.0], shape)
    x = np.where(rng.random(shape) < 0.15, -np.inf, x)
    return fa.p16(fa.exp2(x.astype(np.float32).view(np.uint32)))


def random_rows(rng, count):
    p = probabilities(rng, (count, KEYS))
    vsum = f32(rng, (count, KEYS), 110, 140)
    vabs = f32(rng, (count, KEYS), 110, 140, negative=False)
    alpha = fa.p16(fa.exp2((-np.abs(rng.standard_normal(count)) * 20).astype(np.float32).view(np.uint32)))
    alpha = np.where(rng.random(count) < 0.2, np.uint32(F32_ONE), alpha).astype(np.uint32)
    c = f32(rng, count, 110, 145)
    a = f32(rng, count, 110, 145, negative=False)
    # Wide exponent spread in some rows, so that dot4 truncates and flushes
    spread = rng.random(count) < 0.3
    vsum = np.where(spread[:, None], f32(rng, (count, KEYS), 1, 254), vsum)
    vabs = np.where(spread[:, None], f32(rng, (count, KEYS), 1, 254, negative=False), vabs)
    first = rng.random(count) < 0.1
    c = np.where(first, np.uint32(0), c)
    a = np.where(first, np.uint32(0), a)
    return p, vsum, vabs, alpha, c.astype(np.uint32), a.astype(np.uint32)


def directed_rows(rng):
    """(note, p, vsum, vabs, alpha, c, a) for the cases a random draw rarely hits."""
    cases = []

    def base():
        p, vsum, vabs, alpha, c, a = random_rows(rng, 1)
        return p[0], vsum[0], vabs[0], alpha[0], c[0], a[0]

    p, vsum, vabs, alpha, c, a = base()
    cases.append(("all P zero", np.zeros(KEYS, np.uint32), vsum, vabs, alpha, c, a))
    p, vsum, vabs, alpha, c, a = base()
    vsum[5] = fa.F32_NAN
    cases.append(("NaN in vsum", p, vsum, vabs, alpha, c, a))
    p, vsum, vabs, alpha, c, a = base()
    p[3] = 0
    vsum[3] = fa.F32_POS_INF
    vabs[3] = fa.F32_POS_INF
    cases.append(("infinity against P = 0", p, vsum, vabs, alpha, c, a))
    p, vsum, vabs, alpha, c, a = base()
    p[:] = F32_ONE
    vsum[8], vsum[9] = fa.F32_POS_INF, fa.F32_NEG_INF
    cases.append(("infinities of both signs in one group", p, vsum, vabs, alpha, c, a))
    p, vsum, vabs, alpha, c, a = base()
    cases.append(("alpha NaN on a first slice", p, vsum, vabs, np.uint32(fa.F32_NAN), np.uint32(0), np.uint32(0)))
    p, vsum, vabs, alpha, c, a = base()
    cases.append(("C = -0 with alpha 1", np.zeros(KEYS, np.uint32), vsum, vabs, np.uint32(F32_ONE),
                  np.uint32(F32_NEG_ZERO), np.uint32(F32_NEG_ZERO)))
    p, vsum, vabs, alpha, c, a = base()
    p[:] = F32_ONE
    vsum[:] = F32_MAX
    vabs[:] = F32_MAX
    cases.append(("sum overflows to infinity", p, vsum, vabs, alpha, c, a))
    p, vsum, vabs, alpha, c, a = base()
    vsum[:] = F32_MIN_NORMAL
    vabs[:] = F32_MIN_NORMAL
    cases.append(("products flush to zero", p, vsum, vabs, alpha, np.uint32(0), np.uint32(0)))
    p, vsum, vabs, alpha, c, a = base()
    p[:] = F32_ONE
    vsum[0::2] = vsum[1::2] ^ np.uint32(0x80000000)
    cases.append(("exact cancellation in every group", p, vsum, vabs, np.uint32(0), c, a))
    p, vsum, vabs, alpha, c, a = base()
    vsum[0] = 0x7F000000
    vsum[1:4] = 0x33800000
    cases.append(("small products truncated below the largest", p, vsum, vabs, alpha, c, a))
    return cases


def main(argv):
    parser = argparse.ArgumentParser(description="Checksum PE vectors from the reference model.")
    parser.add_argument("out_file")
    parser.add_argument("--count", type=int, default=3000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv[1:])
    rng = np.random.default_rng(args.seed)

    lines = []

    def emit(p, vsum, vabs, alpha, c, a):
        p = np.atleast_2d(p).astype(np.uint32)
        vsum = np.atleast_2d(vsum).astype(np.uint32)
        vabs = np.atleast_2d(vabs).astype(np.uint32)
        alpha, c, a = (np.atleast_1d(np.asarray(x, dtype=np.uint32)) for x in (alpha, c, a))
        cx, ax = expected(p, vsum, vabs, alpha, c, a)
        for row in range(p.shape[0]):
            lines.append(
                f"{pack(p16_field(p[row]), 24)} {pack(vsum[row], 32)} {pack(vabs[row], 32)} "
                f"{alpha[row]:08x} {c[row]:08x} {a[row]:08x} {cx[row]:08x} {ax[row]:08x}\n"
            )

    for note, *row in directed_rows(rng):
        lines.append(f"# {note}\n")
        emit(*row)
    emit(*random_rows(rng, args.count))
    Path(args.out_file).parent.mkdir(parents=True, exist_ok=True)
    Path(args.out_file).write_text("".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
