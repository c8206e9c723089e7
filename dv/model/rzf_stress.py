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
import rzf_model as rm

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


def exact_bf16(value):
    """BF16 patterns of values that BF16 holds exactly."""
    bits = fa.f32_to_bf16(fa.r32(value))
    assert np.array_equal(fa.bf16_value(bits), np.asarray(value, dtype=np.float64))
    return bits


def straddle_tile(rng, d, rows, sign=1.0):
    """Score rows whose exact sums lie from 80 units of 2^100 below 2^128 to 15
    above it (or the same around -2^128), that is within 5u of the top.

    Each key's score is one random leaf of about 2^124, split into three
    8-bit digits held in three columns, so that every product, key sum and
    checksum product stays exact and finite. Two further columns add a row's
    own offset of 0 to 79 units of 2^100. Every term has the same sign, so
    ca equals cs up to their own roundings. Columns sit at random places in
    the row, so they meet different dot4 groups and partial sums.
    """
    weight = rng.uniform(0.25, 1.0, TILE)
    leaf = (weight / weight.sum() * (2**28 - 64)).astype(np.int64)
    leaf[0] += 2**28 - 64 - int(leaf.sum())
    top = np.array([int(value).bit_length() for value in leaf])
    scale = int(rng.integers(20, 80))
    column = rng.permutation(d)[:5]
    q = np.zeros((rows, d))
    k = np.zeros((TILE, d))
    highest = int(top.max())
    for digit in range(3):
        # Bits shift .. shift + 7 of each leaf, so the key sums span few bits
        shift = top - 8 * (digit + 1)
        part = ((leaf << 8) >> (shift + 8)) & 0xFF
        k[:, column[digit]] = part * 2.0 ** (shift + scale - highest)
        q[:, column[digit]] = 2.0 ** (100 + highest - scale)
    coarse = rng.integers(0, 5, rows)
    fine = rng.integers(0, 16, rows)
    k[:, column[3]] = 2.0**scale
    k[0, column[4]] = 2.0**scale
    q[:, column[3]] = coarse * 2.0 ** (100 - scale)
    q[:, column[4]] = fine * 2.0 ** (100 - scale)
    return exact_bf16(sign * q), exact_bf16(k)


def straddle_v_tile(rng, d, rows):
    """A V tile and P16 rows whose output row sums lie from 80 units of 2^100
    below 2^128 to 48 above it, with every weight and element positive.

    Keys 0 to 14 carry random elements near 2^128 / (16d) with P16 = 1, and
    three elements of key 0, held back at first, take the remainder in 8-bit
    digits. Key 15 holds 2^107 in one column, and its P16, drawn per row,
    moves the row's sum across the overflow point.
    """
    v = np.zeros((TILE, d))
    mean = 2.0 ** (124 - np.log2(d)) * (1 - 2.0**-5)
    v[:15] = fa.bf16_value(fa.f32_to_bf16(fa.r32(rng.uniform(0.5, 1.5, (15, d)) * mean)))
    spare = rng.permutation(d)[:4]
    v[0, spare[:3]] = 0.0
    remainder = 2**28 - 80 - sum(int(value) for value in (v.ravel() / 2.0**100))
    for digit, column in enumerate(spare[:3]):
        shift = remainder.bit_length() - 8 * (digit + 1)
        v[0, column] = (((remainder << 8) >> (shift + 8)) & 0xFF) * 2.0 ** (shift + 100)
    v[15, spare[3]] = 2.0**107
    p = np.ones((rows, TILE))
    p[:, 15] = rng.random(rows)
    return exact_bf16(v), fa.p16(fa.r32(p))


