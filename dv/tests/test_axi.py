"""AXI manager unit: neighbor fetch, buffer reads and stream against the testbench's memory image."""

import pytest

from conftest import run_sim, verilator_build

SOURCES = ["rtl/sbr_axi.f", "dv/units/axi/sbr_axi_tb.sv"]

RUNS = {
    "default": (1, []),
    "full_sectors_one_burst": (5, ["max_len=36864", "outstanding=0", "rounds=3"]),
    "deep_outstanding_errors": (6, ["max_len=36864", "outstanding=15", "gap_percent=0",
                                    "error_percent=50", "rounds=3"]),
    "no_backpressure": (7, ["request_percent=100", "pop_percent=100", "gap_percent=0"]),
    "slow_pop_slow_memory": (8, ["request_percent=100", "pop_percent=10", "gap_percent=80"]),
    "one_bank_contention": (2, ["same_bank=1", "request_percent=100", "pop_percent=100"]),
    "no_errors": (9, ["error_percent=0"]),
    # A sector without a fetch takes the slot of a 480-bit sector with one
    "reuse_shorter": (10, ["scenario=reuse_complete", "reuse_len=64"]),
    "reuse_longer": (11, ["scenario=reuse_complete", "reuse_len=1024"]),
    "reuse_shorter_during_fetch": (12, ["scenario=reuse_during_fetch", "reuse_len=64"]),
    "reuse_longer_during_fetch": (13, ["scenario=reuse_during_fetch", "reuse_len=1024",
                                       "error_percent=100"]),
    # AXI_CFG.outstanding lowered around a held AR handshake
    "limit_lowered_ready_at_once": (14, ["scenario=limit_lowered", "ar_wait=0"]),
    "limit_lowered_ready_held": (15, ["scenario=limit_lowered", "ar_wait=3"]),
    # An error beat taken in cycles -2 to 2 of a soft reset, whose drain rises
    # in cycle 1
    "error_beat_around_drain": (16, ["scenario=drain_error"]),
}


@pytest.fixture(scope="module")
def binary():
    return verilator_build("regs/axi_unit", SOURCES, "sbr_axi_tb")


@pytest.mark.parametrize("run", sorted(RUNS))
def test_axi(binary, run):
    seed, plusargs = RUNS[run]
    result = run_sim(binary, [f"seed={seed}", *plusargs], timeout=120, seed=seed)
    assert "TB PASS" in result.stdout, result.stdout[-3000:]

