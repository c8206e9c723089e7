"""R32, FP32 operations, formats and dot4 against hand-worked values and the exact restatement."""

import ml_dtypes
import numpy as np
import pytest

import rzf_arith as fa
import rzf_exact as ex


def f32(value):
    return int(np.float32(value).view(np.uint32))


def bf16(value):
    return int(np.array(value, dtype=ml_dtypes.bfloat16).view(np.uint16))


def scalar(function, *args):
    return int(function(*[np.uint32(a) for a in args]))


def edge_patterns(rng, count):
    """FP32 patterns crowded around the flush and overflow boundaries, zeros and specials."""
    sign = rng.integers(0, 2, count, dtype=np.uint32) << 31
    exponent = rng.choice(
        np.array([1, 2, 3, 24, 25, 26, 100, 126, 127, 128, 150, 253, 254], dtype=np.uint32), count
    )
    fraction = rng.integers(0, 1 << 23, count, dtype=np.uint32)
    fraction = np.where(rng.random(count) < 0.2, np.uint32(0x7FFFFF), fraction)
    fraction = np.where(rng.random(count) < 0.2, np.uint32(0), fraction)
    bits = sign | (exponent << 23) | fraction
    specials = np.array([0, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001], dtype=np.uint32)
    special = rng.choice(specials, count)
    return np.where(rng.random(count) < 0.05, special, bits).astype(np.uint32)


# ----------------------------------------------------------------------------
# R32 by hand


R32_CASES = [
    # value as (numerator, power of two), expected bits
    ((1, -126), 0x00800000),
    # midpoint below 2^-126: the tie goes to the even 2^-126
    (((1 << 25) - 1, -151), 0x00800000),
    # just under that midpoint: rounds to 2^-126 - 2^-150, which flushes
    (((1 << 45) - (1 << 20) - 1, -171), 0x00000000),
    (((1 << 24) - 1, -150), 0x00000000),
    ((1, -127), 0x00000000),
    ((-1, -127), 0x80000000),
    ((-((1 << 26) - 1), -152), 0x80800000),
    ((1, 127), 0x7F000000),
    (((1 << 24) - 1, 104), 0x7F7FFFFF),
    # max finite plus half an ulp rounds to 2^128: infinity
    (((1 << 25) - 1, 103), 0x7F800000),
    (((1 << 26) - 3, 102), 0x7F7FFFFF),
    ((-1, 128), 0xFF800000),
    ((1, 0), 0x3F800000),
    # 1 + 2^-24 is a tie between 1 and 1 + 2^-23: even wins
    (((1 << 24) + 1, -24), 0x3F800000),
    (((1 << 24) + 3, -24), 0x3F800002),
]


@pytest.mark.parametrize("case", R32_CASES)
def test_r32_hand(case):
    (numerator, power), expected = case
    value = np.ldexp(float(numerator), power)
    assert float(numerator) == numerator, "case must be exact in float64"
    assert int(fa.r32(np.float64(value))) == expected
    from fractions import Fraction

    assert ex.r32(Fraction(numerator) * Fraction(2) ** power) == expected


# ----------------------------------------------------------------------------
# FP32 operations by hand


FMUL_CASES = [
    # IEEE multiply with gradual underflow gives 2^-126 here; R32 flushes.
    (0x3F7FFFFF, 0x00800000, 0x00000000),
    (0xBF7FFFFF, 0x00800000, 0x80000000),
    (0x3F800000, 0x00800000, 0x00800000),
    (0x3F7FFFFF, 0x00800001, 0x00800000),
    (0x1F800000, 0x1F800000, 0x00000000),  # 2^-64 * 2^-64 = 2^-128
    (0x9F800000, 0x1F800000, 0x80000000),
    (0x7F7FFFFF, 0x40000000, 0x7F800000),
    (0xFF7FFFFF, 0x40000000, 0xFF800000),
    (0x80000000, 0x40A00000, 0x80000000),
    (0x80000000, 0x80000000, 0x00000000),
    (0x7F800000, 0x00000000, 0x7FC00000),
    (0xFF800000, 0xC0000000, 0x7F800000),
    (0x7F800001, 0x3F800000, 0x7FC00000),
    (0xFFFFFFFF, 0x7F800000, 0x7FC00000),
    (0x3FB8AA3B, 0x3E000000, 0x3E38AA3B),
]

