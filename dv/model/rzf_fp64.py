"""FP64 attention on the engine's quantized inputs, and the accuracy bounds of the output and the log-sum-exp."""

import numpy as np

import rzf_arith as fa
import rzf_model as rm

BOUND = 2.0**-8

# Log-sum-exp bound terms (Numerics, Log-sum-exp bound)
U = 2.0**-24
EXP2_ERROR = 2.0**-22.9
P16_ERROR = 2.0**-16
LOG2_FIXED_ERROR = 2.0**-28
LSE_MARGIN = 1.25
TILE_KEYS = 16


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


def lse_reference(q, k, scale, bias=None, masked=None):
    """FP64 log-sum-exp of every row and its bound, for one head.

    Inputs as for attention. A row with every key masked gets -inf and a
    bound of 0, so only -inf passes there.
    """
    d = q.shape[1]
    score = q @ k.T
    x = score * scale
    size = np.abs(score) * abs(scale) / np.log(2.0)
    if bias is not None:
        x = x + bias
        size = size + np.abs(bias) / np.log(2.0)
    magnitude = np.abs(q) @ np.abs(k).T
    if masked is None:
        masked = np.zeros(x.shape, dtype=bool)
    x = np.where(masked, -np.inf, x)
    size = np.where(masked, 0.0, size)
    magnitude = np.where(masked, 0.0, magnitude)
    top = x.max(axis=1)
    empty = ~np.isfinite(top)
    shift = np.where(empty, 0.0, top)
    with np.errstate(divide="ignore", invalid="ignore"):
        total = np.exp(x - shift[:, None]).sum(axis=1)
        lse = np.where(empty, -np.inf, shift + np.log(total))
    tiles = -(-k.shape[0] // TILE_KEYS)
    count = np.maximum((~masked).sum(axis=1), 1)
    scores = np.log(2.0) * (abs(scale) / np.log(2.0) * (d / 8 + 14) * U * magnitude.max(axis=1)
                            + 8 * U * size.max(axis=1))
    row_sum = P16_ERROR + (tiles + 1) * EXP2_ERROR + (6 * tiles + 4) * U + count * 2.0**-126
    final = np.log(2.0) * LOG2_FIXED_ERROR + U * np.log(count) + 3 * U * np.where(empty, 0.0, np.abs(lse))
    bound = np.where(empty, 0.0, LSE_MARGIN * (scores + row_sum + final))
    return lse, bound


def lse_ratio(lse_bits, reference, bound):
    """Error of the engine's log-sum-exp over its bound per row; an exact -inf of a masked row is 0."""
    value = fa.f32_value(np.asarray(lse_bits, dtype=np.uint32)).astype(np.float64)
    exact = (value == reference) | (np.isneginf(value) & np.isneginf(reference))
    with np.errstate(invalid="ignore", divide="ignore"):
        ratio = np.abs(value - reference) / bound
    ratio = np.where(exact, 0.0, ratio)
    return np.where(np.isnan(ratio), np.inf, ratio)


def bf16_ulp(value):
    """One BF16 ulp at the magnitude of each value (the smallest normal ulp below 2^-126)."""
    magnitude = np.maximum(np.abs(value), 2.0**-126)
    return np.ldexp(1.0, np.floor(np.log2(magnitude)).astype(np.int32) - 7)


def head_operands(desc, memory, head):
    """FP64 values of Q, K, V and the bias of one query head, its score scale and its causal mask."""
    q, k, v, bias = rm.head_inputs(desc, memory, head)
    scale = float(fa.f32_value(np.uint32(rm.scale_operand(desc.scale))))
    masked = None
    if desc.causal:
        rows = np.arange(desc.len_q)[:, None]
        keys = np.arange(desc.len_k)[None, :]
        masked = keys > rows + desc.causal_offset
    bias_value = None if bias is None else fa.bf16_value(bias)
    return fa.bf16_value(q), fa.bf16_value(k), fa.bf16_value(v), scale, bias_value, masked


def head_reference(desc, memory, head):
    """FP64 output, probabilities and V values of one query head of a job."""
    q, k, v_value, scale, bias_value, masked = head_operands(desc, memory, head)
    reference, probability = attention(q, k, v_value, scale, bias_value, masked)
    return reference, probability, v_value


def head_lse_reference(desc, memory, head):
    """FP64 log-sum-exp and its bound for every row of one query head of a job."""
    q, k, _, scale, bias_value, masked = head_operands(desc, memory, head)
    return lse_reference(q, k, scale, bias_value, masked)


def bound(probability, v_value):
    """Bound of output (i, c): 2^-8 times the mean of |V[:, c]| weighted with row i's probabilities."""
    return BOUND * (probability @ np.abs(v_value))


def job_accuracy(desc_bytes, memory, result):
    """Accuracy of a job's outputs against FP64 attention.

    Returns a dict: worst error over bound (ratio, at most 1 passes), the
    fraction of outputs within one BF16 ulp of FP64, the element count and
    the number of elements outside the bound, and for a job with the
    log-sum-exp its worst ratio and the rows outside its bound (None without).
    """
    desc = rm.Descriptor.unpack(desc_bytes)
    worst, within_ulp, outside, count = 0.0, 0, 0, 0
    lse_worst, lse_outside = (0.0, 0) if desc.lse else (None, None)
    for head in range(desc.kv_heads * desc.group):
        reference, probability, v_value = head_reference(desc, memory, head)
        out, lse = rm.head_outputs(desc, result, head)
        if desc.lse:
            lse_expected, lse_bound = head_lse_reference(desc, memory, head)
            ratio = lse_ratio(lse, lse_expected, lse_bound)
            lse_worst = max(lse_worst, float(ratio.max(initial=0.0)))
            lse_outside += int((ratio > 1).sum())
        error = np.abs(fa.f32_value(out) - reference)
        limit = bound(probability, v_value)
        with np.errstate(divide="ignore", invalid="ignore"):
            ratio = np.where(limit > 0, error / limit, np.where(error == 0, 0.0, np.inf))
        ratio = np.where(np.isnan(ratio), np.inf, ratio)
        worst = max(worst, float(ratio.max()))
        outside += int((ratio > 1).sum())
        within_ulp += int((error <= bf16_ulp(reference)).sum())
        count += error.size
    return {"worst_ratio": worst, "within_ulp": within_ulp / count, "count": count, "outside": outside,
            "lse_worst_ratio": lse_worst, "lse_outside": lse_outside}
