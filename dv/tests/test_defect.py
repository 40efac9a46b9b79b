"""Defect monitor against the reference model, cycle by cycle, through its harness."""

import numpy as np
import pytest

from conftest import run_harness, verilator_build
from sbr_model import defect, stimulus

SOURCES = ["rtl/sbr_defect.f", "dv/units/defect/sbr_defect_tb.sv"]
NAMES = ("loop_hold", "erase", "reader_failed", "fallback", "defect_event", "ev_reader_fail")

ZONE = {"ta_threshold": 1000, "dropout_threshold": 20, "dropout_len": 16, "erase_pre": 8,
        "erase_post": 16, "fail_len": 300}


@pytest.fixture(scope="module")
def harness():
    return verilator_build("vmodel/defect", SOURCES, "sbr_defect_tb")


def run(harness, tmp_path, seed, zone, skip=(), **options):
    entries = stimulus.defect_run(np.random.default_rng(seed), **options)
    return compare(harness, tmp_path, seed, entries, zone, skip)


def compare(harness, tmp_path, seed, entries, zone, skip=()):
    """Every output of the harness against the model in every cycle but those
    in skip. Returns the model's outputs."""
    stim = tmp_path / "stim.txt"
    out = tmp_path / "out.txt"
    stimulus.write_defect_stimulus(stim, entries, zone)
    actual = [tuple(int(value) for value in line.split())
              for line in run_harness(harness, stim, out, seed)]
    expected = defect.run_defect(entries, zone)
    assert len(actual) == len(expected)
    for cycle, (want, got) in enumerate(zip(expected, actual)):
        if cycle in skip:
            continue
        if got[1:] != want:
            fields = [f"{name} expected {w}, RTL {g}"
                      for name, w, g in zip(NAMES, want, got[1:]) if w != g]
            raise AssertionError(f"cycle {cycle}: " + "; ".join(fields))
    return expected


def test_asperities_and_dropouts(harness, tmp_path):
    expected = run(harness, tmp_path, 1, ZONE,
                   asperities=((1000, 41, 300), (1060, 30, -300), (3000, 64, 400)),
                   dropouts=((2, 2000, 60), (0, 4200, 10)))
    assert sum(line[4] for line in expected) >= 3
    assert any(line[1] for line in expected)


def test_reader_failure_and_clear_by_firmware(harness, tmp_path):
    zone = dict(ZONE, erase_pre=70, erase_post=40)
    expected = run(harness, tmp_path, 2, zone, dead=(1, 1600), fail_clear_at=(1100,),
                   asperities=((4800, 20, 350),))
    assert any(line[3] for line in expected), "no reader failed"


def test_gates_disabled_detectors_and_clear(harness, tmp_path):
    zone = dict(ZONE, ta_threshold=0, dropout_len=0, fail_len=0, erase_pre=0, erase_post=0)
    run(harness, tmp_path, 3, zone, clear_at=600, clip_rate=0.01,
        inactive=((300, 340),), invalid={200, 201, 450})
    run(harness, tmp_path, 4, dict(ZONE, erase_pre=63), clear_at=700,
        asperities=((2780, 30, 300),), inactive=((900, 920),), invalid=set(range(500, 505)))


def test_short_asperities_caught_by_adc_level(harness, tmp_path):
    # Short asperities whose eight-sample sum stays under ta_threshold and
    # whose front-end samples saturate like data peaks: only the ADC level
    # can flag them
    zone = dict(ZONE, ta_threshold=3000, ta_adc_threshold=40, erase_pre=0, erase_post=0)
    asperities = ((1200, 3, 520), (2400, 2, -530), (3600, 4, 500), (4800, 1, 600))
    expected = run(harness, tmp_path, 5, zone, asperities=asperities, clip_rate=0)
    erased = {4 * (cycle - defect.ERASE_DELAY) + lane
              for cycle, line in enumerate(expected) for lane in range(4) if line[1] >> lane & 1}
    for first, length, _ in asperities:
        assert erased & set(range(first, first + length)), f"asperity at step {first} missed"

    without = defect.run_defect(stimulus.defect_run(np.random.default_rng(5), asperities=asperities,
                                                    clip_rate=0),
                                dict(zone, ta_adc_threshold=0))
    assert sum(line[4] for line in without) < sum(line[4] for line in expected)
