"""Sample buffer unit testbench: data integrity, ordering, release, overflow, abort, reset."""

import pytest

from conftest import run_sim, verilator_build

SOURCES = [
    "rtl/sbr_pkg.sv",
    "rtl/sbr_ram_sp.sv",
    "rtl/sbr_sample_buffer_fifo.sv",
    "rtl/sbr_sample_buffer_write.sv",
    "rtl/sbr_sample_buffer_segments.sv",
    "rtl/sbr_sample_buffer_banks.sv",
    "rtl/sbr_sample_buffer.sv",
    "dv/units/buffer/sbr_sample_buffer_tb.sv",
]

SIZES = {"full": (), "small": ("SBR_SMALL",)}


@pytest.fixture(scope="module", params=sorted(SIZES))
def binary(request):
    name = f"units_sample_buffer_{request.param}"
    return verilator_build(name, SOURCES, "sbr_sample_buffer_tb", defines=SIZES[request.param])


CASES = [("stream", 1), ("stream", 2), ("overflow", 1), ("abort", 1), ("reset", 1), ("reset", 2)]


@pytest.mark.parametrize("test,seed", CASES)
def test_sample_buffer(binary, test, seed):
    result = run_sim(binary, [f"test={test}", f"seed={seed}"], timeout=120, seed=seed)
    assert "TB PASS" in result.stdout, result.stdout[-3000:]
