#!/usr/bin/env python3
"""Slice sequences for the softmax unit with expected rows from the model.

softmax.hex holds, per job, a header line
    scale len_k offset causal slices reset_after p_ready% sc_valid% grant% flush_after bias
and per slice a command line
    tag sub first last rdbank wrbank key_base row_pos
followed by 16 score lines (16 FP32 each), 16 bias lines (16 BF16 each) and
16 expected lines
    m_new l_new alpha p_0 .. p_15   (p as the top 24 bits of its FP32 P16).
All fields are hex. A job without the bias flag still carries bias lines, of
random bit patterns that the unit must ignore. With --bias, jobs with the
bias stream follow the others.

inject.hex holds two more jobs in the same format for the lockstep pair's
shadow injection: one of all-zero scores, and one whose first rows are fully
masked by the causal mask.
"""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import rzf_arith as ra  # noqa: E402
import rzf_model as rm  # noqa: E402

ROWS = 16
KEYS = 16
NEG_INF = np.float32(-np.inf)


def f32(values):
    return np.asarray(values, dtype=np.float32).view(np.uint32)


def scores_normal(rng, spread):
    return f32(rng.normal(0.0, spread, (ROWS, KEYS)))


class Job:
    # Bias patterns of jobs without the bias flag come from their own
    # generator, so that the other vectors do not depend on them
    noise = np.random.default_rng(0)

    def __init__(self, scale, len_k, offset=0, causal=False, reset_after=0, p_ready=100,
                 sc_valid=100, grant=100, flush_after=0, bias=False):
        self.scale = f32([scale])[0] if isinstance(scale, float) else np.uint32(scale)
        self.len_k = len_k
        self.offset = offset
        self.causal = causal
        self.reset_after = reset_after
        self.p_ready = p_ready
        self.sc_valid = sc_valid
        self.grant = grant
        self.flush_after = flush_after
        self.bias = bias
        self.slices = []
        self.inputs = []
        self.state = {}

    def add_slice(self, sub, tile, row_pos, scores, last=False, banks=3, bias=None):
        first = tile == 0
        key_base = 16 * tile
        rdbank = (tile - 1) % banks if not first else 0
        wrbank = tile % banks
        rows = np.arange(ROWS)[:, None]
        keys = key_base + np.arange(KEYS)[None, :]
        masked = keys >= self.len_k
        if self.causal:
            masked = masked | (keys > row_pos + rows + self.offset)
        c = ra.scale_constant(np.uint32(rm.scale_operand(int(self.scale))))
        if bias is None:
            bias = self.noise.integers(0, 1 << 16, (ROWS, KEYS), dtype=np.uint32).astype(np.uint16)
        x = ra.softmax_x(scores, c, masked, bias if self.bias else None)
        if first:
            m_old = np.full(ROWS, ra.F32_NEG_INF, dtype=np.uint32)
            l_old = np.zeros(ROWS, dtype=np.uint32)
        else:
            m_old, l_old = self.state[sub]
        m_new, l_new, alpha, p = ra.softmax_step(x, m_old, l_old)
        self.state[sub] = (m_new, l_new)
        tag = len(self.slices) % 16
        cmd = [tag, sub, int(first), int(last), rdbank, wrbank, key_base & 0xFFFFFFFF,
               row_pos & 0xFFFFFFFF]
        self.slices.append((cmd, scores, bias, m_new, l_new, alpha, p >> 8))
        self.inputs.append((c, masked, m_old, l_old))

    def lines(self):
        header = [int(self.scale), self.len_k & 0xFFFFFFFF, self.offset & 0xFFFFFFFF,
                  int(self.causal), len(self.slices), self.reset_after, self.p_ready,
                  self.sc_valid, self.grant, self.flush_after, int(self.bias)]
        yield " ".join(f"{v:x}" for v in header)
        for cmd, scores, bias, m_new, l_new, alpha, p24 in self.slices:
            yield " ".join(f"{v:x}" for v in cmd)
            for row in range(ROWS):
                yield " ".join(f"{int(v):08x}" for v in scores[row])
            for row in range(ROWS):
                yield " ".join(f"{int(v):04x}" for v in bias[row])
            for row in range(ROWS):
                fields = [m_new[row], l_new[row], alpha[row]] + list(p24[row])
                yield " ".join(f"{int(v):x}" for v in fields)


def bf16(values):
    """Round to BF16 bits, nearest even."""
    return ra.f32_to_bf16(f32(values))


def interleaved(job, rng, subs, tiles, spread, row_base=0, scores=None, bias=None):
    """Tiles outer, sub-blocks inner, as the sequencer issues them."""
    for tile in range(tiles):
        for sub in subs:
            s = scores(tile, sub) if scores else scores_normal(rng, spread)
            b = bias(tile, sub) if bias else None
            job.add_slice(sub, tile, row_base + 16 * sub, s, last=tile == tiles - 1, bias=b)


