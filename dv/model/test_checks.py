"""Slice check rules: an overflowed observed sum and the tile flush flags."""

import ml_dtypes
import numpy as np

import rzf_arith as fa
import rzf_model as rm
import test_stress

F32_MAX = fa.F32_MAX


def f32(value):
    return np.uint32(np.float32(value).view(np.uint32))


def bf16(values):
    return np.asarray(values, dtype=np.float64).astype(ml_dtypes.bfloat16).view(np.uint16)


# ----------------------------------------------------------------------------
# Overflowed ss and So


def test_saturate():
    observed = np.array([fa.F32_POS_INF, fa.F32_NEG_INF, fa.F32_POS_INF, fa.F32_NAN, f32(3.0)], dtype=np.uint32)
    finite = np.array([True, True, False, True, True])
    got = fa.saturate(observed, finite)
    assert list(got) == [F32_MAX, F32_MAX | fa.F32_SIGN, fa.F32_POS_INF, fa.F32_NAN, f32(3.0)]


def test_infinite_observed_against_the_largest_finite_value():
    observed = np.array([fa.F32_POS_INF, fa.F32_NEG_INF, fa.F32_POS_INF, fa.F32_NAN], dtype=np.uint32)
    expected = np.array([F32_MAX, F32_MAX | fa.F32_SIGN, F32_MAX | fa.F32_SIGN, F32_MAX], dtype=np.uint32)
    bound = np.full(4, F32_MAX, dtype=np.uint32)
    passes, finite = fa.check_passes(observed, expected, bound, saturated=True)
    assert finite.all() and list(passes) == [True, True, False, False]

    # The drain check's comparison takes the sum as it is
    passes, finite = fa.check_passes(observed, expected, bound)
    assert finite.all() and not passes.any()


def test_tolerance_not_finite_is_still_skipped():
    observed = np.array([fa.F32_POS_INF], dtype=np.uint32)
    expected = np.array([F32_MAX], np.uint32)
    passes, finite = fa.check_passes(observed, expected, np.array([fa.F32_POS_INF], np.uint32), saturated=True)
    assert not finite[0]


def test_score_check_of_the_straddling_row():
    q, k = test_stress.straddle_row()
    q, k = bf16(q[None, :]), bf16(k)
    s = fa.scores(q, k)
    ksum, kabs, _, _, k_flush, _ = fa.tile_sums(k, k)
    passes, finite = fa.score_check(q, ksum, kabs, s)
    assert fa.f32_is_inf(fa.sum16(s)[0]) and finite[0] and passes[0] and not k_flush


def test_score_check_catches_a_score_driven_to_infinity():
    rng = np.random.default_rng(5)
    q = bf16(rng.standard_normal((4, 64)))
    k = bf16(rng.standard_normal((16, 64)))
    s = fa.scores(q, k)
    ksum, kabs, _, _ = fa.tile_checksums(k, k)
    passes, finite = fa.score_check(q, ksum, kabs, s)
    assert passes.all() and finite.all()
    s[1, 9] = fa.F32_POS_INF
    s[3, 2] = fa.F32_NEG_INF
    passes, finite = fa.score_check(q, ksum, kabs, s)
    assert finite.all() and list(passes) == [True, False, True, False]


def overflowing_output_row(d=32):
    """O whose two chunk sums, 2^127 and 2^127 - 2^103, add to infinity, against
    a checksum column that gives the largest finite value."""
    o_new = np.zeros((1, d), dtype=np.uint32)
    o_new[0, 0] = f32(2.0**127)
    o_new[0, 16] = f32(2.0**127 - 2.0**103)
    p = np.zeros((1, 16), dtype=np.uint32)
    p[0, 0] = fa.F32_ONE
    column = np.zeros(16, dtype=np.uint32)
    column[0] = F32_MAX
    first = np.array([True])
    zero = np.zeros(1, dtype=np.uint32)
    return p, column, np.array([fa.F32_ONE], np.uint32), zero, first, o_new


def test_output_check_of_an_overflowed_row():
    p, column, alpha, zero, first, o_new = overflowing_output_row()
    passes, finite, c_new, a_new = fa.output_check(p, column, column, alpha, zero, zero, first, o_new)
    assert finite[0] and passes[0]

    # C and A take So and Sa as summed
    assert c_new[0] == fa.F32_POS_INF and a_new[0] == fa.F32_POS_INF

    # The drain check, with a finite C and A, does not saturate
    passes, finite = fa.drain_check(o_new, np.array([F32_MAX], np.uint32), np.array([F32_MAX], np.uint32))
    assert finite[0] and not passes[0]


def test_output_check_catches_an_element_driven_to_infinity():
    p, column, alpha, zero, first, o_new = overflowing_output_row()
    o_new[0, 16] = 0
    o_new[0, 0] = f32(2.0**100)
    column[0] = f32(2.0**100)
    passes, finite, _, _ = fa.output_check(p, column, column, alpha, zero, zero, first, o_new)
    assert finite[0] and passes[0]
    o_new[0, 3] = fa.F32_POS_INF
    passes, finite, _, _ = fa.output_check(p, column, column, alpha, zero, zero, first, o_new)
    assert finite[0] and not passes[0]

    # Only a Cx within the tolerance of the largest finite value lets it pass
    column[0] = F32_MAX
    passes, finite, _, _ = fa.output_check(p, column, column, alpha, zero, zero, first, o_new)
    assert finite[0] and passes[0]


