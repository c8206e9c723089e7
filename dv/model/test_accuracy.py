"""Accuracy of whole jobs against FP64 attention on the same quantized inputs."""

import ml_dtypes
import numpy as np
import pytest

import rzf_arith as fa
import rzf_fp64 as f64
import rzf_model as rm


def bf16(values):
    return np.asarray(values, dtype=np.float64).astype(ml_dtypes.bfloat16).view(np.uint16)


def run(q, k, v, **fields):
    desc = rm.Descriptor(**fields)
    memory = rm.layout_job(desc, q, k, v)
    result = rm.run_job(desc.pack(), memory)
    return desc, memory, result


@pytest.mark.parametrize("d", [64, 128])
def test_gaussian_accuracy(d):
    rng = np.random.default_rng(100 + d)
    rows, keys = 256, 1024
    q = bf16(rng.standard_normal((1, rows, d)))
    k = bf16(rng.standard_normal((1, keys, d)))
    v = bf16(rng.standard_normal((1, keys, d)))
    scale = int(np.float32(1.0 / np.sqrt(d)).view(np.uint32))
    desc, memory, result = run(q, k, v, scale=scale, lse=True)
    accuracy = f64.job_accuracy(desc.pack(), memory, result)
    print(
        f"d={d}: {accuracy['count']} outputs, worst error {accuracy['worst_ratio']:.3f} of the bound, "
        f"{100 * accuracy['within_ulp']:.3f}% within one BF16 ulp of FP64, "
        f"worst LSE error {accuracy['lse_worst_ratio']:.3f} of its bound"
    )
    assert result.status == rm.ST_OK
    assert result.check_failures == []
    assert accuracy["outside"] == 0
    assert accuracy["within_ulp"] >= 0.99
    assert accuracy["lse_outside"] == 0


@pytest.mark.parametrize("d", [32, 128])
def test_lse_bound_long_causal_biased(d):
    # Many key tiles, a causal mask with fully masked rows and a bias plane,
    # with scores large enough that the score term of the bound counts
    rng = np.random.default_rng(200 + d)
    rows, keys = 64, 2048
    q = bf16(rng.standard_normal((1, rows, d)) * 2)
    k = bf16(rng.standard_normal((1, keys, d)) * 2)
    v = bf16(rng.standard_normal((1, keys, d)))
    bias = bf16(rng.standard_normal((1, rows, keys)) * 4)
    scale = int(np.float32(1.0 / np.sqrt(d)).view(np.uint32))
    desc = rm.Descriptor(scale=scale, lse=True, causal=True, causal_offset=-8)
    memory = rm.layout_job(desc, q, k, v, bias=bias)
    result = rm.run_job(desc.pack(), memory)
    accuracy = f64.job_accuracy(desc.pack(), memory, result)
    _, lse = rm.head_outputs(desc, result, 0)
    reference, bound = f64.head_lse_reference(desc, memory, 0)
    print(f"d={d}: worst LSE error {accuracy['lse_worst_ratio']:.3f} of its bound, "
          f"bound {bound[np.isfinite(reference)].min():.3g} to {bound.max():.3g}")
    assert result.status == rm.ST_OK
    assert np.isneginf(reference[:8]).all() and (lse[:8] == 0xFF800000).all()
    assert accuracy["lse_outside"] == 0


def test_lse_bound_takes_one_ulp_and_refuses_a_masked_row():
    reference = np.array([5.2, -np.inf])
    bound = np.array([1e-5, 0.0])
    lse = np.array([np.float32(5.2).view(np.uint32) + 4, 0xFF800000], dtype=np.uint32)
    assert (f64.lse_ratio(lse, reference, bound) < 1).all()
    lse[1] = np.float32(-100.0).view(np.uint32)
    assert f64.lse_ratio(lse, reference, bound)[1] == np.inf


def directed_case(order, out_fp32):
    # q = (1, 1, 0, ..), k1 = 0, k2 = (-5.5, -2^-6, 0, ..), v1 = 0, v2 = 1,
    # d = 64 and scale 1/8. p2 = 2^(-5.515625 / 8 * log2 e) = 0.50185, which
    # BF16 would round to 0.5: the output would then be off by 0.00212
    # against a bound of 0.00131. P16 keeps 0.50185 to 16 bits.
    d = 64
    q = np.zeros((1, 16, d))
    q[0, :, :2] = 1.0
    k = np.zeros((1, 2, d))
    k[0, 1, :2] = [-5.5, -(2.0**-6)]
    v = np.zeros((1, 2, d))
    v[0, 1] = 1.0
    if order:
        k, v = k[:, ::-1], v[:, ::-1]
    return run(bf16(q), bf16(k), bf16(v), scale=int(np.float32(0.125).view(np.uint32)), out_fp32=out_fp32,
               lse=True)


@pytest.mark.parametrize("order", [0, 1])
@pytest.mark.parametrize("out_fp32", [False, True])
def test_design_review_directed_case(order, out_fp32):
    desc, memory, result = directed_case(order, out_fp32)
    reference, probability, v = f64.head_reference(desc, memory, 0)
    out, _ = rm.head_outputs(desc, result, 0)
    error = np.abs(fa.f32_value(out) - reference)
    bound = f64.bound(probability, v)
    print(f"directed case, key order {order}, FP32 output {out_fp32}: error {error.max():.6f}, bound {bound.max():.6f}")
    assert abs(bound.max() - 0.00131) < 0.00001
    assert (error <= bound).all()
    _, lse = rm.head_outputs(desc, result, 0)
    lse_expected, lse_bound = f64.head_lse_reference(desc, memory, 0)
    ratio = f64.lse_ratio(lse, lse_expected, lse_bound)
    print(f"LSE error {ratio.max():.3f} of its bound ({lse_bound.max():.3g})")
    assert (ratio <= 1).all()


def test_directed_case_with_bf16_probabilities_misses_the_bound():
    # The same row computed with P rounded to BF16 instead of P16 shows the
    # failure the P16 format avoids.
    score = np.uint32(np.float32(-5.515625).view(np.uint32))
    p2 = fa.exp2(fa.fmul(score, fa.scale_constant(np.uint32(0x3E000000))))
    p2_bf16 = fa.bf16_value(fa.f32_to_bf16(p2))
    assert float(p2_bf16) == 0.5
    l = fa.fadd(np.uint32(fa.F32_ONE), p2)
    out = fa.bf16_value(fa.f32_to_bf16(fa.fmul(fa.bf16_to_f32(fa.f32_to_bf16(p2)), fa.recip(l))))
    exact = np.exp(-5.515625 / 8) / (1 + np.exp(-5.515625 / 8))
    assert abs(float(out) - exact) > f64.BOUND * exact
    assert abs(abs(float(out) - exact) - 0.00212) < 0.00002
