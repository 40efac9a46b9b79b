"""Timing loop against the reference model, cycle by cycle, through its harness."""

import numpy as np
import pytest

from conftest import run_sim, verilator_build
from sbr_model import stimulus, timing

SOURCES = ["rtl/sbr_timing.f", "dv/units/timing/sbr_timing_tb.sv"]


@pytest.fixture(scope="module")
def harness():
    return verilator_build("vmodel/timing", SOURCES, "sbr_timing_tb")


def run(harness, tmp_path, seed, sectors, **options):
    rng = np.random.default_rng(seed)
    cycles, zone = stimulus.timing_run(rng, sectors, **options)
    stim = tmp_path / "stim.txt"
    out = tmp_path / "out.txt"
    stimulus.write_timing_stimulus(stim, cycles, zone)
    run_sim(harness, [f"stim={stim}", f"out={out}", "+verilator+rand+reset+2",
                      f"+verilator+seed+{seed}"], timeout=120)
    actual = [tuple(int(value) for value in line.split())
              for line in out.read_text().splitlines() if line.strip()]
    model = timing.Timing()
    expected = []
    for index, entry in enumerate(cycles):
        out_values = model.step(index, dict(entry, zone=zone))
        expected.append((index, out_values["phase"], out_values["freq"], out_values["lock_lost"]))
    return expected, actual


def first_difference(expected, actual):
    for want, got in zip(expected, actual):
        if want != got:
            return f"cycle {want[0]}: expected phase/freq/lock {want[1:]}, RTL gave {got[1:]}"
    return f"{len(expected)} lines expected, RTL gave {len(actual)}"


def test_zero_phase_start_and_tracking(harness, tmp_path):
    sectors = [{"data_cycles": 400, "preamble_cycles": 40},
               {"data_cycles": 300, "preamble_cycles": 30}]
    expected, actual = run(harness, tmp_path, 1, sectors, bias=0.15)
    phases = {line[1] for line in expected}
    assert len(phases) > 3, "the stimulus never moved the phase"
    assert actual == expected, first_difference(expected, actual)


def test_holds_servo_and_gaps(harness, tmp_path):
    sectors = [{"data_cycles": 500, "preamble_cycles": 40, "hold": ((50, 80),),
                "servo": set(range(200, 206)), "gaps": {300, 301, 350}}]
    expected, actual = run(harness, tmp_path, 2, sectors, gains=(0, 4, 600, 0), bias=-0.2)
    assert actual == expected, first_difference(expected, actual)


def test_loss_of_lock(harness, tmp_path):
    sectors = [{"data_cycles": 400, "preamble_cycles": 40},
               {"data_cycles": 200, "preamble_cycles": 40}]
    expected, actual = run(harness, tmp_path, 3, sectors, gains=(5, 12, 40, 6), bias=0.6)
    assert any(line[3] for line in expected), "the stimulus never lost lock"
    assert actual == expected, first_difference(expected, actual)


def test_clear_mid_sector(harness, tmp_path):
    sectors = [{"data_cycles": 300, "preamble_cycles": 40},
               {"data_cycles": 200, "preamble_cycles": 40}]
    expected, actual = run(harness, tmp_path, 4, sectors, clear_at=200, bias=0.1)
    assert actual == expected, first_difference(expected, actual)
