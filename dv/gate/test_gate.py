"""One-track sectors on the synthesized reduced top in the top-level testbench."""

import os
import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
sys.path[:0] = [str(ROOT / "dv" / "tests"), str(ROOT / "dv" / "tb")]

import conftest  # noqa: E402
import tb_run  # noqa: E402
import test_top_onetrack as onetrack  # noqa: E402

NETLIST = Path(os.environ.get("SBR_GATE_NETLIST", ""))
ENGINE_NETLIST = Path(os.environ.get("SBR_GATE_ENGINE_NETLIST", ""))
ENGINE_FILES = ["rtl/sbr_sova_engine.sv", "rtl/sbr_sova_acs.sv", "rtl/sbr_sova_path.sv",
                "rtl/sbr_sova_rel_update.sv", "rtl/sbr_sova_best.sv"]
PORTS_NETLIST = Path(os.environ.get("SBR_GATE_PORTS_NETLIST", ""))
PORTS_FILES = ["rtl/sbr_regs.sv", "rtl/sbr_axi.sv", "rtl/sbr_timing.sv"]
PACKAGES = ["rtl/sbr_pkg.sv", "rtl/sbr_capture_pkg.sv", "rtl/sbr_bmu_pkg.sv",
            "rtl/sbr_equalizer_pkg.sv", "rtl/sbr_llr_pkg.sv", "rtl/sbr_sova_pkg.sv"]


def gate_binary():
    # The simulation view holds every standard cell as logic, so only the
    # clock gate and the RAM macros need models
    assert NETLIST.is_file(), f"SBR_GATE_NETLIST does not name a file: '{NETLIST}'"
    sources = PACKAGES + ["dv/macros/macros.f", str(NETLIST), "dv/tb/tb.f"]
    return conftest.verilator_build("gate/vtb", sources, "tb_top",
                                    defines=("SBR_SMALL", "SBR_GATE"),
                                    flags=("--output-split-cfuncs", "2000"))


def mixed_binary(name, netlist, replaced):
    # RTL top with some units taken from the netlist
    assert netlist.is_file(), f"no netlist of the units at '{netlist}'"
    lines = (ROOT / "rtl" / "sbr_top.f").read_text().splitlines()
    rtl = [line.split("//")[0].strip() for line in lines]
    rtl = [path for path in rtl if path.endswith(".sv") and path not in replaced]
    sources = rtl + ["dv/macros/macros.f", str(netlist), "dv/tb/tb.f"]
    return conftest.verilator_build(name, sources, "tb_top",
                                    defines=("SBR_SMALL", "SBR_GATE"),
                                    flags=("--output-split-cfuncs", "2000"))


@pytest.fixture
def gate_top(monkeypatch):
    assert tb_run.SMALL, "the netlist is of the reduced top, so SBR_TB_SMALL=1 must be set"
    binary = gate_binary()
    monkeypatch.setattr(tb_run, "build", lambda defines=(): binary)
    return binary


@pytest.fixture
def gate_engine_top(monkeypatch):
    assert tb_run.SMALL, "the netlist is of the reduced top, so SBR_TB_SMALL=1 must be set"
    binary = mixed_binary("gate/vtb_engine", ENGINE_NETLIST, ENGINE_FILES)
    monkeypatch.setattr(tb_run, "build", lambda defines=(): binary)
    return binary


@pytest.fixture
def gate_ports_top(monkeypatch):
    assert tb_run.SMALL, "the netlist is of the reduced top, so SBR_TB_SMALL=1 must be set"
    binary = mixed_binary("gate/vtb_ports", PORTS_NETLIST, PORTS_FILES)
    monkeypatch.setattr(tb_run, "build", lambda defines=(): binary)
    return binary


def onetrack_bitexact(name):
    # The script of test_top_onetrack_noisy_bitexact at 24 dB
    snr = 24
    s = onetrack.setup(data_len=512, snr=snr, seed=100 + snr)
    onetrack.sector(s, 0x20 + snr, 512, first=True)
    onetrack.sector(s, 0x40 + snr, 512)
    s.idle(3000)
    tb_run.read_status(s, 2)
    records = tb_run.run(s, name, timeout=7200, trace=False)
    onetrack.compare_with_model(records)

    synced = [r for r in tb_run.status_records(records) if not r[0] & onetrack.SYNC_FAIL]
    assert len(synced) == 2
    assert len(records.llr()) >= 2 * 512 // 16


def test_gate_onetrack_bitexact(gate_top):
    onetrack_bitexact("gate_onetrack_snr24")


def test_gate_engine_onetrack_bitexact(gate_engine_top):
    onetrack_bitexact("gate_engine_onetrack_snr24")


def test_gate_ports_onetrack_bitexact(gate_ports_top):
    onetrack_bitexact("gate_ports_onetrack_snr24")