FADD_CASES = [
    (0x00000000, 0x80000000, 0x00000000),
    (0x80000000, 0x80000000, 0x80000000),
    (0x3F800000, 0xBF800000, 0x00000000),
    (0xBF800000, 0x3F800000, 0x00000000),
    # sums below 2^-126 are exact and flush, keeping their sign
    (0x00C00000, 0x80800000, 0x00000000),
    (0x80C00000, 0x00800000, 0x80000000),
    (0x00800000, 0x00800000, 0x01000000),
    (0x00800001, 0x80800000, 0x00000000),
    # max finite plus half an ulp (2^103) ties to 2^128
    (0x7F7FFFFF, 0x73000000, 0x7F800000),
    (0x7F7FFFFF, 0x72FFFFFF, 0x7F7FFFFF),
    (0x7F800000, 0xFF800000, 0x7FC00000),
    (0x7F800000, 0x7F800000, 0x7F800000),
    (0xFF800000, 0x7F7FFFFF, 0xFF800000),
    (0x7FC00001, 0x3F800000, 0x7FC00000),
    (0x4B800000, 0x3F800000, 0x4B800000),  # 2^24 + 1: tie to even
    (0x4B800000, 0x40400000, 0x4B800002),
]


@pytest.mark.parametrize("case", FMUL_CASES)
def test_fmul_hand(case):
    a, b, expected = case
    assert scalar(fa.fmul, a, b) == expected
    assert scalar(fa.fmul, b, a) == expected
    assert ex.fmul(a, b) == expected


@pytest.mark.parametrize("case", FADD_CASES)
def test_fadd_hand(case):
    a, b, expected = case
    assert scalar(fa.fadd, a, b) == expected
    assert scalar(fa.fadd, b, a) == expected
    assert ex.fadd(a, b) == expected


def test_fsub_signs():
    assert scalar(fa.fsub, 0x3F800000, 0x3F800000) == 0
    assert scalar(fa.fsub, 0x80000000, 0x00000000) == 0x80000000
    assert scalar(fa.fsub, 0x7F800000, 0x7F800000) == fa.F32_NAN
    assert scalar(fa.fsub, 0xFF800000, 0xFF800000) == fa.F32_NAN


def test_operations_against_exact():
    rng = np.random.default_rng(11)
    a = edge_patterns(rng, 3000)
    b = edge_patterns(rng, 3000)
    # Pull half of the b operands close to a, so that sums cancel.
    near = (a ^ rng.integers(0, 8, a.size, dtype=np.uint32)) ^ np.uint32(0x80000000)
    b = np.where(rng.random(a.size) < 0.5, near, b).astype(np.uint32)
    added = fa.fadd(a, b)
    multiplied = fa.fmul(a, b)
    for index in range(a.size):
        x, y = int(a[index]), int(b[index])
        assert int(added[index]) == ex.fadd(x, y), (hex(x), hex(y))
        assert int(multiplied[index]) == ex.fmul(x, y), (hex(x), hex(y))


def test_results_never_subnormal():
    rng = np.random.default_rng(12)
    a = edge_patterns(rng, 20000)
    b = edge_patterns(rng, 20000)
    for result in (fa.fadd(a, b), fa.fmul(a, b)):
        exponent = (result >> 23) & 0xFF
        assert not ((exponent == 0) & ((result & 0x7FFFFF) != 0)).any()


def test_fmax():
    values = np.array([[0xFF800000, 0x3F800000, 0xC0000000, 0x00000000]], dtype=np.uint32)
    assert int(fa.fmax(values)[0]) == 0x3F800000
    values[0, 2] = 0x7FA00000
    assert int(fa.fmax(values)[0]) == fa.F32_NAN
    assert int(fa.fmax(np.array([[0xFF800000, 0xFF800000]], dtype=np.uint32))[0]) == 0xFF800000


# ----------------------------------------------------------------------------
# Formats


def test_bf16_decode():
    assert int(fa.bf16_to_f32(np.uint16(0x3F80))) == 0x3F800000
    assert int(fa.bf16_to_f32(np.uint16(0x0001))) == 0x00000000
    assert int(fa.bf16_to_f32(np.uint16(0x807F))) == 0x80000000
    assert int(fa.bf16_to_f32(np.uint16(0x0080))) == 0x00800000
    assert int(fa.bf16_to_f32(np.uint16(0xFF81))) == fa.F32_NAN
    assert int(fa.bf16_to_f32(np.uint16(0xFF80))) == 0xFF800000


def test_e4m3_conversion_matches_ml_dtypes():
    codes = np.arange(256, dtype=np.uint8)
    ours = fa.e4m3_to_bf16(codes)
    reference = codes.view(ml_dtypes.float8_e4m3fn).astype(np.float32)
    nan = np.isnan(reference)
    assert nan.sum() == 2
    assert (ours[nan] == fa.BF16_NAN).all()
    assert (fa.bf16_value(ours[~nan]) == reference[~nan]).all()
    # signed zeros and the subnormal 0.001 * 2^-6
    assert int(ours[0x80]) == 0x8000
    assert int(ours[0x01]) == 0x3B00
    assert int(ours[0x7E]) == bf16(448.0)
    # every converted value is a normal BF16 or a zero
    exponent = (ours >> 7) & 0xFF
    assert not ((exponent == 0) & ((ours & 0x7F) != 0)).any()