# ----------------------------------------------------------------------------
# Tile flush flags


def flags(k=None, v=None, d=32):
    k = np.zeros((16, d)) if k is None else k
    v = np.zeros((16, d)) if v is None else v
    return tuple(bool(flag) for flag in fa.tile_flush_flags(bf16(k), bf16(v)))


def test_key_sum_flush_sets_the_k_flag():
    k = np.zeros((16, 32))
    k[0, 0] = 1.5 * 2.0**-126
    k[1, 0] = -(2.0**-126)
    assert flags(k=k) == (True, False)


def test_flush_deeper_in_the_tree():
    # (2^-125 + 0) + (-1.5 * 2^-126 + 0) is 2^-127
    k = np.zeros((16, 32))
    k[0, 5] = 2.0**-125
    k[2, 5] = -1.5 * 2.0**-126
    assert flags(k=k) == (True, False)


def test_exact_zero_sets_no_flag():
    k = np.zeros((16, 32))
    k[0, 0] = 2.0**-126
    k[1, 0] = -(2.0**-126)
    k[6, 3] = 1.0
    k[9, 3] = -1.0
    v = np.zeros((16, 32))
    v[2, 0] = 2.0**-126
    v[2, 1] = -(2.0**-126)
    v[5, 0] = 1.5 * 2.0**-126
    v[5, 16] = -1.5 * 2.0**-126
    assert flags(k=k, v=v) == (False, False)


def test_subnormal_inputs_set_no_flag():
    k = np.zeros((16, 32), dtype=np.uint16)
    k[0, 0] = 0x0001
    k[1, 0] = 0x8040
    v = k.copy()
    assert tuple(bool(flag) for flag in fa.tile_flush_flags(k, v)) == (False, False)


def test_non_finite_sums_set_no_flag():
    k = np.zeros((16, 32))
    k[0, 0] = np.inf
    k[1, 0] = -np.inf
    assert flags(k=k, v=k) == (False, False)


def test_row_sum_flush_sets_the_v_flag():
    v = np.zeros((16, 32))
    v[3, 4] = -(2.0**-126)
    v[3, 5] = 1.5 * 2.0**-126
    assert flags(v=v) == (False, True)


def test_chunk_add_flush_sets_the_v_flag():
    # Each chunk sum is exact, and their add flushes
    v = np.zeros((16, 64))
    v[7, 0] = 1.5 * 2.0**-126
    v[7, 48] = -(2.0**-126)
    assert flags(v=v, d=64) == (False, True)


def test_tile_sums_keep_the_sums():
    rng = np.random.default_rng(3)
    k = bf16(rng.standard_normal((16, 96)))
    v = bf16(rng.standard_normal((16, 96)))
    sums = fa.tile_sums(k, v)
    for got, expected in zip(sums[:4], fa.tile_checksums(k, v)):
        assert np.array_equal(got, expected)
    assert np.array_equal(sums[0], fa.sum16(fa.bf16_to_f32(k).T))
    assert np.array_equal(sums[2], fa.chunk_sum(fa.bf16_to_f32(v)))


# ----------------------------------------------------------------------------
# Whole jobs


def job(q, k, v, **fields):
    desc = rm.Descriptor(scale=int(f32(1.0 / np.sqrt(q.shape[-1]))), lse=True, **fields)
    memory = rm.layout_job(desc, q[None], k[None], v[None])
    checked = rm.run_job(desc.pack(), memory)
    unchecked = rm.run_job(desc.pack(), memory, checks=False)
    assert checked.writes == unchecked.writes and checked.completion == unchecked.completion
    return checked


def test_job_with_a_flushed_key_sum():
    d = 32
    q = np.zeros((16, d))
    q[0, 0] = 2.0**120
    k = np.zeros((16, d))
    k[0, 0] = 1.5 * 2.0**-126
    k[1, 0] = -(2.0**-126)
    v = np.random.default_rng(1).standard_normal((16, d))
    result = job(bf16(q), bf16(k), bf16(v))

    # Every score check of the tile is skipped, the output checks run
    assert result.check_failures == []
    assert result.checks_skipped == 16 and result.checks_run == 16


def test_job_with_a_flushed_value_sum():
    d = 32
    rng = np.random.default_rng(2)
    q = rng.standard_normal((16, d))
    k = rng.standard_normal((16, d))
    v = rng.standard_normal((16, d))
    v[4, 10] = 1.5 * 2.0**-126
    v[4, 11] = -(2.0**-126)
    result = job(bf16(q), bf16(k), bf16(v))
    assert result.check_failures == []
    assert result.checks_skipped == 16 and result.checks_run == 16


def test_job_with_a_straddling_row():
    for d, sign in ((32, 1.0), (128, -1.0)):
        q_row, k = test_stress.straddle_row(d)
        q = np.zeros((16, d))
        q[0] = sign * q_row
        v = np.random.default_rng(d).standard_normal((16, d))
        result = job(bf16(q), bf16(k), bf16(v))
        assert result.check_failures == []
        assert result.checks_skipped == 0 and result.checks_run == 32
