#!/usr/bin/env python3
"""Directed top-level job cases, written as job files with their expected writes.

    rzf_cases.py OUT_DIR [NAME ...]

writes NAME.job (job file) and NAME.exp (expected writes), in the formats of
rzf_model, for every case or the ones named, and cases.txt with one case
name per line. Inputs come from fixed seeds, so the files are the same on
every run.
"""

import sys
from pathlib import Path

import ml_dtypes
import numpy as np

import rzf_arith as fa
import rzf_model as rm


def bf16(values):
    return np.asarray(values, dtype=np.float64).astype(ml_dtypes.bfloat16).view(np.uint16)


def gaussian(rng, shape):
    return bf16(rng.standard_normal(shape))


def scale_of(d):
    return int(np.float32(1.0 / np.sqrt(d)).view(np.uint32))


def job(q, k, v, bias=None, **fields):
    desc = rm.Descriptor(**fields)
    memory = rm.layout_job(desc, q, k, v, bias)
    return desc, memory


def one_hot_keys(scores, d):
    k = np.zeros((len(scores), d))
    k[:, 0] = scores
    return bf16(k)


# ----------------------------------------------------------------------------
# Cases


def gaussian_d64():
    rng = np.random.default_rng(201)
    q, k, v = gaussian(rng, (1, 128, 64)), gaussian(rng, (1, 256, 64)), gaussian(rng, (1, 256, 64))
    return job(q, k, v, scale=scale_of(64), lse=True)


def gaussian_d128_fp32():
    rng = np.random.default_rng(202)
    q, k, v = gaussian(rng, (1, 64, 128)), gaussian(rng, (1, 128, 128)), gaussian(rng, (1, 128, 128))
    return job(q, k, v, scale=scale_of(128), out_fp32=True, lse=True)


def odd_tile_count():
    # 13 key tiles and two query blocks back to back
    rng = np.random.default_rng(203)
    q, k, v = gaussian(rng, (1, 256, 32)), gaussian(rng, (1, 208, 32)), gaussian(rng, (1, 208, 32))
    return job(q, k, v, scale=scale_of(32), causal=True, causal_offset=-48)


def causal_gqa():
    rng = np.random.default_rng(204)
    q, k, v = gaussian(rng, (4, 150, 48)), gaussian(rng, (2, 170, 48)), gaussian(rng, (2, 170, 48))
    return job(q, k, v, scale=scale_of(48), causal=True, causal_offset=20, lse=True)


def causal_empty_prefix():
    # offset -128 with L_q > L_k: the whole first block sees no key
    rng = np.random.default_rng(205)
    q, k, v = gaussian(rng, (1, 256, 32)), gaussian(rng, (1, 128, 32)), gaussian(rng, (1, 128, 32))
    return job(q, k, v, scale=scale_of(32), causal=True, causal_offset=-128, lse=True)


def causal_ragged_strided():
    rng = np.random.default_rng(206)
    q, k, v = gaussian(rng, (2, 37, 64)), gaussian(rng, (1, 45, 64)), gaussian(rng, (1, 45, 64))
    desc, memory = job(q, k, v, scale=scale_of(64), causal=True, causal_offset=-3, lse=True)
    desc.o_base = 0x2_0000_0000
    desc.o_row_stride = 3 * 128
    desc.o_head_stride = 128
    return desc, memory


def masked_rows():
    rng = np.random.default_rng(207)
    q, k, v = gaussian(rng, (1, 32, 32)), gaussian(rng, (1, 32, 32)), gaussian(rng, (1, 32, 32))
    return job(q, k, v, causal=True, causal_offset=-20, lse=True)


def new_maximum_130():
    d = 32
    scores = np.zeros(32)
    scores[20] = 130.0
    v = np.full((1, 32, d), 1000.0)
    v[0, 20] = np.linspace(-1, 1, d)
    q = bf16(np.eye(1, d))[None].repeat(16, axis=1)
    return job(q, one_hot_keys(scores, d)[None], bf16(v), scale=fa.LN2, lse=True)


def nan_inputs():
    rng = np.random.default_rng(208)
    q, k, v = gaussian(rng, (1, 32, 32)), gaussian(rng, (1, 32, 32)), gaussian(rng, (1, 32, 32))
    q[0, 5, 7] = 0x7FC0
    k[0, 9, 0] = 0xFFC1
    return job(q, k, v, causal=True, lse=True)


