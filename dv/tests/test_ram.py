"""RAM wrappers, as plain arrays and as tiles of the macro models, against a reference array."""

import pytest

from conftest import run_sim, verilator_build

SOURCES = ["rtl/sbr_ram_sp.sv", "rtl/sbr_ram_1r1w.sv", "dv/macros/fakeram7_64x21.sv",
           "dv/macros/fakeram7_64x25.sv", "dv/macros/fakeram7_64x28.sv",
           "dv/macros/fakeram7_128x64.sv", "dv/macros/fakeram7_256x32.sv",
           "dv/macros/fakeram7_256x34.sv", "dv/macros/fakeram7_2048x39.sv",
           "dv/macros/fakeram7_64x256.sv", "dv/macros/fakeram7_256x256.sv",
           "dv/macros/fakeregfile_32x46.sv", "dv/macros/fakeregfile_64x64.sv",
           "dv/macros/fakeregfile_128x64.sv", "dv/macros/sbr_macro_sp_model.sv",
           "dv/macros/sbr_macro_rf_model.sv", "dv/units/ram/sbr_ram_tb.sv"]

# Shape (width, depth) and whether the wrappers are built from macro tiles
CASES = {
    "array_wide_odd": (100, 300, False),
    "macros_neighbor_bank": (34, 1152, True),
    "macros_wide_odd": (100, 300, True),
}


@pytest.mark.parametrize("case", sorted(CASES))
def test_ram(case):
    width, depth, macros = CASES[case]
    binary = verilator_build(f"regs/ram_{case}", SOURCES, "sbr_ram_tb",
                             defines=("SYNTHESIS",) if macros else (),
                             flags=(f"-GWIDTH={width}", f"-GDEPTH={depth}"))
    result = run_sim(binary, ["seed=3"], timeout=60, seed=3)
    assert "TB PASS" in result.stdout, result.stdout[-3000:]
