"""One-track sectors on the synthesized reduced top in the top-level testbench."""

import concurrent.futures
import os
import shutil
import subprocess
import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
sys.path[:0] = [str(ROOT / "dv" / "tests"), str(ROOT / "dv" / "tb"), str(ROOT / "dv" / "gate")]

import conftest  # noqa: E402
import gate_unit  # noqa: E402
import tb_run  # noqa: E402
import test_top_onetrack as onetrack  # noqa: E402

LIBRARY = Path(os.environ.get("SBR_GATE_LIBRARY", ""))
ENGINE_NETLIST = Path(os.environ.get("SBR_GATE_ENGINE_NETLIST", ""))
ENGINE_FILES = ["rtl/sbr_sova_engine.sv", "rtl/sbr_sova_acs.sv", "rtl/sbr_sova_path.sv",
                "rtl/sbr_sova_rel_update.sv", "rtl/sbr_sova_best.sv"]
PORTS_NETLIST = Path(os.environ.get("SBR_GATE_PORTS_NETLIST", ""))
PORTS_FILES = ["rtl/sbr_regs.sv", "rtl/sbr_axi.sv", "rtl/sbr_timing.sv"]
PACKAGES = ["rtl/sbr_pkg.sv", "rtl/sbr_capture_pkg.sv", "rtl/sbr_bmu_pkg.sv",
            "rtl/sbr_equalizer_pkg.sv", "rtl/sbr_llr_pkg.sv", "rtl/sbr_sova_pkg.sv"]


# Modules of the view verilated on their own into protected libraries. Each
# is built once for all its instances, and no verilation parses more of the
# view than the modules under its own top.
BLOCKS = ["sbr_sova_rel_update", "sbr_sova_engine", "sbr_bmu_lane", "sbr_equalizer_track",
          "sbr_frontend_lane", "sbr_scheduler_decisions", "sbr_sync_soft", "sbr_timing",
          "sbr_llr_apr"]


def block_library(name, wrappers):
    """Build one module of the view with --lib-create. Returns its wrapper
    and library, both named after the module, and whether it was rebuilt."""
    out = conftest.BUILD / "gate" / "blocks" / name
    sources = PACKAGES + ["dv/macros/macros.f"]
    files = []
    for source in sources:
        if source.endswith(".f"):
            files += conftest._expand_filelist(conftest._source(source))
        else:
            files.append(conftest._source(source))
    cmd = [
        "verilator", "--cc", "--build", "-j", conftest.JOBS,
        "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "--x-assign", "unique", "--x-initial", "unique",
        "-O2", "--top-module", name, "--lib-create", name, "--Mdir", str(out),
        "-MAKEFLAGS", "OPT_FAST=-O1 OPT_GLOBAL=-O1 OPT_SLOW=-O1",
        "--output-groups", "0", "--output-split-cfuncs", "2000", "--stats",
        "+define+SBR_SMALL", "+define+SBR_GATE", "-y", str(LIBRARY), "+libext+.v",
    ] + files + [str(w) for w in wrappers] + [str(LIBRARY / f"{name}.v")]
    wrapper, library = out / f"{name}.sv", out / f"lib{name}.a"
    depfile, stamp = out / f"V{name}__ver.d", out / "inputs.sha256"
    if (library.exists() and stamp.exists()
            and stamp.read_text() == conftest._inputs_digest(cmd, depfile)):
        return wrapper, library, False
    if out.exists():
        shutil.rmtree(out)
    out.mkdir(parents=True)
    with open(out / "build.log", "w") as handle:
        result = subprocess.run(cmd, stdout=handle, stderr=subprocess.STDOUT, cwd=ROOT)
    if result.returncode != 0:
        tail = (out / "build.log").read_text()[-4000:]
        raise RuntimeError(f"Verilator build of block {name} failed:\n{tail}")
    digest = conftest._inputs_digest(cmd, depfile)
    if digest is not None:
        stamp.write_text(digest)
    return wrapper, library, True


def blocks_under(name, blocks):
    """Blocks instantiated anywhere below one module of the view."""
    found, stack, seen = [], [name], set()
    while stack:
        module = stack.pop()
        for line in (LIBRARY / f"{module}.v").read_text().splitlines():
            match = gate_unit.INSTANCE.match(line)
            if not match or match.group(1) in seen:
                continue
            child = match.group(1)
            seen.add(child)
            if child in blocks:
                found.append(child)
            elif (LIBRARY / f"{child}.v").exists():
                stack.append(child)
    return found


def gate_binary():
    # The simulation view holds every standard cell as logic, so only the
    # clock gate and the RAM macros need models. Its modules are read from a
    # directory with one file a module, so that a verilation reads only the
    # modules under its own top.
    assert LIBRARY.is_dir(), f"SBR_GATE_LIBRARY does not name a directory: '{LIBRARY}'"
    names = []
    for base in BLOCKS:
        found = sorted(path.stem for path in LIBRARY.glob(f"{base}_gate*.v"))
        assert found, f"no module of {base} in {LIBRARY}"
        names += found
    inner = {name: blocks_under(name, names) for name in names}

    # Blocks whose inner blocks are built go two at a time
    built = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=2) as pool:
        while len(built) < len(names):
            ready = [name for name in names if name not in built
                     and all(child in built for child in inner[name])]
            jobs = {name: pool.submit(block_library, name,
                                      [built[child][0] for child in inner[name]])
                    for name in ready}
            for name, job in jobs.items():
                built[name] = job.result()

    # The libraries are not in Verilator's dependency file, and a wrapper
    # stays the same while its ports do, so a rebuilt block would otherwise
    # leave the testbench linked with its old library
    if any(rebuilt for _, _, rebuilt in built.values()):
        (conftest.BUILD / "gate" / "vtb" / "inputs.sha256").unlink(missing_ok=True)

    # A static library must come ahead of the ones it calls
    wrappers = [built[name][0] for name in names]
    libraries = [built[name][1] for name in reversed(names)]
    sources = PACKAGES + ["dv/macros/macros.f"] + [str(w) for w in wrappers] + ["dv/tb/tb.f"]
    return conftest.verilator_build("gate/vtb", sources, "tb_top",
                                    defines=("SBR_SMALL", "SBR_GATE"),
                                    flags=["-y", str(LIBRARY), "+libext+.v",
                                           "--output-split-cfuncs", "2000", "--stats"]
                                    + [str(library) for library in libraries])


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
