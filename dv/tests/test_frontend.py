"""Reader front end against the reference model, cycle by cycle, through its harness."""

import sys

import numpy as np
import pytest

from conftest import ROOT, run_harness, verilator_build
from sbr_model import accuracy, frontend, media, records, stimulus

sys.path.insert(0, str(ROOT / "dv" / "tb"))
import tb_run  # noqa: E402

SOURCES = ["rtl/sbr_frontend.f", "dv/units/frontend/sbr_frontend_tb.sv"]

BASE_ZONE = {"dc_shift": 6, "agc_shift": 8, "agc_target": 256, "agc_pre_target": 587,
             "preamble_len": 160, "delay_int": [0, 3, 7], "delay_frac": [0, 5, 12]}


@pytest.fixture(scope="module")
def harness():
    return verilator_build("vmodel/frontend", SOURCES, "sbr_frontend_tb")


def run(harness, tmp_path, seed, zones, **options):
    rng = np.random.default_rng(seed)
    entries, zones = stimulus.frontend_run(rng, zones=zones, **options)
    stim = tmp_path / "stim.txt"
    out = tmp_path / "out.txt"
    stimulus.write_frontend_stimulus(stim, entries, zones)
    actual = [[int(value) for value in line.split()]
              for line in run_harness(harness, stim, out, seed)]
    model = frontend.Frontend()
    zone = None
    compared = 0
    for cycle, (entry, got) in enumerate(zip(entries, actual)):
        # The harness drives a zone line during the cycle before the next cycle line
        zone = zones.get(cycle + 1, zones.get(cycle, zone))
        want = model.step(entry, zone)
        assert got[0] == cycle
        if not want["known"]:
            assert got[1] == 0, f"cycle {cycle}: valid while the pipeline fills"
            continue
        expected = [want["valid"], want["clip"]] + [value for reader in want["samples"]
                                                    for value in reader]
        assert got[1:] == expected, f"cycle {cycle}: expected {expected}, RTL gave {got[1:]}"
        compared += 1
    assert len(actual) == len(entries)
    return compared


def test_loops_and_delays(harness, tmp_path):
    assert run(harness, tmp_path, 1, {0: BASE_ZONE}) > 500


def test_gates_holds_and_failed_reader(harness, tmp_path):
    other = dict(BASE_ZONE, delay_int=[15, 0, 4], delay_frac=[15, 8, 1], dc_shift=3,
                 agc_shift=2, agc_target=180)
    compared = run(harness, tmp_path, 2, {0: BASE_ZONE, 300: other}, servo=set(range(120, 140)),
                   holds=((200, 260),), failed_from=400)
    assert compared > 500


def test_clear_and_extremes(harness, tmp_path):
    extreme = dict(BASE_ZONE, dc_shift=0, agc_shift=0, agc_target=1023, agc_pre_target=1023,
                   preamble_len=4095)
    compared = run(harness, tmp_path, 3, {0: extreme}, clear_at=250, amplitude=40,
                   dc_offset=(30, -40, 0))
    assert compared > 500


# Noiseless random data for the AGC tracking check, after the gain has settled
SETTLE_BITS = 4000
TRACK_BITS = 8192
GAIN_SPREAD = 0.12


def test_agc_tracking_on_noiseless_data():
    """On data the blind AGC follows the data's own amplitude. With the
    testbench zone's tracking shift every reader's gain stays within
    GAIN_SPREAD of its mean, because larger dips over runs of equal bits cost
    noiseless T1 bits in two-track mode."""
    zone = records.decode_zone(tb_run.zone_words(1))
    rng = np.random.default_rng(5)
    bits = media.random_bits(rng, media.TRACK_ROWS, SETTLE_BITS + TRACK_BITS)
    codes = accuracy.adc_codes(media.read_samples(bits))
    model = frontend.Frontend()
    gains = []
    for word in range(codes.shape[1] // 4):
        model.step({"rst_n": int(word > 0), "clear": 0, "servo_gate": 0, "active": 1,
                    "data": 1, "hold": 0, "failed": 0,
                    "adc": codes[:, 4 * word:4 * word + 4].tolist()}, zone)
        gains.append(list(model.gain))
    gains = np.array(gains[SETTLE_BITS // 4:], dtype=float)
    spread = np.abs(gains / gains.mean(axis=0) - 1).max(axis=0)
    assert spread.max() < GAIN_SPREAD, f"gain spread {spread} at agc_shift {zone['agc_shift']}"