def build_bias(rng):
    """Jobs with the bias stream."""
    jobs = []

    # Random scores and biases, eight sub-blocks at full rate
    job = Job(0.125, 4096, bias=True)
    interleaved(job, rng, range(8), 3, 8.0, bias=lambda t, s: bf16(rng.normal(0.0, 4.0, (ROWS, KEYS))))
    jobs.append(job)

    # Special biases: NaN, infinities, -0, BF16 subnormals (read as zero),
    # values that overflow once scaled, and NaN bias on masked keys of the
    # key tail and the causal mask
    def special_bias(tile, sub):
        b = bf16(rng.normal(0.0, 2.0, (ROWS, KEYS)))
        b[0, 0] = 0x7FC0
        b[0, 1] = 0xFFC1
        b[1, 2] = 0x7F80
        b[1, 3] = 0xFF80
        b[2, :] = 0x8000
        b[3, :] = rng.choice([0x0001, 0x007F, 0x8001, 0x807F, 0x0080, 0x8080], KEYS)
        b[4, 4] = 0x7F7F
        b[4, 5] = 0xFF7F
        b[5, 6] = 0x7F80
        b[6, :] = 0xFFC0
        b[7, 8] = 0x7F80
        b[7, 9] = 0xFF80
        b[8:, 12:] = 0x7FC0
        b[9, :] = 0x8000
        b[10, :] = 0x0000
        return b

    def special_scores(tile, sub):
        s = scores_normal(rng, 4.0)
        s[2, :] = 0x80000000
        s[4, 4] = ra.F32_NEG_INF
        s[5, 6] = ra.F32_NEG_INF
        s[7, 8] = 0x7F000000
        s[9, :] = 0x80000000
        s[10, :] = 0
        return s

    job = Job(0.5, 16 * 2 + 11, offset=3, causal=True, p_ready=70, sc_valid=80, grant=80, bias=True)
    interleaved(job, rng, [0, 2, 5], 3, 0.0, scores=special_scores, bias=special_bias)
    jobs.append(job)

    # Scores and biases near 2^-126, so that some sums fall below the normal
    # range and flush to zeros of either sign
    def tiny_scores(tile, sub):
        mag = rng.uniform(1.0, 2.0, (ROWS, KEYS)) * 2.0 ** rng.integers(-126, -118, (ROWS, KEYS))
        return f32(mag * rng.choice([-1.0, 1.0], (ROWS, KEYS)))

    def tiny_bias(tile, sub):
        mag = rng.uniform(1.0, 2.0, (ROWS, KEYS)) * 2.0 ** rng.integers(-127, -119, (ROWS, KEYS))
        return bf16(mag * rng.choice([-1.0, 1.0], (ROWS, KEYS)))

    job = Job(1.0, 4096, bias=True)
    interleaved(job, rng, [1, 3], 2, 0.0, scores=tiny_scores, bias=tiny_bias)
    jobs.append(job)

    # Bias that dominates the scores, a flush in mid-slice and stalls
    job = Job(0.088388, 70, offset=-3, causal=True, flush_after=40, p_ready=60, sc_valid=80, grant=60,
              bias=True)
    interleaved(job, rng, [1, 4, 6], 3, 2.0,
                bias=lambda t, s: bf16(rng.normal(0.0, 30.0, (ROWS, KEYS))))
    jobs.append(job)
    return jobs


