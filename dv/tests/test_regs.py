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
