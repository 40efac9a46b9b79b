"""Scale unit over every variance, against the scale formula of doc/bmu.rst."""

import math

from conftest import run_sim, verilator_build

SOURCES = ["rtl/sbr_pkg.sv", "rtl/sbr_bmu_pkg.sv", "rtl/sbr_bmu_weight.sv",
           "dv/units/bmu/sbr_bmu_weight_tb.sv"]
VAR_FLOOR = 2048


def expected_scale(variance):
    clamped = max(variance, VAR_FLOOR)
    half = (clamped.bit_length() - 1) // 2
    index = clamped >> (2 * half - 5)
    entry = math.floor(2**15 / math.sqrt(index + 0.5) + 0.5)
    return (entry + 2 ** (half - 3)) >> (half - 2)


def test_every_variance(tmp_path):
    binary = verilator_build("lanes/bmu_weight", SOURCES, "sbr_bmu_weight_tb")
    out = tmp_path / "out.txt"
    result = run_sim(binary, [f"out={out}"], timeout=120)
    assert "TB PASS" in result.stdout
    lines = out.read_text().split("\n")[:-1]
    assert len(lines) == 2**16
    for variance, line in enumerate(lines):
        got_variance, scale = (int(field) for field in line.split())
        assert got_variance == variance, f"line {variance} holds variance {got_variance}"
        assert scale == expected_scale(variance), f"variance {variance}: scale {scale}"
    # The examples of the document
    assert expected_scale(6000) == 300 and expected_scale(65535) == 91