def build(rng):
    jobs = []

    # Random scores, eight sub-blocks, no mask in reach
    job = Job(0.125, 4096)
    interleaved(job, rng, range(8), 3, 8.0)
    jobs.append(job)

    # Causal with a ragged key tail, negative and positive offsets; rows that
    # see nothing in a slice, and rows that have seen nothing so far
    job = Job(0.088388, 53, offset=-20, causal=True, p_ready=70, sc_valid=75, grant=80)
    interleaved(job, rng, range(8), 4, 6.0)
    jobs.append(job)
    job = Job(0.25, 40, offset=5, causal=True)
    interleaved(job, rng, [0, 1, 2], 3, 4.0, row_base=8)
    jobs.append(job)

    # New maximum 130 binades above the old one, and just inside the range
    def jump(tile, sub):
        base = -70.0 if tile == 0 else 20.0
        if sub == 1:
            base = -62.0 if tile == 0 else 25.0
        values = base + rng.uniform(-0.5, 0.5, (ROWS, KEYS))
        return f32(values)

    job = Job(1.0, 4096)
    interleaved(job, rng, [0, 1], 2, 0.0, scores=jump)
    jobs.append(job)

    # NaN and infinite scores, some of them masked
    def specials(tile, sub):
        s = scores_normal(rng, 4.0)
        s[1, 3] = ra.F32_NAN
        s[2, 5] = ra.F32_POS_INF
        s[3, 7] = ra.F32_NEG_INF
        s[4, :] = ra.F32_NEG_INF
        s[5, 15] = 0xFFC00001
        s[6, 0] = ra.F32_POS_INF
        s[6, 1] = ra.F32_NEG_INF
        s[7, 4] = 0x80000000
        s[8, :] = 0
        s[9, 9] = ra.F32_NAN if tile == 1 else s[9, 9]
        return s

    job = Job(0.5, 16 * 2 + 7, causal=False, p_ready=60, sc_valid=60, grant=70)
    interleaved(job, rng, [0, 3], 3, 0.0, scores=specials)
    jobs.append(job)

    # One sub-block, many tiles: the interlock case, with stalls everywhere
    job = Job(0.0625, 16 * 6 - 3, offset=90, causal=True, p_ready=50, sc_valid=70, grant=60)
    interleaved(job, rng, [5], 6, 16.0)
    jobs.append(job)

    # Reset in mid-slice: the job runs until the reset and then again in full
    job = Job(0.125, 4096, reset_after=37, p_ready=80, sc_valid=90, grant=90)
    interleaved(job, rng, [0, 1, 2, 3], 2, 8.0)
    jobs.append(job)

    # Flush in mid-slice with reads in flight: the job runs until the flush and
    # then again in full, without a new job_start
    job = Job(0.125, 4096, flush_after=45, p_ready=80, sc_valid=90, grant=70)
    interleaved(job, rng, [0, 1, 2], 3, 8.0)
    jobs.append(job)
    job = Job(0.088388, 70, offset=-3, causal=True, flush_after=70, p_ready=60, sc_valid=80,
              grant=50)
    interleaved(job, rng, [1, 4], 4, 6.0)
    jobs.append(job)

    # Subnormal scale (read as zero) and a negative one
    job = Job(0x00400000, 4096)
    interleaved(job, rng, [2], 2, 1e30)
    jobs.append(job)
    job = Job(-0.3, 4096)
    interleaved(job, rng, [4, 6], 2, 5.0)
    jobs.append(job)
    return jobs


def build_inject(rng):
    """Jobs whose first P row the shadow injection lands on."""
    jobs = []

    # Every score +0, so that every row is uniform
    job = Job(0.125, 4096)
    interleaved(job, rng, [0, 1], 2, 0.0, scores=lambda t, s: np.zeros((ROWS, KEYS), dtype=np.uint32))
    jobs.append(job)

    # Offset -8 on one key tile: rows 0 to 7 of sub-block 0 see no key
    job = Job(0.125, 16, offset=-8, causal=True)
    interleaved(job, rng, [0, 1], 1, 6.0)
    jobs.append(job)

    first_rows = [job.slices[0][6][0] for job in jobs]
    if np.any(first_rows[0] != first_rows[0][0]) or np.any(first_rows[1] != 0):
        sys.exit("the first P rows of the injection jobs are not uniform and zero")
    return jobs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out", type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--bias", action="store_true", help="add the jobs with the bias stream")
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    Job.noise = np.random.default_rng(args.seed + 1)
    jobs = build(rng)
    if args.bias:
        jobs += build_bias(rng)
    with open(args.out / "softmax.hex", "w") as handle:
        handle.write(f"{len(jobs):x}\n")
        for job in jobs:
            for line in job.lines():
                handle.write(line + "\n")
    inject_jobs = build_inject(rng)
    with open(args.out / "inject.hex", "w") as handle:
        handle.write(f"{len(inject_jobs):x}\n")
        for job in inject_jobs:
            for line in job.lines():
                handle.write(line + "\n")
    bias_jobs = [job for job in jobs if job.bias]
    print(f"softmax: {len(jobs)} jobs, {sum(len(j.slices) for j in jobs)} slices, "
          f"{len(bias_jobs)} jobs with bias, {len(inject_jobs)} jobs for the shadow injection")
    if args.bias:
        # How the bias jobs exercise the special cases, from the model's x
        counts = {"nan_bias_masked": 0, "nan_bias_visible": 0, "flushed_sum": 0, "neg_zero_x": 0}
        for job in bias_jobs:
            for (cmd, scores, bias, *_), (c, masked, _, _) in zip(job.slices, job.inputs):
                b32 = ra.bf16_to_f32(bias)
                nan_bias = ra.f32_is_nan(b32)
                counts["nan_bias_masked"] += int(np.sum(nan_bias & masked))
                counts["nan_bias_visible"] += int(np.sum(nan_bias & ~masked))
                sx = ra.fmul(scores, c)
                bx = ra.fmul(b32, ra.LOG2E)
                total = ra.fadd(sx, bx)
                exact = ra.f32_value(sx).astype(np.float64) + ra.f32_value(bx).astype(np.float64)
                tiny = (np.abs(exact) < 2.0 ** -126) & (exact != 0)
                counts["flushed_sum"] += int(np.sum(tiny & ~masked))
                counts["neg_zero_x"] += int(np.sum((total == ra.F32_SIGN) & ~masked))
        print("bias cases: " + ", ".join(f"{k} {v}" for k, v in counts.items()))
        if min(counts.values()) == 0:
            sys.exit("a bias case is missing from the vectors")


if __name__ == "__main__":
    main()
