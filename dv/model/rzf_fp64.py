"""FP64 attention on the engine's quantized inputs, and the accuracy bound."""

import numpy as np

import rzf_arith as fa
import rzf_model as rm

BOUND = 2.0**-8


def attention(q, k, v, scale, bias=None, masked=None):
    """softmax(q k^T scale + bias) v in FP64 for one head.

    q (rows, d), k and v (keys, d), bias (rows, keys) and masked (rows, keys)
    hold values, not bit patterns. Returns the output and the probabilities;
    a row with every key masked gets zeros for both.
    """
    x = (q @ k.T) * scale
    if bias is not None:
        x = x + bias
    if masked is not None:
        x = np.where(masked, -np.inf, x)
    top = x.max(axis=1, keepdims=True)
    empty = ~np.isfinite(top)
    with np.errstate(invalid="ignore"):
        weights = np.exp(x - np.where(empty, 0.0, top))
    weights = np.where(empty, 0.0, weights)
    total = weights.sum(axis=1, keepdims=True)
    probability = weights / np.where(total == 0, 1.0, total)
    return probability @ v, probability


def bf16_ulp(value):
    """One BF16 ulp at the magnitude of each value (the smallest normal ulp below 2^-126)."""
    magnitude = np.maximum(np.abs(value), 2.0**-126)
    return np.ldexp(1.0, np.floor(np.log2(magnitude)).astype(np.int32) - 7)


def head_reference(desc, memory, head):
    """FP64 output, probabilities and V values of one query head of a job."""
    q, k, v, bias = rm.head_inputs(desc, memory, head)
    scale = float(fa.f32_value(np.uint32(rm.scale_operand(desc.scale))))
    masked = None
    if desc.causal:
        rows = np.arange(desc.len_q)[:, None]
        keys = np.arange(desc.len_k)[None, :]
        masked = keys > rows + desc.causal_offset
    bias_value = None if bias is None else fa.bf16_value(bias)
    v_value = fa.bf16_value(v)
    reference, probability = attention(fa.bf16_value(q), fa.bf16_value(k), v_value, scale, bias_value, masked)
    return reference, probability, v_value


def bound(probability, v_value):
    """Bound of output (i, c): 2^-8 times the mean of |V[:, c]| weighted with row i's probabilities."""
    return BOUND * (probability @ np.abs(v_value))


def job_accuracy(desc_bytes, memory, result):
    """Accuracy of a job's outputs against FP64 attention.

    Returns a dict: worst error over bound (ratio, at most 1 passes), the
    fraction of outputs within one BF16 ulp of FP64, the element count and
    the number of elements outside the bound.
    """
    desc = rm.Descriptor.unpack(desc_bytes)
    worst, within_ulp, outside, count = 0.0, 0, 0, 0
    for head in range(desc.kv_heads * desc.group):
        reference, probability, v_value = head_reference(desc, memory, head)
        out, _ = rm.head_outputs(desc, result, head)
        error = np.abs(fa.f32_value(out) - reference)
        limit = bound(probability, v_value)
        with np.errstate(divide="ignore", invalid="ignore"):
            ratio = np.where(limit > 0, error / limit, np.where(error == 0, 0.0, np.inf))
        ratio = np.where(np.isnan(ratio), np.inf, ratio)
        worst = max(worst, float(ratio.max()))
        outside += int((ratio > 1).sum())
        within_ulp += int((error <= bf16_ulp(reference)).sum())
        count += error.size
    return {"worst_ratio": worst, "within_ulp": within_ulp / count, "count": count, "outside": outside}