def test_bf16_output_rounding():
    rng = np.random.default_rng(13)
    bits = rng.integers(0x00800000, 0x7F800000, 100000, dtype=np.uint32)
    bits |= rng.integers(0, 2, bits.size, dtype=np.uint32) << 31
    reference = bits.view(np.float32).astype(ml_dtypes.bfloat16).view(np.uint16)
    assert (fa.f32_to_bf16(bits) == reference).all()
    assert int(fa.f32_to_bf16(np.uint32(0x7F7FFFFF))) == 0x7F80
    assert int(fa.f32_to_bf16(np.uint32(0x3F808000))) == 0x3F80
    assert int(fa.f32_to_bf16(np.uint32(0x3F818000))) == 0x3F82
    assert int(fa.f32_to_bf16(np.uint32(0xFFC01234))) == fa.BF16_NAN


def test_p16():
    assert int(fa.p16(np.uint32(0x3F000080))) == 0x3F000000
    assert int(fa.p16(np.uint32(0x3F000180))) == 0x3F000200
    assert int(fa.p16(np.uint32(0x3F000081))) == 0x3F000100
    assert int(fa.p16(np.uint32(0x3F7FFF80))) == 0x3F800000
    assert int(fa.p16(np.uint32(0x3F800000))) == 0x3F800000
    assert int(fa.p16(np.uint32(0))) == 0
    assert int(fa.p16(np.uint32(0x7FC00000))) == fa.F32_NAN


# ----------------------------------------------------------------------------
# Dot4


def dot4_bf16(a, b):
    product, exponent = fa.bf16_products(np.array([a], dtype=np.uint16), np.array([b], dtype=np.uint16))
    return int(fa.dot4(product, exponent)[0])


DOT4_CASES = [
    # 1 + 2 + 3 + 4
    ([bf16(1), bf16(2), bf16(3), bf16(4)], [bf16(1)] * 4, f32(10.0)),
    # cancellation keeps the small term, which is inside the guard bits
    ([bf16(16), bf16(-16), bf16(1), 0], [bf16(16), bf16(16), bf16(1), bf16(7)], f32(1.0)),
    # a product below the 2^(emax - 8) grid is truncated away: exact rounding
    # would give 1 + 2^-22, dot4 gives 1
    ([bf16(1), bf16(1.5), 0, 0], [bf16(1), bf16(2.0**-23), 0, 0], f32(1.0)),
    # M is the product of the 8-bit significands (2.25 has M = 192 * 192 and
    # the same e as 1.0), so the grid is 2^-22 and 1.5 * 2^-22 keeps 2^-22
    ([bf16(1.5), bf16(1.5), 0, 0], [bf16(1.5), bf16(2.0**-22), 0, 0], 0x40100001),
    # the truncation is of the magnitude, so negative terms shrink too
    ([bf16(1), bf16(-1.5), 0, 0], [bf16(1), bf16(2.0**-23), 0, 0], f32(1.0)),
    # exact zero sum is +0, also from negative zeros
    ([bf16(1), bf16(-1), 0, 0], [bf16(1), bf16(1), 0, 0], 0),
    ([0x8000, 0x8000, 0x8000, 0x8000], [bf16(1)] * 4, 0),
    # a tiny negative result flushes to -0
    ([bf16(-(2.0**-63)), 0, 0, 0], [bf16(2.0**-64), 0, 0, 0], 0x80000000),
    # overflow of a finite sum
    ([0x7F7F, 0x7F7F, 0, 0], [bf16(2), bf16(2), 0, 0], 0x7F800000),
    # specials
    ([0x7FC1, bf16(1), 0, 0], [bf16(1)] * 4, fa.F32_NAN),
    ([0x7F80, bf16(1), 0, 0], [0, bf16(1), 0, 0], fa.F32_NAN),
    ([0x7F80, bf16(1), 0, 0], [0x0001, bf16(1), 0, 0], fa.F32_NAN),  # denormal is zero
    ([0x7F80, 0xFF80, 0, 0], [bf16(1), bf16(1), 0, 0], fa.F32_NAN),
    ([0x7F80, 0x7F80, 0, 0], [bf16(2), bf16(-2), 0, 0], fa.F32_NAN),
    ([0x7F80, bf16(1e30), 0, 0], [bf16(2), bf16(-1e30), 0, 0], 0x7F800000),
    ([0xFF80, 0, 0, 0], [bf16(3), 0, 0, 0], 0xFF800000),
]


@pytest.mark.parametrize("case", DOT4_CASES)
def test_dot4_hand(case):
    a, b, expected = case
    assert dot4_bf16(a, b) == expected
    assert ex.dot4("bf16", a, b) == expected


