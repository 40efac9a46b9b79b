"""make synth's ordering, reruns and report, on a copy of the repository with a stand-in flow."""

import re
import shutil
import subprocess
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]

# Stands in for the OpenROAD flow: a netlist per unit, and a summary shaped like
# synth_timing.tcl's with every box present as a model or listed as unmodelled.
FLOW = r"""
RESULT = $(WORK_HOME)/results/asap7/$(UNIT)/base
do-yosys-canonicalize:
	@true
do-yosys:
	@mkdir -p $(RESULT)
	@echo "module $(UNIT); endmodule" > $(RESULT)/1_2_yosys.v
	@echo "synthesized $(UNIT)" >> $(LOG)
run:
	@mkdir -p $(SYNTH_MODELS)
	@summary=$(SYNTH_MODELS)/$(UNIT).summary; \
	printf 'design $(UNIT)\nstd_cells 100\nstd_area 10.0\nmacros 2\nmacro_area 5.0\n' > $$summary; \
	for box in $(SYNTH_BOXES); do \
	  test -f $(SYNTH_MODELS)/$${box}_WC.lib || echo "unmodelled $$box" >> $$summary; \
	  case $$box in sbr_bmu_lane|sbr_sova_engine) count=10 ;; sbr_frontend_lane) count=3 ;; *) count=1 ;; esac; \
	  echo "box $$box $$count" >> $$summary; \
	done; \
	printf 'setup_wns_WC 12.5\nhold_wns_WC 3.0\nsetup_wns_BC 40.0\nhold_wns_BC -2.0\n' >> $$summary; \
	printf 'setup_tns_WC 0.0\nsetup_failing_endpoints 0\npath 12.5 9 start end\n' >> $$summary
	@test "$(UNIT)" = sbr_top || touch $(SYNTH_MODELS)/$(UNIT)_WC.lib $(SYNTH_MODELS)/$(UNIT)_BC.lib
	@echo "timed $(UNIT)" >> $(LOG)
	@echo "corner WC: setup wns 12.5 ps, hold wns 3.0 ps"
	@echo "SYNTH_DONE $(UNIT)"
"""

UNITS = ["sbr_sova_engine", "sbr_equalizer", "sbr_llr", "sbr_sample_buffer", "sbr_scheduler",
         "sbr_bmu_lane", "sbr_sync", "sbr_axi", "sbr_regs", "sbr_frontend_lane", "sbr_timing",
         "sbr_defect", "sbr_frontend", "sbr_top"]


@pytest.fixture
def checkout(tmp_path):
    for folder in ("rtl", "syn"):
        shutil.copytree(ROOT / folder, tmp_path / "repo" / folder)
    (tmp_path / "flow").mkdir()
    (tmp_path / "flow" / "Makefile").write_text(FLOW)
    return tmp_path


def make(checkout, target, **variables):
    log = checkout / "flow.log"
    log.unlink(missing_ok=True)
    settings = {"FLOW_HOME": checkout / "flow", "LOG": log, "SYNTH_JOBS": 4}
    settings.update(variables)
    result = subprocess.run(
        ["make", "--no-print-directory", "-f", "syn/synth.mk", target]
        + [f"{key}={value}" for key, value in settings.items()],
        cwd=checkout / "repo", capture_output=True, text=True, timeout=900, check=False)
    steps = log.read_text().splitlines() if log.exists() else []
    return result, steps


def summary(checkout, unit):
    return checkout / "repo" / "build" / "synth" / "models" / f"{unit}.summary"


def test_synth_full_run(checkout):
    result, steps = make(checkout, "synth")
    assert result.returncode == 0, result.stdout + result.stderr
    assert sorted(steps) == sorted([f"synthesized {unit}" for unit in UNITS]
                                   + [f"timed {unit}" for unit in UNITS])
    assert steps.index("timed sbr_frontend") > steps.index("timed sbr_frontend_lane")
    assert steps[-1] == "timed sbr_top"
    assert re.search(r"^make synth wall time \d+ s$", result.stdout, re.MULTILINE)

    # 100 cells a unit: eleven single units, ten engines, ten BMU lanes, three front-end lanes
    assert "block total: 3400 standard cells, 68 macros" in result.stdout
    rows = {line.split()[0]: line.split() for line in result.stdout.splitlines()
            if line[:1].strip() and line.split()[0] in UNITS}
    assert set(rows) == set(UNITS)
    assert rows["sbr_frontend_lane"][1] == "3"
    assert rows["sbr_bmu_lane"][1] == "10"
    assert rows["sbr_sova_engine"][7] == "-2.0"


