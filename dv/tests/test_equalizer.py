"""Equalizer against the reference model, cycle by cycle, through its harness."""

import numpy as np
import pytest

from conftest import run_harness, verilator_build
from sbr_model import equalizer, stimulus
from sbr_model.params import FULL

SOURCES = ["rtl/sbr_equalizer.f", "dv/units/equalizer/sbr_equalizer_tb.sv"]


@pytest.fixture(scope="module")
def harness():
    return verilator_build("vmodel/equalizer", SOURCES, "sbr_equalizer_tb")


def model_lines(cycles, zones, neighbors, model=None):
    model = model or equalizer.Equalizer(FULL)
    lines = []
    pending = list(neighbors)
    for index, entry in enumerate(cycles):
        while pending and pending[0][0] == index:
            model.neighbor = pending.pop(0)[1]
        # The harness drives a zone line during the cycle before the next cycle line
        zone = zones[min(index + 1, len(zones) - 1)]
        out = model.step(dict(entry, zone=zone))
        start = out["stream_start"]
        line = [index, int(out["valid"]), int(start is not None), out["stream_slot"],
                out["stream_step"]]
        for track in range(3):
            line += out["sample"][track].tolist() + out["decision"][track].tolist()
            line += out["error"][track].tolist()
        line += out["var"].tolist() + out["mse"].tolist()
        lines.append(tuple(int(value) for value in line))
    return lines


NAMES = (["cycle", "valid", "stream_start", "stream_slot", "stream_step"]
         + [f"T{track}.{kind}{lane}" for track in range(3)
            for kind in ("z", "a", "e") for lane in range(4)]
         + [f"var{track}" for track in range(3)] + [f"mse{track}" for track in range(3)])


def first_difference(expected, actual):
    for want, got in zip(expected, actual):
        if want != got:
            fields = [f"{NAMES[i]}: expected {w}, RTL {g}"
                      for i, (w, g) in enumerate(zip(want, got)) if w != g]
            return f"cycle {want[0]}: " + "; ".join(fields[:6])
    return f"{len(expected)} lines expected, RTL gave {len(actual)}"


def run(harness, tmp_path, sectors, seed, zone_edit=None, model=None, **options):
    rng = np.random.default_rng(seed)
    cycles, zones, neighbors = stimulus.equalizer_run(rng, sectors, **options)
    if zone_edit is not None:
        zones = [zone_edit(zone) for zone in zones]
    stim = tmp_path / "stim.txt"
    out = tmp_path / "out.txt"
    stimulus.write_equalizer_stimulus(stim, cycles, zones)
    actual = [tuple(int(value) for value in line.split())
              for line in run_harness(harness, stim, out, seed) if line.strip()]
    expected = model_lines(cycles, zones, neighbors, model)
    return expected, actual


def test_one_track_with_neighbor(harness, tmp_path):
    """Preamble substitution, sync, K stream and LMS on a one-track sector."""
    expected, actual = run(harness, tmp_path, [stimulus.EqSector(0, 512, True)], seed=1)
    assert any(line[2] for line in expected), "the model never started the K stream"
    assert actual == expected, first_difference(expected, actual)


def test_modes_back_to_back(harness, tmp_path):
    """Two- and three-track sectors, one without K, with a hold span, and
    preamble words one and two lanes off the pattern."""
    sectors = [stimulus.EqSector(1, 384, True, hold=((5, 9),),
                                 preamble_flips=((12, (1,)), (25, (0, 2)))),
               stimulus.EqSector(2, 384, False, slot=1),
               stimulus.EqSector(2, 256, True, slot=2)]
    expected, actual = run(harness, tmp_path, sectors, seed=2)
    assert actual == expected, first_difference(expected, actual)


def test_reader_failure_and_gap(harness, tmp_path):
    """Reader 2 fails mid-data (two-reader seeds), then a word goes missing."""
    sectors = [stimulus.EqSector(2, 512, True, fallback_word=40),
               stimulus.EqSector(0, 256, True, gap_word=20, slot=3)]
    expected, actual = run(harness, tmp_path, sectors, seed=3, snr_db=18.0)
    assert actual == expected, first_difference(expected, actual)


def test_clear_mid_sector(harness, tmp_path):
    """A datapath clear in the middle of the data, then a fresh sector."""
    sectors = [stimulus.EqSector(1, 384, True), stimulus.EqSector(1, 256, True, slot=1)]
    expected, actual = run(harness, tmp_path, sectors, seed=4, clear_at=120)
    assert actual == expected, first_difference(expected, actual)


def test_lms_into_both_rails(harness, tmp_path):
    """At lms_shift 0 the LMS of an ordinary one-track sector diverges, and
    the coefficient accumulators must clamp at both ends of their range."""
    model = equalizer.Equalizer(FULL)
    expected, actual = run(harness, tmp_path, [stimulus.EqSector(0, 512, True)], seed=6,
                           zone_edit=lambda zone: dict(zone, lms_shift=0), model=model)
    assert (model.acc == equalizer.ACC_MAX).any() and (model.acc == equalizer.ACC_MIN).any(), \
        "the stimulus left both rails of the coefficients unreached"
    assert actual == expected, first_difference(expected, actual)


def sector_starts(cycles):
    """Cycles in which i_seq.active rises, with the sector's mode."""
    starts = []
    previous = 0
    for index, entry in enumerate(cycles):
        active = entry["rst_n"] and not entry["clear"] and entry["seq"]["active"]
        if active and not previous:
            starts.append((index, entry["seq"]["mode"]))
        previous = active
    return starts


def test_variance_seed_on_mode_change(harness, tmp_path):
    """One-, two-, one- and three-track sectors: a track that becomes detected
    starts from T0's variance instead of the value it kept while idle."""
    sectors = [stimulus.EqSector(0, 384, True), stimulus.EqSector(1, 256, True, slot=1),
               stimulus.EqSector(0, 256, True, slot=2), stimulus.EqSector(2, 256, True, slot=3)]
    rng = np.random.default_rng(5)
    cycles, _, _ = stimulus.equalizer_run(rng, sectors, snr_db=18.0)
    expected, actual = run(harness, tmp_path, sectors, seed=5, snr_db=18.0)

    # The seed rule read off the RTL's own outputs: in the cycle after the
    # start, a newly detected track shows T0's variance of the start cycle
    var = NAMES.index("var0")
    detected = 1
    seeded = 0
    for start, mode in sector_starts(cycles):
        now = (1, 3, 7)[mode]
        for track in (1, 2):
            if (now >> track) & 1 and not (detected >> track) & 1:
                t0_variance = actual[start][var]
                assert t0_variance > 0, f"T0's variance is still zero at the start in {start}"
                assert actual[start + 1][var + track] == t0_variance, \
                    f"T{track} not seeded at the start in cycle {start}"
                seeded += 1
        detected = now
    assert seeded == 3, f"{seeded} seeds, the run should make three"
    assert actual == expected, first_difference(expected, actual)
