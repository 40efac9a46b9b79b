"""Defect unit testbench: sbr_defect against a step model written from doc/defect.rst."""

import numpy as np
import pytest

from conftest import run_sim, verilator_build

SOURCES = ["rtl/sbr_defect.f", "dv/units/defect/sbr_defect_tb.sv"]
READERS = 3
LANES = 4
RESET_CYCLES = 4
ERASE_LAG = 29
HOLD_LAG = 7
DECIDE_LAG = 5
ADC_LEAD = 7


@pytest.fixture(scope="module")
def defect():
    return verilator_build("vmodel/defect", SOURCES, "sbr_defect_tb")


def make_stimulus(rng, cycles, dying_reader, fail_clear_cycle):
    steps = cycles * LANES
    index = np.arange(steps)
    samples = np.zeros((READERS, steps), dtype=int)
    for reader in range(READERS):
        wave = 200 * np.sin(np.pi / 2 * index + rng.uniform(0, 6)) + rng.normal(0, 25, steps)
        for start in rng.integers(400, steps - 100, size=4):
            wave[start:start + rng.integers(20, 64)] += rng.choice([-1, 1]) * 350
        for start in rng.integers(400, steps - 200, size=3):
            wave[start:start + rng.integers(8, 120)] = rng.normal(0, 3, 1)[0]
        samples[reader] = np.clip(np.round(wave), -512, 511).astype(int)
    dead_from = steps // 3
    samples[dying_reader, dead_from:dead_from + steps // 4] = rng.integers(-2, 3)
    clips = (rng.random((READERS, steps)) < 0.0008).astype(int)
    adc = rng.integers(-40, 41, (READERS, steps))
    for start in rng.integers(400, steps - 100, size=6):
        adc[rng.integers(0, READERS), start:start + rng.integers(1, 4)] = rng.choice([-64, 50, 63])
    rst = np.ones(cycles, dtype=int)
    rst[:RESET_CYCLES] = 0
    active = np.zeros(cycles, dtype=int)
    active[12:] = 1
    for start in rng.integers(100, cycles - 100, size=3):
        active[start:start + rng.integers(4, 30)] = 0
    valid = np.ones(cycles, dtype=int)
    for start in rng.integers(100, cycles - 100, size=3):
        valid[start:start + rng.integers(2, 12)] = 0
    fail_clear = np.zeros(cycles, dtype=int)
    fail_clear[fail_clear_cycle:fail_clear_cycle + 2] = 1 << dying_reader
    return dict(samples=samples, clips=clips, adc=adc, rst=rst, active=active, valid=valid,
                fail_clear=fail_clear)


def write_stimulus(path, stim, zone):
    lines = ["zone " + " ".join(str(zone[key]) for key in
                                ("ta_threshold", "dropout_threshold", "dropout_len",
                                 "erase_pre", "erase_post", "fail_len",
                                 "ta_adc_threshold"))]
    cycles = len(stim["rst"])
    for cycle in range(cycles):
        clip_mask = 0
        for reader in range(READERS):
            for lane in range(LANES):
                clip_mask |= int(stim["clips"][reader, LANES * cycle + lane]) << (4 * reader + lane)
        fields = [stim["rst"][cycle], 0, stim["active"][cycle], stim["valid"][cycle],
                  stim["fail_clear"][cycle], clip_mask]
        fields += [stim["samples"][reader, LANES * cycle + lane]
                   for reader in range(READERS) for lane in range(LANES)]
        fields += [stim["adc"][reader, LANES * cycle + lane]
                   for reader in range(READERS) for lane in range(LANES)]
        lines.append("cycle " + " ".join(str(int(v)) for v in fields))
    path.write_text("\n".join(lines) + "\n")


def model(stim, zone):
    cycles = len(stim["rst"])
    steps = cycles * LANES
    first = RESET_CYCLES
    y = stim["samples"].astype(np.int64).copy()
    y[:, :first * LANES] = 0
    failed = np.zeros((READERS, cycles + 8), dtype=int)
    ev = np.zeros(steps, dtype=int)
    fallback = np.zeros(cycles + 8, dtype=int)
    run = np.zeros(READERS, dtype=np.int64)
    for word in range(first, cycles - DECIDE_LAG - 1):
        decide = word + DECIDE_LAG
        for reader in range(READERS):
            failed[reader, decide + 1] = failed[reader, decide]
            clear = (stim["fail_clear"][decide] >> reader) & 1
            counts = (stim["valid"][word] and stim["active"][decide]
                      and not failed[reader, decide] and not clear)
            found = False
            for lane in range(LANES):
                n = LANES * word + lane
                previous = run[reader]
                if not counts:
                    run[reader] = 0
                    continue
                window = [y[reader, n - j] if n - j >= 0 else 0 for j in range(9)]
                level = sum(window[:8])
                activity = sum(abs(window[j] - window[j + 1]) for j in range(8))
                asperity = zone["ta_threshold"] != 0 and abs(level) > zone["ta_threshold"]
                # ADC sample of the same step, presented ADC_LEAD cycles earlier
                adc_step = n - LANES * ADC_LEAD
                level = zone["ta_adc_threshold"]
                spike = (level != 0 and word - ADC_LEAD >= first
                         and abs(stim["adc"][reader, adc_step]) >= level)
                quiet = activity < 8 * zone["dropout_threshold"]
                run[reader] = min(run[reader] + 1, 65535) if quiet else 0
                dropout = zone["dropout_len"] != 0 and run[reader] >= zone["dropout_len"]
                fail_len = zone["fail_len"]
                fail = fail_len != 0 and run[reader] >= fail_len and previous < fail_len
                if asperity or spike or dropout or stim["clips"][reader, n] or fail:
                    ev[n] = 1
                found = found or fail
            if clear:
                failed[reader, decide + 1] = 0
            elif found:
                failed[reader, decide + 1] = 1
                fallback[decide + 1] = 1
    pre = min(zone["erase_pre"], 63)
    post = zone["erase_post"]
    er = np.zeros(steps, dtype=int)
    hold = np.zeros(steps, dtype=int)
    for n in np.flatnonzero(ev):
        er[max(n - pre, 0):n + post + 1] = 1
        hold[n:n + post + 1] = 1
    erase = np.zeros((cycles, LANES), dtype=int)
    event = np.zeros(cycles, dtype=int)
    loop_hold = np.zeros(cycles, dtype=int)
    for word in range(first, cycles - ERASE_LAG):
        erase[word + ERASE_LAG] = er[LANES * word:LANES * word + LANES]
        previous = er[LANES * word - 1] if word > 0 else 0
        starts = [er[LANES * word + lane] and not (er[LANES * word + lane - 1] if lane else previous)
                  for lane in range(LANES)]
        event[word + ERASE_LAG] = int(any(starts))
    for word in range(first, cycles - HOLD_LAG):
        loop_hold[word + HOLD_LAG] = int(hold[LANES * word:LANES * word + LANES].any())
    return dict(erase=erase, event=event, hold=loop_hold, failed=failed[:, :cycles],
                fallback=fallback[:cycles])


def parse(path):
    rows = np.array([list(map(int, line.split())) for line in path.read_text().splitlines()])
    erase = np.array([[(mask >> lane) & 1 for lane in range(LANES)] for mask in rows[:, 2]])
    failed = np.array([[(mask >> reader) & 1 for mask in rows[:, 3]] for reader in range(READERS)])
    return dict(hold=rows[:, 1], erase=erase, failed=failed, fallback=rows[:, 4],
                event=rows[:, 5], ev_reader_fail=rows[:, 6])


ZONES = [
    dict(ta_threshold=1200, ta_adc_threshold=0, dropout_threshold=20, dropout_len=16,
         erase_pre=8, erase_post=16, fail_len=300),
    dict(ta_threshold=900, ta_adc_threshold=48, dropout_threshold=30, dropout_len=40,
         erase_pre=200, erase_post=3, fail_len=800),
    dict(ta_threshold=0, ta_adc_threshold=0, dropout_threshold=12, dropout_len=0,
         erase_pre=0, erase_post=255, fail_len=150),
    dict(ta_threshold=0, ta_adc_threshold=63, dropout_threshold=20, dropout_len=16,
         erase_pre=8, erase_post=16, fail_len=300),
]


@pytest.mark.parametrize("case", range(len(ZONES)))
def test_defect_matches_model(defect, tmp_path, case):
    rng = np.random.default_rng(100 + case)
    cycles = 2400
    zone = ZONES[case]
    stim = make_stimulus(rng, cycles, dying_reader=case % READERS, fail_clear_cycle=1900)
    stim_path = tmp_path / "stim.txt"
    out_path = tmp_path / "out.txt"
    write_stimulus(stim_path, stim, zone)
    run_sim(defect, [f"stim={stim_path}", f"out={out_path}"], timeout=120)
    got = parse(out_path)
    want = model(stim, zone)
    start = RESET_CYCLES + 1
    stop = cycles - ERASE_LAG
    for key in ("hold", "event"):
        bad = np.flatnonzero(got[key][start:stop] != want[key][start:stop])
        assert bad.size == 0, f"{key} differs first in cycle {bad[0] + start}"
    bad = np.argwhere(got["erase"][start:stop] != want["erase"][start:stop])
    assert bad.size == 0, f"erase differs first in cycle {bad[0][0] + start}"
    assert np.array_equal(got["failed"][:, start:stop], want["failed"][:, start:stop])
    assert np.array_equal(got["fallback"][start:stop], want["fallback"][start:stop])
    assert np.array_equal(got["ev_reader_fail"], got["fallback"])
    # The stimulus must exercise the failure and some spans
    assert want["fallback"].sum() >= 1
    assert want["event"].sum() >= 3
