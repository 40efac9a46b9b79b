"""Register block unit: APB rules, queues, preparer, counters, interrupts and soft reset."""

import pytest

from conftest import run_sim, verilator_build

SOURCES = ["rtl/sbr_regs.f", "dv/units/regs/sbr_regs_tb.sv"]


@pytest.fixture(scope="module")
def binary():
    return verilator_build("regs/regs_unit", SOURCES, "sbr_regs_tb")


@pytest.mark.parametrize("seed", [1, 2, 3])
def test_regs(binary, seed):
    result = run_sim(binary, [f"seed={seed}"], timeout=120, seed=seed)
    assert "TB PASS" in result.stdout, result.stdout[-3000:]


def test_regs_back_to_back(binary):
    # PSEL stays high from each access phase into the next setup phase
    result = run_sim(binary, ["seed=4", "back_to_back"], timeout=120, seed=4)
    assert "back-to-back transfers only" in result.stdout
    assert "TB PASS" in result.stdout, result.stdout[-3000:]


def test_regs_clear_race(binary):
    # STATUS_POP, CMD_PUSH and RETRY writes whose first access cycle is one
    # cycle before, at and one cycle after the soft reset's clear cycle. An
    # assertion that fires stops the run, which then raises here.
    result = run_sim(binary, ["seed=5", "clear_race"], timeout=120, seed=5)
    assert "Assertion failed" not in result.stdout + result.stderr
    assert "soft resets with a write around the clear cycle" in result.stdout
    assert "TB PASS" in result.stdout, result.stdout[-3000:]


def test_regs_ctrl_clear_race(binary):
    # A CTRL write of soft_reset one cycle before, at and one cycle after the
    # clear cycle: only the last may start a new soft reset
    result = run_sim(binary, ["seed=6", "ctrl_clear_race"], timeout=120, seed=6)
    assert "TB PASS" in result.stdout, result.stdout[-3000:]


def test_regs_zone_write_reset_race(binary):
    # A zone write with every PSTRB value and a hardware reset of 1 to 6
    # cycles from its first access cycle, its PREADY cycle or the cycle after.
    # Only the write cut before PREADY is lost.
    result = run_sim(binary, ["seed=7", "zone_reset_race"], timeout=120, seed=7)
    assert "289 zone writes cut by a reset" in result.stdout, result.stdout[-3000:]
    assert "TB PASS" in result.stdout, result.stdout[-3000:]
