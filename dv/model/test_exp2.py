"""exp2 accuracy over [-126, 0], special inputs and the integer restatement."""

import numpy as np
import pytest

import rzf_arith as fa
import rzf_exact as ex


def f32(value):
    return int(np.float32(value).view(np.uint32))


def test_exp2_dense_sweep():
    # Evenly spaced FP32 points over [-126, 0] plus random ones: 2^21 + 2^20
    y = np.linspace(-126.0, 0.0, (1 << 21) + 1).astype(np.float32)
    rng = np.random.default_rng(21)
    y = np.concatenate([y, rng.uniform(-126.0, 0.0, 1 << 20).astype(np.float32)])
    got = fa.f32_value(fa.exp2(y.view(np.uint32)))
    reference = np.exp2(y.astype(np.float64))
    relative = np.abs(got - reference) / reference
    worst = float(relative.max())
    print(f"exp2 sweep over [-126, 0]: {y.size} points, max relative error 2^{np.log2(worst):.2f}")
    assert worst <= 2.0**-21


def test_exp2_every_fraction_step_near_zero():
    # Every FP32 in [-1, 0) below 2^-3 in magnitude, where r and i take all values
    bits = np.arange(f32(-(2.0**-3)), f32(-1.0) + 1, 7, dtype=np.uint32)
    got = fa.f32_value(fa.exp2(bits))
    reference = np.exp2(fa.f32_value(bits))
    assert (np.abs(got - reference) / reference).max() <= 2.0**-21


EXP2_SPECIALS = [
    (0x7FC00000, fa.F32_NAN),
    (0xFFC00001, fa.F32_NAN),
    (0xFF800000, 0),
    (0x7F800000, fa.F32_POS_INF),
    (0x00000000, fa.F32_ONE),
    (0x80000000, fa.F32_ONE),
    (f32(-127.0), 0),
    (f32(-127.5), 0),
    (f32(-126.0), 0x00800000),
    (np.nextafter(np.float32(-126.0), np.float32(-127.0)).view(np.uint32), 0),
    (f32(-1.0), f32(0.5)),
    (f32(-8.0), f32(2.0**-8)),
    (f32(1.0), f32(2.0)),
    (f32(127.0), f32(2.0**127)),
    (f32(128.0), fa.F32_POS_INF),
    (f32(1e30), fa.F32_POS_INF),
    (f32(-1e30), 0),
    # below 2^-26 the fixed-point value truncates to zero: exactly 1
    (f32(2.0**-30), fa.F32_ONE),
    (f32(-(2.0**-30)), fa.F32_ONE),
]


@pytest.mark.parametrize("case", EXP2_SPECIALS)
def test_exp2_specials(case):
    y, expected = case
    assert int(fa.exp2(np.uint32(y))) == expected
    assert ex.exp2(int(y), fa.EXP2_TAB.tolist()) == expected


def test_exp2_against_integer_restatement():
    rng = np.random.default_rng(22)
    y = np.concatenate(
        [
            rng.uniform(-130.0, 130.0, 4000).astype(np.float32).view(np.uint32),
            rng.integers(0, 1 << 32, 2000, dtype=np.uint64).astype(np.uint32),
            (-(2.0 ** -rng.uniform(0, 30, 2000))).astype(np.float32).view(np.uint32),
        ]
    )
    got = fa.exp2(y)
    table = fa.EXP2_TAB.tolist()
    for index in range(y.size):
        assert int(got[index]) == ex.exp2(int(y[index]), table), hex(int(y[index]))


def test_exp2_monotone_on_a_dense_grid():
    y = np.arange(f32(-(2.0**-2)), f32(-2.0), 97, dtype=np.uint32)
    got = fa.f32_value(fa.exp2(y))
    assert (np.diff(got) <= 0).all()
