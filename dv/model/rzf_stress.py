#!/usr/bin/env python3
"""False-alarm stress of the score, output and drain checks.

Drives fault-free slices through the model's check arithmetic with inputs
built to approach the tolerances and reports every failing check (a false
alarm) and the worst margin, the observed difference as a fraction of the
tolerance. Usage: rzf_stress.py [--checks N] [--seed S] [--dump DIR]
"""

import argparse
import json
import os
import sys
import time

import numpy as np

import rzf_arith as fa

HEAD_DIMS = (32, 48, 64, 80, 96, 112, 128)
TILE = 16


# ----------------------------------------------------------------------------
# Inputs


def bf16_bits(rng, shape, exp_low, exp_high, sign=True):
    """BF16 patterns with unbiased exponents drawn from [exp_low, exp_high]."""
    exponent = rng.integers(exp_low, exp_high + 1, shape)
    exponent = np.clip(exponent + 127, 1, 254).astype(np.uint16)
    fraction = rng.integers(0, 128, shape).astype(np.uint16)
    signs = rng.integers(0, 2, shape).astype(np.uint16) if sign else np.zeros(shape, np.uint16)
    return (signs << 15) | (exponent << 7) | fraction


def negate_bf16(bits):
    return (np.asarray(bits, dtype=np.uint16) ^ np.uint16(0x8000)).astype(np.uint16)