def random_bf16(rng, shape, spread=40):
    exponent = rng.integers(127 - spread, 127 + spread, shape)
    bits = (rng.integers(0, 2, shape) << 15) | (exponent << 7) | rng.integers(0, 128, shape)
    return bits.astype(np.uint16)


def test_dot4_against_exact():
    rng = np.random.default_rng(14)
    count = 3000
    a = random_bf16(rng, (count, 4), 12)
    b = random_bf16(rng, (count, 4), 12)
    # zeros, denormals and specials in a few lanes
    pick = rng.random((count, 4))
    specials = np.array([0, 0x8000, 0x0005, 0x7F80, 0xFF80, 0x7FC0], dtype=np.uint16)
    a = np.where(pick < 0.05, rng.choice(specials, (count, 4)), a)
    p = fa.p16(rng.integers(0x30000000, 0x3F800001, (count, 4), dtype=np.uint32))
    p = np.where(pick > 0.9, np.uint32(0), p).astype(np.uint32)
    x = edge_patterns(rng, count * 4).reshape(count, 4)

    got_bf16 = fa.dot4(*fa.bf16_products(a, b))
    got_p16 = fa.dot4(*fa.p16_products(p, a))
    got_f32 = fa.dot4(*fa.rounded_products(fa.bf16_to_f32(a), x))
    for row in range(count):
        assert int(got_bf16[row]) == ex.dot4("bf16", a[row].tolist(), b[row].tolist())
        # dot4 with P16 is written with the BF16 operand first in the restatement
        assert int(got_p16[row]) == ex.dot4("p16", a[row].tolist(), p[row].tolist())
        assert int(got_f32[row]) == ex.dot4("f32", a[row].tolist(), x[row].tolist())


def test_dot4_truncation_bound():
    """The truncation loss stays below 3 * 2^(emax - G)."""
    rng = np.random.default_rng(15)
    a = random_bf16(rng, (20000, 4), 10)
    b = random_bf16(rng, (20000, 4), 10)
    product, exponent = fa.bf16_products(a, b)
    got = fa.f32_value(fa.dot4(product, exponent))
    exact = product.sum(axis=-1)
    e_max = np.where(product != 0, exponent, -(1 << 20)).max(axis=-1)
    rounding = np.abs(exact) * 2.0**-24 * 1.0001
    assert (np.abs(got - exact) <= 3 * np.ldexp(1.0, e_max - 8) + rounding + np.abs(got) * 2.0**-24).all()


# ----------------------------------------------------------------------------
# Score PE and sum16


def test_score_pe_partial_sums():
    # T_0 = 2^24, T_1 = 1, T_2 = -2^24, T_3 = 1. With the two partial sums
    # acc0 = 2^24 - 2^24 = 0 and acc1 = 2, so s = 2; one running sum would
    # lose the first 1 to rounding and give 1.
    q = np.zeros(32, dtype=np.uint16)
    k = np.zeros(32, dtype=np.uint16)
    q[0], k[0] = bf16(4096), bf16(4096)
    q[4], k[4] = bf16(1), bf16(1)
    q[8], k[8] = bf16(-4096), bf16(4096)
    q[12], k[12] = bf16(1), bf16(1)
    assert int(fa.scores(q[None], k[None])[0, 0]) == f32(2.0)


def test_score_pe_against_exact():
    rng = np.random.default_rng(16)
    for d in (32, 48, 128):
        q = random_bf16(rng, (4, d), 6)
        k = random_bf16(rng, (16, d), 6)
        got = fa.scores(q, k)
        for row in range(4):
            for key in range(16):
                acc = [0, 0]
                for t in range(d // 4):
                    term = ex.dot4("bf16", q[row, 4 * t : 4 * t + 4].tolist(), k[key, 4 * t : 4 * t + 4].tolist())
                    acc[t % 2] = ex.fadd(acc[t % 2], term)
                assert int(got[row, key]) == ex.fadd(acc[0], acc[1])


def test_sum16_tree_order():
    # ((a0 + a1) + (a2 + a3)) + ...: 2^24 + 1 + 1 + ... in pairs
    values = np.array([[f32(2.0**24), f32(1.0), f32(1.0), f32(1.0)] + [0] * 12], dtype=np.uint32)
    # a_0 = 2^24 (tie to even), a_1 = 2, b_0 = 2^24 + 2
    assert int(fa.sum16(values)[0]) == f32(2.0**24 + 2)
    rng = np.random.default_rng(17)
    values = edge_patterns(rng, 16 * 200).reshape(200, 16)
    got = fa.sum16(values)
    for row in range(200):
        level = values[row].tolist()
        while len(level) > 1:
            level = [ex.fadd(level[2 * n], level[2 * n + 1]) for n in range(len(level) // 2)]
        assert int(got[row]) == level[0]
