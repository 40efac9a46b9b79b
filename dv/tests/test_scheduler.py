"""Window scheduler unit testbench: tiling, issue rules, ordering, releases, status, retry, drain."""

import pytest

from conftest import run_sim, verilator_build

SOURCES = [
    "rtl/sbr_pkg.sv",
    "rtl/sbr_ram_sp.sv",
    "rtl/sbr_sample_buffer_fifo.sv",
    "rtl/sbr_scheduler_tiler.sv",
    "rtl/sbr_scheduler_issue.sv",
    "rtl/sbr_scheduler_sector_table.sv",
    "rtl/sbr_scheduler_status.sv",
    "rtl/sbr_scheduler_decisions.sv",
    "rtl/sbr_scheduler.sv",
    "dv/units/scheduler/sbr_scheduler_tb.sv",
]

SIZES = {"full": (), "small": ("SBR_SMALL",)}


@pytest.fixture(scope="module", params=sorted(SIZES))
def binary(request):
    name = f"units_scheduler_{request.param}"
    return verilator_build(name, SOURCES, "sbr_scheduler_tb", defines=SIZES[request.param])


CASES = [("one", 1), ("two", 1), ("three", 1), ("three", 2), ("mix", 1), ("mix", 2),
         ("retry", 1), ("retry", 2), ("drain", 1), ("drain", 2)]


@pytest.mark.parametrize("test,seed", CASES)
def test_scheduler(binary, test, seed):
    result = run_sim(binary, [f"test={test}", f"seed={seed}", "sectors=12"], timeout=300,
                     seed=seed)
    assert "TB PASS" in result.stdout, result.stdout[-3000:]
