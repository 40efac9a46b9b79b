"""Defect monitor corner cases against the reference model."""

import numpy as np
import pytest

from sbr_model import defect, stimulus
from test_defect import ZONE, compare, harness  # noqa: F401


def stick(entries, rng, reader, first, last, level):
    """Hold one reader near a level with +-2 of noise over steps first to last."""
    for step in range(first, last):
        cycle, lane = divmod(step, 4)
        entries[cycle]["samples"][reader][lane] = level + int(rng.integers(-2, 3))


def test_stuck_far_from_zero(harness, tmp_path):
    """Readers stuck near +400 and -450 are quiet, so they drop out and one fails.

    The asperity detector is off here because a stuck level would trip it first
    and hide the drop-out path."""
    rng = np.random.default_rng(11)
    entries = stimulus.defect_run(rng, total=1400)
    stick(entries, rng, 1, 800, 1400, 400)
    stick(entries, rng, 2, 2400, 3600, -450)
    stick(entries, rng, 0, 4000, 4200, 505)
    zone = dict(ZONE, ta_threshold=0, fail_len=1000)
    expected = compare(harness, tmp_path, 11, entries, zone)
    assert sum(line[4] for line in expected) >= 3, "the stuck spans raised no drop-outs"
    assert any(line[2] for line in expected), "no reader failed"


@pytest.mark.parametrize("pre, post", [(63, 255), (20, 100)])
def test_clear_with_events_pending(harness, tmp_path, pre, post):
    """An asperity flagged just before a clear must not erase words after it."""
    rng = np.random.default_rng(12 + pre)
    clear_at = 700
    first = 4 * (clear_at - 14)
    entries = stimulus.defect_run(rng, total=1100, clear_at=clear_at,
                                  asperities=((first, 40, 400),))
    zone = dict(ZONE, erase_pre=pre, erase_post=post)
    expected = compare(harness, tmp_path, 12, entries, zone)
    assert any(line[0] for line in expected[clear_at - 12:clear_at + 1]), \
        "the asperity was not flagged before the clear"


@pytest.mark.parametrize("threshold", [1, 46, 63])
def test_adc_level_edges(harness, tmp_path, threshold):
    """An ADC sample flags the front-end step it becomes exactly when its
    magnitude reaches ta_adc_threshold, on both signs and at both rails."""
    rng = np.random.default_rng(13)
    entries = stimulus.defect_run(rng, total=600, clip_rate=0)
    for entry in entries:
        entry["samples"] = [[0] * 4 for _ in range(3)]
        entry["adc"] = [[0] * 4 for _ in range(3)]
    planted = {400: threshold - 1, 801: threshold, 1202: 1 - threshold, 1603: -threshold,
               2000: -64, 2201: 63}
    for step, value in planted.items():
        cycle, lane = divmod(step, 4)
        entries[cycle]["adc"][step % 3][lane] = value
    zone = dict(ZONE, ta_threshold=0, dropout_threshold=0, dropout_len=0, fail_len=0,
                erase_pre=0, erase_post=0, ta_adc_threshold=threshold)
    expected = compare(harness, tmp_path, 13, entries, zone)
    flagged = {4 * (cycle - defect.ERASE_DELAY) + lane
               for cycle, line in enumerate(expected) for lane in range(4) if line[1] >> lane & 1}
    want = {step + 4 * defect.FE_LATENCY for step, value in planted.items()
            if abs(value) >= threshold}
    assert flagged == want
