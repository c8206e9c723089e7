"""A short run of the false-alarm stress: no check of a fault-free slice fails."""

import rzf_stress


def test_no_false_alarm():
    tally = rzf_stress.run(checks=5000, seed=7, rows=64, long_tiles=8)
    assert tally.alarms == [], rzf_stress.report(tally)
    assert max(tally.worst.values()) < 1.0


def test_long_key_range():
    import numpy as np

    tally = rzf_stress.Tally()
    rzf_stress.long_scenario(np.random.default_rng(3), tally, 64, 16, 24)
    assert tally.alarms == []
    assert tally.run["output/long"] == 16 * 24
    assert tally.run["drain/long"] == 16