def e4m3_nan():
    rng = np.random.default_rng(209)
    q = rng.integers(0, 0x70, (1, 48, 32)).astype(np.uint8)
    k = rng.integers(0, 0x70, (1, 40, 32)).astype(np.uint8)
    v = rng.integers(0, 0x70, (1, 40, 32)).astype(np.uint8)
    q[0, 2, 0] = 0x7F
    k[0, 5, 1] = 0xFF
    v[0, 33, 4] = 0x7F
    return job(q, k, v, q_e4m3=True, k_e4m3=True, v_e4m3=True, causal=True, causal_offset=-1, lse=True)


def bias_heads():
    rng = np.random.default_rng(210)
    q, k, v = gaussian(rng, (2, 40, 32)), gaussian(rng, (1, 35, 32)), gaussian(rng, (1, 35, 32))
    bias = bf16(rng.standard_normal((2, 40, 35)) * 4)
    desc, memory = job(q, k, v, bias=bias, scale=scale_of(32), lse=True)
    # a NaN at a padding position has no effect
    memory.write(desc.bias_base + (2 * 3 + 2) * 512 + 15 * 32, b"\xc0\x7f" * 16)
    return desc, memory


def review_directed():
    d = 64
    q = np.zeros((1, 16, d))
    q[0, :, :2] = 1.0
    k = np.zeros((1, 2, d))
    k[0, 1, :2] = [-5.5, -(2.0**-6)]
    v = np.zeros((1, 2, d))
    v[0, 1] = 1.0
    return job(bf16(q), bf16(k), bf16(v), scale=scale_of(64))


def overflow():
    d = 32
    v = np.full((1, 16, d), 0x7F7F, dtype=np.uint16)
    return job(bf16(np.zeros((1, 16, d))), bf16(np.zeros((1, 16, d))), v)


def checksum_underflow():
    d = 32
    scores = np.zeros(32)
    scores[3] = 20.0
    q = bf16(np.eye(1, d))[None].repeat(16, axis=1)
    v = bf16(np.full((1, 32, d), 2.0**-110))
    return job(q, one_hot_keys(scores, d)[None], v, scale=fa.LN2)


def desc_error(name, value):
    def build():
        rng = np.random.default_rng(211)
        desc, memory = job(gaussian(rng, (1, 16, 32)), gaussian(rng, (1, 16, 32)), gaussian(rng, (1, 16, 32)))
        setattr(desc, name, value)
        return desc, memory

    return build


CASES = {
    "gaussian_d64": gaussian_d64,
    "gaussian_d128_fp32": gaussian_d128_fp32,
    "odd_tile_count": odd_tile_count,
    "causal_gqa": causal_gqa,
    "causal_empty_prefix": causal_empty_prefix,
    "causal_ragged_strided": causal_ragged_strided,
    "masked_rows": masked_rows,
    "new_maximum_130": new_maximum_130,
    "nan_inputs": nan_inputs,
    "e4m3_nan": e4m3_nan,
    "bias_heads": bias_heads,
    "review_directed": review_directed,
    "overflow": overflow,
    "checksum_underflow": checksum_underflow,
    "desc_error_d": desc_error("d", 40),
    "desc_error_o_align": desc_error("o_base", 0x1008),
    "desc_error_reserved": desc_error("reserved", 1),
}


def write_case(out_dir, name):
    desc, memory = CASES[name]()
    result = rm.run_job(desc.pack(), memory)
    if result.check_failures:
        raise RuntimeError(f"{name}: checksum comparison failed in the model: {result.check_failures[:4]}")
    rm.write_job_file(out_dir / f"{name}.job", desc.pack(), memory)
    (out_dir / f"{name}.exp").write_text("\n".join(rm.expected_lines(result)) + "\n")
    return result


def main(argv):
    if len(argv) < 2:
        sys.stderr.write("usage: rzf_cases.py OUT_DIR [NAME ...]\n")
        return 2
    out_dir = Path(argv[1])
    names = argv[2:] or list(CASES)
    unknown = [name for name in names if name not in CASES]
    if unknown:
        sys.stderr.write(f"unknown case: {' '.join(unknown)}\n")
        return 2
    out_dir.mkdir(parents=True, exist_ok=True)
    for name in names:
        write_case(out_dir, name)
    (out_dir / "cases.txt").write_text("\n".join(names) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