def ksum_flush_tile(rng, d, rows):
    """Keys in pairs whose sums fall just below 2^-126, so that the key sums flush.

    The score PE multiplies every key element by q before any sum, so it keeps
    the pair's small difference, scaled up by a large q; the key sum loses it.
    """
    k = bf16_bits(rng, (TILE, d), -8, 8)
    column = rng.permutation(d)[: max(1, d // 8)]
    high = rng.integers(64, 128, (TILE // 2, column.size))
    low = rng.integers(0, 64, (TILE // 2, column.size))
    first = (1.0 + high / 128.0) * 2.0**-126
    second = -(1.0 + low / 128.0) * 2.0**-126
    k[0::2, column] = exact_bf16(first)
    k[1::2, column] = exact_bf16(second)
    q = bf16_bits(rng, (rows, d), -4, 4)
    q[:, column] = bf16_bits(rng, (rows, column.size), 100, 126)
    return q, k


def flush_max_tile(rng, d, rows):
    """Every score dot4 flushes while three of the checksum column's four
    products per group are negative and flush as well.

    Lane 0 of each group holds a key element near 1.18 * 2^-63 and lanes 1
    to 3 hold elements near -2^-67, so that with q = 2^-63 each score dot4
    lands just below 2^-126 and flushes, losing almost 2^-126. In the
    checksum column the negative lanes' key sums, times q, land just below
    2^-126 in magnitude and flush too, which moves cs up while ss moves down.
    """
    q = np.full((rows, d), 2.0**-63)
    k = np.zeros((TILE, d))
    for t in range(d // 4):
        lane = rng.permutation(4)
        k[:, 4 * t + lane[1:]] = -(1.0 + rng.integers(120, 128, (TILE, 3)) / 128.0) * 2.0**-68
        negative = -k[:, 4 * t + lane[1:]].sum(axis=1) * 2.0**-63
        # The largest lane 0 element that keeps the dot4 below 2^-126
        room = (2.0**-126 - 2.0**-151 + negative) / 2.0**-63
        fraction = np.floor((room / 2.0**-63 - 1.0) * 128.0)
        fraction = np.where(rng.random(TILE) < 0.3, fraction - rng.integers(0, 3, TILE), fraction)
        k[:, 4 * t + lane[0]] = (1.0 + fraction / 128.0) * 2.0**-63
    return exact_bf16(q), exact_bf16(k)


# ----------------------------------------------------------------------------
# Checks with their margins


def margin(observed, expected, bound, saturated=False):
    """Pass, run flag and |observed (-) expected| / tolerance of each row."""
    passes, finite = fa.check_passes(observed, expected, bound, saturated)
    tolerance, _ = fa.check_tolerance(bound)
    if saturated:
        observed = fa.saturate(observed, finite)
    difference = np.abs(fa.f32_value(fa.fsub(observed, expected)))
    tolerance = fa.f32_value(tolerance)
    with np.errstate(invalid="ignore", divide="ignore"):
        ratio = np.where(finite, difference / tolerance, 0.0)
    return passes, finite, ratio


def score_checks(q, k):
    """Score checks of rows q against tile k, with cs and ca as the array forms
    them, and the K tile's flush flag."""
    s = fa.scores(q, k)
    ksum, kabs, _, _, flushed, _ = fa.tile_sums(k, np.zeros((TILE, TILE), np.uint16))
    product, exponent = fa.rounded_products(fa.bf16_to_f32(q), ksum[None, :])
    cs = fa.score_schedule(product, exponent)
    product, exponent = fa.rounded_products(fa.bf16_to_f32(fa.bf16_abs(q)), kabs[None, :])
    ca = fa.score_schedule(product, exponent)
    passes, finite, ratio = margin(fa.sum16(s), cs, ca, saturated=True)
    reference, _ = fa.score_check(q, ksum, kabs, s)
    assert np.array_equal(reference | ~finite, passes | ~finite)
    return s, passes, finite, ratio, flushed


def output_checks(p, v, alpha, o_old, c_old, a_old, first):
    """Output checks of one slice; returns O, C, A, the check results and the V tile's flush flag."""
    o_new = fa.output_pe(p, v, alpha, o_old, first)
    _, _, vsum, vabs, _, flushed = fa.tile_sums(np.zeros((TILE, v.shape[1]), np.uint16), v)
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
    mine, run, ratio = margin(c_new, expected[0], expected[1], saturated=True)
    assert np.array_equal(mine | ~run, passes | ~finite)
    return o_new, c_new, a_new, passes, finite, ratio, flushed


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
        self.flush_skipped = {}
        self.worst = {}
        self.worst_flushed = {}
        self.failed = {}
        self.alarms = []

    def add(self, kind, scenario, passes, finite, ratio, context, flushed=False):
        """One batch of checks. A tile flush flag skips the whole batch, but we
        still keep the margin those comparisons would have had."""
        key = f"{kind}/{scenario}"
        flushed = np.asarray(flushed, dtype=bool)
        run = finite & ~flushed
        self.run[key] = self.run.get(key, 0) + int(run.sum())
        self.skipped[key] = self.skipped.get(key, 0) + int((~finite).sum())
        self.flush_skipped[key] = self.flush_skipped.get(key, 0) + int((finite & flushed).sum())
        for mask, worst_of in ((run, self.worst), (finite & flushed, self.worst_flushed)):
            if mask.any():
                worst = float(np.max(np.where(mask, ratio, 0.0)))
                if worst > worst_of.get(key, -1.0):
                    worst_of[key] = worst
        failing = np.nonzero(run & ~passes)[0]
        self.failed[key] = self.failed.get(key, 0) + failing.size
        for row in failing[:4]:
            self.alarms.append((key, context(row)))

    def add_job(self, key, result, context):
        """Slice checks of one model job, which has no margins to report."""
        self.run[key] = self.run.get(key, 0) + result.checks_run
        self.skipped[key] = self.skipped.get(key, 0) + result.checks_skipped
        self.failed[key] = self.failed.get(key, 0) + len(result.check_failures)
        for failure in result.check_failures[:4]:
            self.alarms.append((key, dict(context, failure=list(failure))))

    @property
    def alarm_count(self):
        return sum(self.failed.values())

    @property
    def checks(self):
        return sum(self.run.values()) + sum(self.skipped.values()) + sum(self.flush_skipped.values())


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
    elif name == "straddle":
        q, k = straddle_tile(rng, d, rows)
    elif name == "straddle_neg":
        q, k = straddle_tile(rng, d, rows, -1.0)
    elif name == "ksum_flush":
        q, k = ksum_flush_tile(rng, d, rows)
    elif name == "flush_max":
        q, k = flush_max_tile(rng, d, rows)
    else:
        raise ValueError(name)
    _, passes, finite, ratio, flushed = score_checks(q, k)
    tally.add("score", name, passes, finite, ratio, lambda row: tile_row_context(q, k, row), flushed)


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
    elif name == "straddle":
        v, p = straddle_v_tile(rng, d, rows)
        first = np.ones(rows, dtype=bool)
    elif name == "vsum_flush":
        # Every pair of a V row sums to just below 2^-126, so each key's row
        # sum flushes d/2 times, while the output PE sums each column over
        # the keys first and keeps it
        v = np.zeros((TILE, d))
        top = 127 if rng.random() < 0.5 else rng.integers(120, 128, (TILE, d // 2))
        v[:, 0::2] = (1.0 + top / 128.0) * 2.0**-126
        v[:, 1::2] = -(2.0**-126)
        v = exact_bf16(v)
        p = fa.p16(fa.r32(np.where(rng.random((rows, TILE)) < 0.9, 1.0, 2.0 ** -rng.uniform(0, 1, (rows, TILE)))))
        first = np.ones(rows, dtype=bool)
    else:
        raise ValueError(name)
    c_old = fa.chunk_sum(o_old)
    a_old = fa.chunk_sum(fa.f32_abs(o_old))
    o_new, c_new, a_new, passes, finite, ratio, flushed = output_checks(p, v, alpha, o_old, c_old, a_old, first)
    tally.add(
        "output", name, passes, finite, ratio, lambda row: slice_context(p, v, alpha, o_old, first, row), flushed
    )
    passes, finite, ratio = drain_checks(o_new, c_new, a_new)
    tally.add("drain", name, passes, finite, ratio, lambda row: {"o": o_new[row].tolist()})


def straddle_jobs(rng, tally, d, bias):
    """Straddling rows through a whole model job, with or without a bias plane.

    The bias enters x after the score check, so it should not change the
    check; the job runs every check of the model as the engine would.
    """
    for sign, name in ((1.0, "straddle"), (-1.0, "straddle_neg")):
        q, k = straddle_tile(rng, d, TILE, sign)
        v = bf16_bits(rng, (TILE, d), -4, 4)
        plane = bf16_bits(rng, (1, TILE, TILE), -4, 2) if bias else None
        desc = rm.Descriptor(scale=int(fa.r32(np.float64(1.0 / np.sqrt(d)))), lse=True)
        memory = rm.layout_job(desc, q[None], k[None], v[None], plane)
        result = rm.run_job(desc.pack(), memory)
        key = f"job/{name}{'_bias' if bias else ''}"
        tally.add_job(key, result, {"q": q.tolist(), "k": k.tolist(), "bias": bias})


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
        s, passes, finite, ratio, flushed = score_checks(q, k)
        tally.add("score", "long", passes, finite, ratio, lambda row: tile_row_context(q, k, row), flushed)
        x = fa.softmax_x(s, c, np.zeros_like(s, dtype=bool))
        m_new, l_new, alpha, p = fa.softmax_step(x, m, l)
        first = np.full(rows, tile == 0)
        o, c_sum, a_sum, passes, finite, ratio, flushed = output_checks(p, v, alpha, o, c_sum, a_sum, first)
        tally.add("output", "long", passes, finite, ratio, lambda row: {"tile": tile}, flushed)
        m, l = m_new, l_new
    passes, finite, ratio = drain_checks(o, c_sum, a_sum)
    tally.add("drain", "long", passes, finite, ratio, lambda row: {"o": o[row].tolist()})


SCORE_SCENARIOS = (
    "random",
    "cancel",
    "edge_high",
    "edge_low",
    "flush",
    "spread",
    "straddle",
    "straddle_neg",
    "ksum_flush",
    "flush_max",
)
OUTPUT_SCENARIOS = ("random", "cancel", "vrange", "jump130", "subnormal", "vsum_flush", "straddle")


def run(checks, seed, rows=256, long_tiles=64, log=None, scenarios=SCORE_SCENARIOS, head_dims=HEAD_DIMS,
        outputs=OUTPUT_SCENARIOS):
    rng = np.random.default_rng(seed)
    tally = Tally()
    batch = 0
    while tally.checks < checks:
        # Each list turns once before d moves on, so every input meets every d
        cycle = batch // len(scenarios)
        name = scenarios[batch % len(scenarios)]
        d = head_dims[cycle % len(head_dims)]
        score_scenario(rng, tally, name, d, rows)
        if name == "straddle":
            straddle_jobs(rng, tally, d, bias=cycle % 2 == 1)
        if outputs:
            turn = batch // 2
            d = head_dims[(turn // len(outputs)) % len(head_dims)]
            output_scenario(rng, tally, outputs[turn % len(outputs)], d, rows)
            if batch % 40 == 39:
                long_scenario(rng, tally, d, rows // 4, long_tiles)
        batch += 1
        if log and batch % 200 == 0:
            log(f"{tally.checks} checks, {tally.alarm_count} false alarms")
    return tally


def report(tally):
    """One line per check and scenario. skipped counts the rows with a
    tolerance that is not finite, flushed the rows skipped by a tile flush
    flag, whose worst margin is that of the comparison the flag skipped."""
    lines = [
        f"{'check/scenario':26} {'run':>9} {'skipped':>8} {'flushed':>8} {'false alarms':>13} "
        f"{'worst margin':>13} {'flushed worst':>13}"
    ]
    for key in sorted(tally.run):
        shown = []
        for worst in (tally.worst.get(key), tally.worst_flushed.get(key)):
            shown.append(f"{worst:13.3e}" if worst is not None else f"{'-':>13}")
        lines.append(
            f"{key:26} {tally.run[key]:9d} {tally.skipped[key]:8d} {tally.flush_skipped.get(key, 0):8d} "
            f"{tally.failed.get(key, 0):13d} {shown[0]} {shown[1]}"
        )
    overall = max(tally.worst.values(), default=0.0)
    lines.append(f"total {tally.checks} checks, {tally.alarm_count} false alarms, worst margin {overall:.3e}")
    return "\n".join(lines)


def main(argv):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--checks", type=int, default=1_000_000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--dump", help="folder for the inputs of false alarms, as JSON")
    parser.add_argument("--scenarios", help="score scenarios only, comma-separated, without the output checks")
    parser.add_argument("--head-dims", help="head dimensions, comma-separated")
    args = parser.parse_args(argv)
    options = {}
    if args.scenarios:
        options.update(scenarios=tuple(args.scenarios.split(",")), outputs=())
    if args.head_dims:
        options.update(head_dims=tuple(int(d) for d in args.head_dims.split(",")))
    start = time.time()
    tally = run(args.checks, args.seed, log=lambda text: print(text, file=sys.stderr, flush=True), **options)
    print(report(tally))
    print(f"{time.time() - start:.0f} s")
    if tally.alarms and args.dump:
        os.makedirs(args.dump, exist_ok=True)
        with open(os.path.join(args.dump, "false_alarms.json"), "w") as handle:
            json.dump([{"check": key, "inputs": context} for key, context in tally.alarms], handle)
    return 1 if tally.alarms else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
