"""A short run of the false-alarm stress: no check of a fault-free slice fails."""

import numpy as np

import rzf_arith as fa
import rzf_stress


def test_no_false_alarm():
    tally = rzf_stress.run(checks=5000, seed=7, rows=64, long_tiles=8)
    assert tally.alarms == [], rzf_stress.report(tally)
    assert max(tally.worst.values()) < 1.0


def test_long_key_range():
    tally = rzf_stress.Tally()
    rzf_stress.long_scenario(np.random.default_rng(3), tally, 64, 16, 24)
    assert tally.alarms == []
    assert tally.run["output/long"] == 16 * 24
    assert tally.run["drain/long"] == 16


def test_flush_max_margin():
    tally = rzf_stress.Tally()
    rng = np.random.default_rng(5)
    for d in (112, 128):
        rzf_stress.score_scenario(rng, tally, "flush_max", d, 64)
    assert tally.alarms == []
    assert 0.5 < tally.worst["score/flush_max"] < 1.0


def test_vsum_flush_margin():
    tally = rzf_stress.Tally()
    rng = np.random.default_rng(5)
    for _ in range(4):
        rzf_stress.output_scenario(rng, tally, "vsum_flush", 128, 32)
    assert tally.alarms == []

    # Every V tile flushes, so the flag skips every comparison
    assert tally.run["output/vsum_flush"] == 0
    assert tally.flush_skipped["output/vsum_flush"] == 4 * 32
    assert 0.9 < tally.worst_flushed["output/vsum_flush"] < 1.0


def score_row(q, k):
    """Score check of one row, as (ss, cs, ca, pass, tolerance finite, K flush flag)."""
    q = rzf_stress.exact_bf16(q[None, :])
    k = rzf_stress.exact_bf16(k)
    s, passes, finite, _, flushed = rzf_stress.score_checks(q, k)
    ksum, kabs, _, _ = fa.tile_checksums(k, np.zeros_like(k))
    product, exponent = fa.rounded_products(fa.bf16_to_f32(q), ksum[None, :])
    cs = fa.score_schedule(product, exponent)
    product, exponent = fa.rounded_products(fa.bf16_to_f32(fa.bf16_abs(q)), kabs[None, :])
    ca = fa.score_schedule(product, exponent)
    return fa.sum16(s)[0], cs[0], ca[0], bool(passes[0]), bool(finite[0]), bool(flushed)


def straddle_row(d=32):
    """Sixteen scores whose exact sum is 2^128 - 3 * 2^102, just below the
    overflow point; sum16 rounds two of its adds up and reaches 2^128."""
    digits = [(128, 0, 1)] * 5 + [(128, 0, 0), (128, 0, 1), (128, 0, 0)] + [(128, 0, 1)] * 3
    digits += [(128, 0, 0)] + [(127, 255, 125)] * 4
    q = np.zeros(d)
    q[:3] = [2.0**62, 2.0**54, 2.0**47]
    k = np.zeros((16, d))
    k[:, :3] = np.array(digits) * 2.0**55
    return q, k


def test_straddle_row():
    ss, cs, ca, passes, finite, flushed = score_row(*straddle_row())
    assert fa.f32_is_inf(ss) and cs == ca == 0x7F7FFFFF and finite and not flushed
    assert passes, "ss overflows while cs and ca stay finite"


def test_straddle_family():
    tally = rzf_stress.Tally()
    rng = np.random.default_rng(11)
    for d in rzf_stress.HEAD_DIMS:
        for name in ("straddle", "straddle_neg"):
            rzf_stress.score_scenario(rng, tally, name, d, 64)
    assert tally.alarm_count == 0, rzf_stress.report(tally)


def test_output_straddle_family():
    tally = rzf_stress.Tally()
    rng = np.random.default_rng(13)
    for d in rzf_stress.HEAD_DIMS:
        rzf_stress.output_scenario(rng, tally, "straddle", d, 64)
    assert tally.alarm_count == 0, rzf_stress.report(tally)


def test_ksum_flush_row():
    q = np.zeros(32)
    q[0] = 2.0**120
    k = np.zeros((16, 32))
    k[0, 0] = 1.5 * 2.0**-126
    k[1, 0] = -(2.0**-126)
    ss, cs, ca, passes, finite, flushed = score_row(q, k)
    assert fa.f32_value(ss) == 2.0**-7 and cs == 0 and finite
    assert flushed, "the key sum flushes, which q scales up to 2^-7, so the K tile's flag skips the row"
