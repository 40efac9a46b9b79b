"""Sync and sector sequencer against the reference model, through its harness."""

import copy

import numpy as np
import pytest

from conftest import run_sim, verilator_build
from sbr_model import stimulus
from sbr_model import sync as sync_model

SOURCES = ["rtl/sbr_sync.f", "dv/units/sync/sbr_sync_tb.sv"]
SEQ_FIELDS = ("pop", "active", "mode", "slot", "preamble", "data", "sync_pulse", "end_pulse",
              "nbr_use", "seed_set", "step", "ev_cmd_empty", "ev_sync_fail", "ev_abort",
              "ev_overflow", "drained")
MARK = 0b1011000111101000  # 16 bits, first on the medium is bit 15


@pytest.fixture(scope="module")
def harness():
    return verilator_build("vmodel/sync", SOURCES, "sbr_sync_tb")


def plan(**fields):
    base = {"mode": 1, "data_len": 256, "preamble_len": 160, "sync_len": 16, "pattern": MARK,
            "tolerance": 2, "window": 64, "slot": 0, "tag": 1, "nbr_enable": 1,
            "nbr_complete": 0b1111}
    base.update(fields)
    return base


def run(harness, tmp_path, seed, plans):
    rng = np.random.default_rng(seed)
    cycles, commands = stimulus.sync_run(rng, plans)
    stim = tmp_path / "stim.txt"
    out = tmp_path / "out.txt"
    stimulus.write_sync_stimulus(stim, cycles, commands)
    run_sim(harness, [f"stim={stim}", f"out={out}", "+verilator+rand+reset+2",
                      f"+verilator+seed+{seed}"], timeout=120)
    got = {"seq": [], "start": [], "end": [], "write": []}
    for line in out.read_text().splitlines():
        kind, *values = line.split()
        got[kind].append(tuple(int(value) for value in values))
    want = sync_model.run_sync(cycles, copy.deepcopy(commands))

    for cycle, (expected, actual) in enumerate(zip(want["seq"], got["seq"])):
        expected_values = tuple(expected[name] for name in SEQ_FIELDS)
        if actual[1:] != expected_values:
            fields = [f"{name} expected {w}, RTL {g}" for name, w, g in
                      zip(SEQ_FIELDS, expected_values, actual[1:]) if w != g]
            raise AssertionError(f"seq cycle {cycle}: " + "; ".join(fields))
    for kind in ("start", "end", "write"):
        for index, (expected, actual) in enumerate(zip(want[kind], got[kind])):
            # A model without sync_retries in its end records runs zones without
            # re-acquisition, where the count is 0
            if kind == "end" and len(expected) == len(actual) - 1:
                expected = (*expected, 0)
            assert actual == expected, f"{kind} {index}: expected {expected}, RTL gave {actual}"
        assert len(got[kind]) == len(want[kind]), f"{kind} record count"
    return want


def test_normal_sectors(harness, tmp_path):
    """Two- and three-track sectors, a track missing the mark, edge bits, writes."""
    plans = [plan(mode=1, slot=1, tag=5),
             plan(mode=2, slot=2, tag=6, tolerance=1, mark_errors={0: 1, 1: 3}, nbr_enable=0),
             plan(mode=0, slot=3, tag=7, sync_len=32, pattern=0xB38F_0E5A, tolerance=0,
                  preamble_len=96)]
    want = run(harness, tmp_path, 1, plans)
    assert len(want["end"]) == 3 and all(record[3:8] == (0,) * 5 for record in want["end"])


def test_errors_and_aborts(harness, tmp_path):
    """Lock loss, servo gate, early read-gate fall, no mark, empty queue, overflow."""
    plans = [plan(slot=0, tag=1, lock_lost=100),
             plan(slot=1, tag=2, servo=30),
             plan(slot=2, tag=3, gate_fall=90),
             plan(slot=3, tag=4, mark_errors={0: 8, 1: 8}, tolerance=0, window=16),
             plan(slot=0, tag=5, overflow=60),
             plan(slot=0, tag=9, no_command=True)]
    want = run(harness, tmp_path, 2, plans)
    statuses = [record[3:8] for record in want["end"]]
    assert len(statuses) == 5 and all(any(status) for status in statuses)
    assert any(line["ev_cmd_empty"] for line in want["seq"])
