"""Tables, Newton reciprocal, log2 and the normalizer row."""

import math
import re
from pathlib import Path

import numpy as np
import pytest

import rzf_arith as fa

TABLE_FILE = Path(__file__).resolve().parents[2] / "rtl" / "include" / "rzf_tables.vh"


def f32(value):
    return int(np.float32(value).view(np.uint32))


def test_constants():
    assert (fa.C1, fa.C2) == (46516320, 16121328)
    assert (fa.K1, fa.K2, fa.K3) == (1549082005, 774541002, 516360668)
    assert fa.EXP2_TAB[0] == 0x4000000 and fa.EXP2_TAB[127] == 0x7F4F08B


def test_tables_by_formula():
    for i in range(128):
        assert abs(fa.EXP2_TAB[i] - 2 ** (i / 128) * 2**26) <= 0.5 + 1e-6
        assert abs(fa.RECIP_SEED[i] - 2**16 / (1 + (2 * i + 1) / 256)) <= 0.5
        assert abs(fa.LOG_RC[i] - 2**30 / (1 + i / 128)) <= 0.5 + 1e-6
        assert abs(fa.LOG_TAB[i] - math.log2(1 + i / 128) * 2**30) <= 0.5 + 1e-6


@pytest.mark.parametrize(
    "name, table",
    [
        ("rzf_exp2_tab", fa.EXP2_TAB),
        ("rzf_recip_seed", fa.RECIP_SEED),
        ("rzf_log_rc", fa.LOG_RC),
        ("rzf_log_tab", fa.LOG_TAB),
    ],
)
def test_tables_match_rtl_include(name, table):
    text = TABLE_FILE.read_text()
    body = text.split(f"function")
    matches = [part for part in body if re.match(rf"\s*\[\d+:0\]\s*{name}\s*;", part)]
    assert len(matches) == 1, f"{name} not found in the table include"
    entries = dict(
        (int(index), int(value, 16))
        for index, value in re.findall(rf"7'd(\d+)\s*:\s*{name}\s*=\s*\d+'h([0-9A-Fa-f]+)\s*;", matches[0])
    )
    assert sorted(entries) == list(range(128))
    assert [entries[i] for i in range(128)] == table.tolist()


def test_recip_residual():
    # Every significand L, not a random sample of them
    fraction = np.arange(0, 1 << 23, dtype=np.uint32)
    significand = fraction | np.uint32(fa.F32_ONE)
    r = fa.recip(significand)
    residual = np.abs(fa.f32_value(significand) * fa.f32_value(r) - 1.0)
    worst = float(residual.max())
    over = int((residual > 2.0**-22.69).sum())
    print(f"reciprocal residual over all {fraction.size} L: 2^{np.log2(worst):.3f}, {over} above 2^-22.69")
    assert worst <= 2.0**-22.69


def test_recip_scaling():
    l = np.array([f32(1.0), f32(2.0), f32(3.0), f32(1024.0), f32(1000.5)], dtype=np.uint32)
    r = fa.recip(l)
    significand = (l & np.uint32(0x7FFFFF)) | np.uint32(fa.F32_ONE)
    exponent = ((l >> 23) & 0xFF).astype(np.int64) - 127
    assert (fa.f32_value(r) == fa.f32_value(fa.recip(significand)) * np.ldexp(1.0, -exponent)).all()
    assert int(fa.recip(np.uint32(fa.F32_POS_INF))) == 0


def test_log2_fixed_point():
    rng = np.random.default_rng(32)
    l = np.concatenate(
        [
            rng.integers(f32(1.0), f32(2.0**20), 1 << 20, dtype=np.uint32),
            np.arange(f32(1.0), f32(2.0), 1 << 8, dtype=np.uint32),
        ]
    ).astype(np.uint32)
    fixed = fa.log2_fixed(l)
    assert (fixed >= 0).all()
    error = np.abs(fixed / 2.0**30 - np.log2(fa.f32_value(l)))
    worst = float(error.max())
    print(f"log2 fixed-point error over {l.size} values: 2^{np.log2(worst):.2f}")
    assert worst <= 2.0**-28
    assert int(fa.lg(np.uint32(f32(1.0)))) == 0
    assert int(fa.lg(np.uint32(f32(8.0)))) == f32(3.0)


def test_normalize_rows():
    d = 4
    m = np.array([f32(0.0), fa.F32_NAN, fa.F32_NEG_INF, f32(3.0), f32(1.0)], dtype=np.uint32)
    l = np.array([f32(1.0), f32(2.0), 0, fa.F32_NAN, f32(2.0)], dtype=np.uint32)
    o = np.zeros((5, d), dtype=np.uint32)
    o[0] = [f32(1.0), f32(-2.0), 0, f32(0.5)]
    o[2] = [fa.F32_NAN] * d  # O of a fully masked row is never looked at
    o[4] = [f32(3.0), f32(-1.0), f32(1e-30), fa.F32_POS_INF]
    out, lse, masked = fa.normalize(m, l, o)

    one = fa.recip(np.uint32(f32(1.0)))
    assert out[0].tolist() == fa.fmul(o[0], one).tolist()
    assert int(lse[0]) == 0
    assert (out[1] == fa.F32_NAN).all() and int(lse[1]) == fa.F32_NAN
    assert (out[2] == 0).all() and int(lse[2]) == fa.F32_NEG_INF
    assert (out[3] == fa.F32_NAN).all() and int(lse[3]) == fa.F32_NAN
    half = fa.recip(np.uint32(f32(2.0)))
    assert out[4].tolist() == fa.fmul(o[4], half).tolist()
    assert int(out[4, 3]) == fa.F32_POS_INF
    # (1 + 1) * LN2
    assert int(lse[4]) == int(fa.fmul(np.uint32(f32(2.0)), np.uint32(fa.LN2)))
    assert masked.tolist() == [False, False, True, False, False]