def test_synth_rerun_redoes_changed_units_only(checkout):
    assert make(checkout, "synth")[0].returncode == 0

    result, steps = make(checkout, "synth")
    assert result.returncode == 0, result.stdout
    assert steps == [], result.stdout

    tiler = checkout / "repo" / "rtl" / "sbr_scheduler_tiler.sv"
    tiler.write_text(tiler.read_text() + "\n")
    result, _ = make(checkout, "synth-report")
    assert result.returncode != 0
    assert "sbr_scheduler: synthesized from other RTL" in result.stdout
    assert "sbr_top: timed through a model of sbr_scheduler from other RTL" in result.stdout
    assert "sbr_sova_engine:" not in result.stdout

    result, steps = make(checkout, "synth")
    assert result.returncode == 0, result.stdout
    assert steps == ["synthesized sbr_scheduler", "timed sbr_scheduler", "synthesized sbr_top",
                     "timed sbr_top"], result.stdout


@pytest.mark.parametrize("damage", ["missing_unit", "missing_field", "failing", "unmodelled",
                                    "no_paths", "unparsed"])
def test_synth_report_fails(checkout, damage):
    assert make(checkout, "synth")[0].returncode == 0
    file = summary(checkout, "sbr_llr")
    text = file.read_text()
    if damage == "missing_unit":
        file.unlink()
        expected = "sbr_llr: not synthesized"
    elif damage == "missing_field":
        file.write_text(re.sub(r"^hold_wns_BC .*\n", "", text, flags=re.MULTILINE))
        expected = "sbr_llr: summary lacks hold_wns_BC"
    elif damage == "failing":
        file.write_text(text.replace("setup_failing_endpoints 0", "setup_failing_endpoints 3"))
        expected = "sbr_llr: fails setup at 3 endpoints"
    elif damage == "unmodelled":
        file = summary(checkout, "sbr_top")
        file.write_text(file.read_text() + "unmodelled sbr_llr\n")
        expected = "sbr_top: timed without models of sbr_llr"
    elif damage == "no_paths":
        file.write_text(re.sub(r"^path .*\n", "", text, flags=re.MULTILINE))
        expected = "sbr_llr: no worst paths"
    else:
        file.write_text(text.replace("setup_wns_WC 12.5", "setup_wns_WC INF"))
        expected = "sbr_llr: setup_wns_WC is not a number"
    result, _ = make(checkout, "synth-report")
    assert result.returncode != 0
    assert expected in result.stdout


def test_synth_digest_follows_the_hierarchy():
    def files(unit):
        result = subprocess.run(
            ["python3", "syn/synth_digest.py", unit, "--root", ".", "--list"],
            cwd=ROOT, capture_output=True, text=True, check=True)
        return result.stdout.split()[1:]

    engine = files("sbr_sova_engine")
    assert "rtl/sbr_sova_rel_update.sv" in engine
    assert "rtl/sbr_pkg.sv" in engine
    assert not [name for name in engine if "scheduler" in name or "llr" in name]
    top = files("sbr_top")
    listed = [line.strip() for line in (ROOT / "rtl" / "sbr_top.f").read_text().splitlines()
              if line.strip() and not line.startswith(("//", "-", "+"))]
    assert sorted(top) == sorted(listed)


def test_synth_takes_current_units_from_another_run(checkout):
    assert make(checkout, "synth")[0].returncode == 0

    tiler = checkout / "repo" / "rtl" / "sbr_scheduler_tiler.sv"
    tiler.write_text(tiler.read_text() + "\n")
    other = checkout / "repo" / "build" / "synth"
    result, steps = make(checkout, "synth", SYNTH_WORK=checkout / "rerun", SYNTH_FROM=other)
    assert result.returncode == 0, result.stdout
    assert steps == ["synthesized sbr_scheduler", "timed sbr_scheduler", "synthesized sbr_top",
                     "timed sbr_top"]
    assert f"sbr_llr taken from the run in {other}" in result.stdout
    assert "sbr_scheduler taken" not in result.stdout