def cancelling_keys(rng, d, exp_low, exp_high):
    """Keys in opposite pairs, the second of each nudged by one ulp or less."""
    half = bf16_bits(rng, (TILE // 2, d), exp_low, exp_high)
    nudge = rng.integers(-1, 2, half.shape).astype(np.int32)
    twin = negate_bf16(half).astype(np.int32) + nudge
    twin = np.where((twin & 0x7F80) == 0, negate_bf16(half), twin).astype(np.uint16)
    return np.concatenate([half, twin])


def p16_row(rng, rows, low):
    """P16 rows with values in [2^low, 1], some exactly 1 and some 0."""
    value = 2.0 ** rng.uniform(low, 0, (rows, TILE))
    value[rng.random((rows, TILE)) < 0.05] = 1.0
    value[rng.random((rows, TILE)) < 0.05] = 0.0
    return fa.p16(fa.r32(value))


def f32_bits(rng, shape, exp_low, exp_high):
    value = rng.choice([-1.0, 1.0], shape) * (1 + rng.random(shape)) * 2.0 ** rng.integers(
        exp_low, exp_high + 1, shape
    )
    return fa.r32(value)


# ----------------------------------------------------------------------------
# Checks with their margins


def margin(observed, expected, bound):
    """Pass, run flag and |observed (-) expected| / tolerance of each row."""
    passes, finite = fa.check_passes(observed, expected, bound)
    difference = np.abs(fa.f32_value(fa.fsub(observed, expected)))
    tolerance = fa.f32_value(fa.fadd(fa.fmul(bound, fa.TOL_REL), fa.TOL_ABS))
    with np.errstate(invalid="ignore", divide="ignore"):
        ratio = np.where(finite, difference / tolerance, 0.0)
    return passes, finite, ratio


def score_checks(q, k):
    """Score checks of rows q against tile k, with cs and ca as the array forms them."""
    s = fa.scores(q, k)
    k32 = fa.bf16_to_f32(k)
    ksum = fa.sum16(k32.T)
    kabs = fa.sum16(fa.bf16_to_f32(fa.bf16_abs(k)).T)
    product, exponent = fa.rounded_products(fa.bf16_to_f32(q), ksum[None, :])
    cs = fa.score_schedule(product, exponent)
    product, exponent = fa.rounded_products(fa.bf16_to_f32(fa.bf16_abs(q)), kabs[None, :])
    ca = fa.score_schedule(product, exponent)
    passes, finite, ratio = margin(fa.sum16(s), cs, ca)
    reference, _ = fa.score_check(q, ksum, kabs, s)
    assert np.array_equal(reference | ~finite, passes | ~finite)
    return s, passes, finite, ratio


def output_checks(p, v, alpha, o_old, c_old, a_old, first):
    """Output checks of one slice; returns O, C, A and the check results."""
    o_new = fa.output_pe(p, v, alpha, o_old, first)
    _, vsum, vabs = None, *fa.tile_checksums(np.zeros((TILE, v.shape[1]), np.uint16), v)[2:]
    passes, finite, c_new, a_new = fa.output_check(p, vsum, vabs, alpha, c_old, a_old, first, o_new)
    rows = p.shape[0]
    c_base = fa.fmul(alpha, np.where(first, np.uint32(0), c_old))
    a_base = fa.fmul(alpha, np.where(first, np.uint32(0), a_old))
    expected = []
    for base, column in ((c_base, vsum), (a_base, vabs)):
        product, exponent = fa.rounded_products(p, column[None, :])
        terms = fa.dot4(product.reshape(rows, 4, 4), exponent.reshape(rows, 4, 4))
        total = base
        for g in range(4):
            total = fa.fadd(total, terms[:, g])
        expected.append(total)
    mine, run, ratio = margin(c_new, expected[0], expected[1])
    assert np.array_equal(mine | ~run, passes | ~finite)
    return o_new, c_new, a_new, passes, finite, ratio


def drain_checks(o, c, a):
    passes, finite = fa.drain_check(o, c, a)
    _, _, ratio = margin(fa.chunk_sum(o), c, a)
    return passes, finite, ratio


# ----------------------------------------------------------------------------
# Scenarios, each one batch of rows against one tile


class Tally:
    def __init__(self):
        self.run = {}
        self.skipped = {}
        self.worst = {}
        self.alarms = []

    def add(self, kind, scenario, passes, finite, ratio, context):
        key = f"{kind}/{scenario}"
        self.run[key] = self.run.get(key, 0) + int(finite.sum())
        self.skipped[key] = self.skipped.get(key, 0) + int((~finite).sum())
        if finite.any():
            worst = float(np.max(np.where(finite, ratio, 0.0)))
            if worst > self.worst.get(key, -1.0):
                self.worst[key] = worst
        for row in np.nonzero(finite & ~passes)[0][:4]:
            self.alarms.append((key, context(row)))

    @property
    def checks(self):
        return sum(self.run.values()) + sum(self.skipped.values())


def tile_row_context(q, k, row):
    return {"q": q[row].tolist(), "k": k.tolist()}


def slice_context(p, v, alpha, o_old, first, row):
    return {
        "p": p[row].tolist(),
        "v": v.tolist(),
        "alpha": int(alpha[row]),
        "o_old": o_old[row].tolist(),
        "first": bool(first[row]),
    }


def score_scenario(rng, tally, name, d, rows):
    if name == "random":
        q = bf16_bits(rng, (rows, d), -8, 8)
        k = bf16_bits(rng, (TILE, d), -8, 8)
    elif name == "cancel":
        q = bf16_bits(rng, (rows, d), -4, 4)
        k = cancelling_keys(rng, d, -4, 4)
    elif name == "edge_high":
        # Products near 2^126, so that scores and their sums meet the
        # overflow boundary
        q = bf16_bits(rng, (rows, d), 48 + rng.integers(0, 8, (rows, 1)), 60)
        k = bf16_bits(rng, (TILE, d), 52, 62)
    elif name == "edge_low":
        # Products near 2^-126 and below, which flush
        q = bf16_bits(rng, (rows, d), -66, -56)
        k = bf16_bits(rng, (TILE, d), -66, -56)
    elif name == "flush":
        # Every dot4 of the score PE just below 2^-126, so that each flushes
        # and loses almost 2^-126, while the checksum column, which sums the
        # keys first, keeps the whole value
        q = np.full((rows, d), np.uint16((127 - 63) << 7), dtype=np.uint16)
        k = np.zeros((TILE, d), dtype=np.uint16)
        lane = rng.integers(0, 4, (TILE, d // 4))
        fraction = rng.integers(96, 128, (TILE, d // 4)).astype(np.uint16)
        for t in range(d // 4):
            k[np.arange(TILE), 4 * t + lane[:, t]] = ((127 - 64) << 7) | fraction[:, t]
    elif name == "spread":
        q = bf16_bits(rng, (rows, d), -60, 60)
        k = bf16_bits(rng, (TILE, d), -60, 60)
    else:
        raise ValueError(name)
    _, passes, finite, ratio = score_checks(q, k)
    tally.add("score", name, passes, finite, ratio, lambda row: tile_row_context(q, k, row))


def output_scenario(rng, tally, name, d, rows):
    first = rng.random(rows) < 0.2
    alpha = fa.r32(2.0 ** rng.uniform(-8, 0, rows))
    o_old = f32_bits(rng, (rows, d), -4, 4)
    p = p16_row(rng, rows, -20)
    if name == "random":
        v = bf16_bits(rng, (TILE, d), -8, 8)
    elif name == "cancel":
        v = cancelling_keys(rng, d, -4, 4)
        o_old = f32_bits(rng, (rows, d), -12, -8)
        p = fa.p16(fa.r32(np.ones((rows, TILE)) - rng.random((rows, TILE)) * 2.0**-12))
    elif name == "vrange":
        v = bf16_bits(rng, (TILE, d), -60, 60)
        o_old = f32_bits(rng, (rows, d), -60, 60)
    elif name == "jump130":
        # A new maximum 130 binades up flushes alpha to zero, or leaves it
        # just above the flush
        v = bf16_bits(rng, (TILE, d), -8, 8)
        o_old = f32_bits(rng, (rows, d), 40, 60)
        alpha = np.where(rng.random(rows) < 0.5, np.uint32(0), fa.exp2(fa.r32(-rng.uniform(120, 127, rows))))
        first = np.zeros(rows, dtype=bool)
    elif name == "subnormal":
        # P16 x V products below 2^-126, flushed in the products or the sums
        v = bf16_bits(rng, (TILE, d), -120, -100)
        p = p16_row(rng, rows, -30)
        o_old = f32_bits(rng, (rows, d), -126, -110)
        alpha = fa.r32(2.0 ** rng.uniform(-12, 0, rows))
    else:
        raise ValueError(name)
    c_old = fa.chunk_sum(o_old)
    a_old = fa.chunk_sum(fa.f32_abs(o_old))
    o_new, c_new, a_new, passes, finite, ratio = output_checks(p, v, alpha, o_old, c_old, a_old, first)
    tally.add("output", name, passes, finite, ratio, lambda row: slice_context(p, v, alpha, o_old, first, row))
    passes, finite, ratio = drain_checks(o_new, c_new, a_new)
    tally.add("drain", name, passes, finite, ratio, lambda row: {"o": o_new[row].tolist()})


def long_scenario(rng, tally, d, rows, tiles):
    """Rows through a long key range with the real softmax, C and A carried."""
    q = bf16_bits(rng, (rows, d), -3, 3)
    c = fa.scale_constant(fa.r32(np.float64(1.0 / np.sqrt(d))))
    m = np.full(rows, fa.F32_NEG_INF, dtype=np.uint32)
    l = np.zeros(rows, dtype=np.uint32)
    o = np.zeros((rows, d), dtype=np.uint32)
    c_sum = np.zeros(rows, dtype=np.uint32)
    a_sum = np.zeros(rows, dtype=np.uint32)
    for tile in range(tiles):
        # Keys drift upward now and then, so that the maximum moves
        k = bf16_bits(rng, (TILE, d), -3, 3 + (tile % 7 == 6) * 2)
        v = bf16_bits(rng, (TILE, d), -30, 30) if tile % 3 == 0 else cancelling_keys(rng, d, -6, 6)
        s, passes, finite, ratio = score_checks(q, k)
        tally.add("score", "long", passes, finite, ratio, lambda row: tile_row_context(q, k, row))
        x = fa.softmax_x(s, c, np.zeros_like(s, dtype=bool))
        m_new, l_new, alpha, p = fa.softmax_step(x, m, l)
        first = np.full(rows, tile == 0)
        o, c_sum, a_sum, passes, finite, ratio = output_checks(p, v, alpha, o, c_sum, a_sum, first)
        tally.add("output", "long", passes, finite, ratio, lambda row: {"tile": tile})
        m, l = m_new, l_new
    passes, finite, ratio = drain_checks(o, c_sum, a_sum)
    tally.add("drain", "long", passes, finite, ratio, lambda row: {"o": o[row].tolist()})


SCORE_SCENARIOS = ("random", "cancel", "edge_high", "edge_low", "flush", "spread")
OUTPUT_SCENARIOS = ("random", "cancel", "vrange", "jump130", "subnormal")


def run(checks, seed, rows=256, long_tiles=64, log=None):
    rng = np.random.default_rng(seed)
    tally = Tally()
    batch = 0
    while tally.checks < checks:
        d = HEAD_DIMS[batch % len(HEAD_DIMS)]
        score_scenario(rng, tally, SCORE_SCENARIOS[batch % len(SCORE_SCENARIOS)], d, rows)
        output_scenario(rng, tally, OUTPUT_SCENARIOS[(batch // 2) % len(OUTPUT_SCENARIOS)], d, rows)
        if batch % 40 == 39:
            long_scenario(rng, tally, d, rows // 4, long_tiles)
        batch += 1
        if log and batch % 200 == 0:
            log(f"{tally.checks} checks, {len(tally.alarms)} false alarms")
    return tally


def report(tally):
    lines = [f"{'check/scenario':24} {'run':>9} {'skipped':>8} {'worst margin':>13}"]
    for key in sorted(tally.run):
        worst = tally.worst.get(key)
        shown = f"{worst:13.3e}" if worst is not None else f"{'-':>13}"
        lines.append(f"{key:24} {tally.run[key]:9d} {tally.skipped[key]:8d} {shown}")
    overall = max(tally.worst.values(), default=0.0)
    lines.append(f"total {tally.checks} checks, {len(tally.alarms)} false alarms, worst margin {overall:.3e}")
    return "\n".join(lines)


def main(argv):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--checks", type=int, default=1_000_000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--dump", help="folder for the inputs of false alarms, as JSON")
    args = parser.parse_args(argv)
    start = time.time()
    tally = run(args.checks, args.seed, log=lambda text: print(text, file=sys.stderr, flush=True))
    print(report(tally))
    print(f"{time.time() - start:.0f} s")
    if tally.alarms and args.dump:
        os.makedirs(args.dump, exist_ok=True)
        with open(os.path.join(args.dump, "false_alarms.json"), "w") as handle:
            json.dump([{"check": key, "inputs": context} for key, context in tally.alarms], handle)
    return 1 if tally.alarms else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
