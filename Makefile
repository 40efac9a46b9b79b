# Saraburi-TDMR build, lint, test and implementation targets

SHELL     := /bin/bash
TOP       := sbr_top
FILELIST  := rtl/sbr_top.f
BUILD     := build
PYTHON    ?= python3
JOBS      ?= $(shell nproc)
# pytest-xdist workers; use fewer on a machine shared with other runs
TEST_WORKERS ?= auto
PYTEST    := $(PYTHON) -m pytest -q -p no:cacheprovider

include syn/unit.mk
-include syn/synth.mk
# Layout and gate-level runs, outside CI
include syn/pnr.mk
include syn/gate.mk

.PHONY: all lint lint-verilator lint-verilator-full lint-verilator-small lint-verilator-layout \
        lint-slang lint-slang-full lint-slang-small lint-slang-layout format-check test test-long coverage tb-build latency throughput robustness accuracy \
        elab elab-full elab-small formal formal-open mutants clean

all: lint test elab

# Lint: both shipped builds, full size and reduced, and the layout builds. The
# parts are independent, so make -j runs them side by side.
lint: lint-verilator lint-slang format-check

lint-verilator: lint-verilator-full lint-verilator-small lint-verilator-layout

lint-verilator-full:
	verilator --lint-only -Wall --top-module $(TOP) rtl/sbr_lint.vlt -f $(FILELIST)

lint-verilator-small:
	verilator --lint-only -Wall --top-module $(TOP) +define+SBR_SMALL rtl/sbr_lint.vlt -f $(FILELIST)

# slang at its default warning level, every warning an error
lint-slang: lint-slang-full lint-slang-small lint-slang-layout

lint-slang-full:
	slang --top $(TOP) -f $(FILELIST) -Werror

lint-slang-small:
	slang --top $(TOP) -DSBR_SMALL -f $(FILELIST) -Werror

# The layout builds are never simulated, so each unit that syn/pnr.mk lays out
# with SBR_LAYOUT is linted alone with the defines and file list of its entry.
# The per-unit targets stay out of .PHONY, like those of elab.
LAYOUT_UNITS := $(foreach unit,$(PNR_UNITS),$(if $(findstring SBR_LAYOUT,$(PNR_DEFINES_$(unit))),$(unit)))

lint-verilator-layout: $(addprefix lint-verilator-layout-,$(LAYOUT_UNITS))

lint-verilator-layout-%:
	verilator --lint-only -Wall --top-module $* $(subst -D ,+define+,$(PNR_DEFINES_$*)) \
	  rtl/sbr_lint.vlt -f $(call pnr_filelist,$*)

lint-slang-layout: $(addprefix lint-slang-layout-,$(LAYOUT_UNITS))

lint-slang-layout-%:
	slang --top $* $(PNR_DEFINES_$*) -f $(call pnr_filelist,$*) -Werror

format-check:
	@for file in $$(sed -e 's://.*::' -e '/^\s*$$/d' -e '/^[-+]/d' $(FILELIST)); do \
	  verible-verilog-format --flagfile .verible-format --verify $$file > /dev/null 2>&1 \
	    || { echo "not formatted: $$file"; exit 1; }; \
	done

# Self-checking unit and top-level tests on pytest-xdist workers. The long
# top-level runs are a separate tier outside CI.
#
# The full-size top-level testbench takes minutes to build, so it is started
# in the background before pytest, and the unit tests run meanwhile at a lower
# priority. The top-level tests wait on the build's lock and then share the
# binary. The build is not a make prerequisite because make -n would run it.
TB_LOG := $(BUILD)/$(if $(SBR_BUILD_TAG),$(SBR_BUILD_TAG)/)tb-build.log

test:
	@mkdir -p $(dir $(TB_LOG))
	@$(PYTHON) -c '$(tb_build)' > $(TB_LOG) 2>&1 & prebuild=$$!; \
	nice -n 5 $(PYTEST) dv/tests -m "not long" -n $(TEST_WORKERS) --dist worksteal --durations=20; \
	status=$$?; wait $$prebuild; exit $$status

test-long:
	@mkdir -p $(dir $(TB_LOG))
	@$(PYTHON) -c '$(tb_build)' > $(TB_LOG) 2>&1 & prebuild=$$!; \
	nice -n 5 $(PYTEST) dv/tests -m long -n $(TEST_WORKERS) --dist worksteal --durations=20; \
	status=$$?; wait $$prebuild; exit $$status

# The test tier again with every testbench built with line, branch and
# cover-point counters (dv/cover), in build/coverage, then the merge and the
# report. CI can run this in place of make test, so the suite runs once. The
# target fails when a test fails, when rtl/ line or branch coverage is under
# 90 %, or when a cover point of the test plan is missed.
COVERAGE_BUILD := $(BUILD)/coverage

coverage:
	@rm -rf $(COVERAGE_BUILD)/coverage-data
	@SBR_COVERAGE=1 SBR_BUILD_TAG=coverage $(MAKE) --no-print-directory test; status=$$?; \
	$(PYTHON) dv/cover/report.py --data $(COVERAGE_BUILD)/coverage-data \
	  --out $(COVERAGE_BUILD)/report || status=1; \
	exit $$status

# Top-level testbench alone, the build the top-level tests use
tb_build = import sys; sys.path[:0] = ["dv/tests", "dv/tb"]; import tb_run; print(tb_run.build())

tb-build:
	$(PYTHON) -c '$(tb_build)'

# Latency of a 4 KB one-track sector, run whether or not the test is marked
# as a known failure, so the figure is printed as measured
latency:
	@log=$$(mktemp); \
	$(PYTEST) dv/tests/test_top_latency.py --runxfail -s 2>&1 | tee $$log; \
	status=$${PIPESTATUS[0]}; \
	echo "---"; grep -E '^latency ' $$log || echo "latency not measured"; \
	rm -f $$log; exit $$status

# Engine occupancy of 200 back-to-back 4 KB two-track sectors with one global
# iteration each, printed as measured. About 1.9 million cycles, 20 to 45
# minutes of simulation a run at full size, then the model comparisons.
throughput:
	@log=$$(mktemp); \
	$(PYTEST) dv/tests/test_top_throughput.py -s 2>&1 | tee $$log; \
	status=$${PIPESTATUS[0]}; \
	echo "---"; grep -E '^throughput ' $$log || echo "throughput not measured"; \
	rm -f $$log; exit $$status

# Thermal asperities in three-track sectors at 26 dB: the share flagged within
# 8 bits of onset and the BER outside the spans against the same sectors
# without asperities, printed as measured
robustness:
	@log=$$(mktemp); \
	$(PYTEST) dv/tests/test_top_robustness.py -k target -s 2>&1 | tee $$log; \
	status=$${PIPESTATUS[0]}; \
	echo "---"; grep -E '^robustness ' $$log || echo "robustness not measured"; \
	rm -f $$log; exit $$status

# Fixed-point against floating-point SNR at BER 1e-3 on the study's channel,
# every mode, at least 100 errors a point; fails on a gap over 0.3 dB
accuracy:
	$(PYTHON) dv/model/accuracy_run.py --jobs 3

# Elaboration: no latch, combinational loop, undriven or multiply driven net.
# Flattened, the full-size design takes too long, so it is checked one unit at
# a time with the hierarchy kept: the top with its units as black boxes, then
# each unit of the top alone. Submodules that a unit repeats many times (lanes,
# reliability updates) are black boxes there and are checked once on their
# own. Every unit is elaborated with its default parameters, which is how the
# top instantiates them. Run with make -j to check units side by side. The
# reduced build is checked flat, which also finds a loop through the ports of
# two modules.
ELAB_UNITS    := $(shell sed -nE 's/^\s*(sbr_[a-z0-9_]+)\s+u_[a-z0-9_]+\s.*/\1/p' rtl/sbr_top.sv | sort -u)
ELAB_REPEATED := $(filter $(basename $(notdir $(wildcard rtl/*.sv))), \
  sbr_bmu_lane sbr_llr_lane sbr_sova_rel_update)
ELAB_FULL     := $(TOP) $(ELAB_UNITS) $(ELAB_REPEATED)

elab: elab-full elab-small

elab-full: $(addprefix elab-full-,$(ELAB_FULL))
	@echo "full-size elaboration checked $(words $(ELAB_FULL)) units: $(ELAB_FULL)"

elab_boxes = $(foreach box,$(filter-out $*,$(if $(filter $(TOP),$*),$(ELAB_UNITS)) \
  $(ELAB_REPEATED)),--blackboxed-module $(box))
elab_read = read_slang --keep-hierarchy -f $(FILELIST) -f dv/macros/macros.f --top $* $(elab_boxes)

# The per-unit targets must stay out of .PHONY, because make does not apply a
# pattern rule to a phony target and would skip the check silently.
elab-full-%:
	@mkdir -p $(BUILD)/elab/full
	yosys -q -w 'did not match any module' -l $(BUILD)/elab/full/$*.log \
	  -p '$(elab_read); script syn/elab_full.ys'

elab-small:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys_small.log -s syn/elab_small.ys

# Proofs at reduced size, one sby run each. Every run has its own time limit
# in its sby file, and a failed, undecided or timed-out run fails its target.
# Run with make -j to prove side by side. The metric spread is proved on small
# trellises. formal-open holds its runs at the full 16 states, whose induction
# step does not close within its limit yet.
FORMAL_PROOFS := window-order segment-ownership retire-order retire-progress \
                 metric-spread-two-track metric-spread-one-track \
                 axi-reset axi-hold axi-attributes axi-valid-hold axi-write-cache \
                 axi-boundary axi-read-rate axi-write-data axi-read-limit axi-write-limit \
                 apb-wait-states apb-slverr apb-reset apb-zone-wait apb-read-defined
FORMAL_OPEN   := metric-spread-two-track-full metric-spread-one-track-full

.PHONY: formal-open $(addprefix formal-,$(FORMAL_PROOFS) $(FORMAL_OPEN))

formal: $(addprefix formal-,$(FORMAL_PROOFS))

formal-open: $(addprefix formal-,$(FORMAL_OPEN))

formal_run = @mkdir -p $(BUILD)/formal; cd dv/formal && \
  sby -f -d ../../$(BUILD)/formal/$(1) $(2) > ../../$(BUILD)/formal/$(1).log 2>&1; \
  status=$$?; tail -n 4 ../../$(BUILD)/formal/$(1).log; \
  grep -q 'DONE (PASS, rc=0)' ../../$(BUILD)/formal/$(1).log && exit $$status; \
  echo "formal: $(1) did not pass"; exit 1

formal-window-order:
	$(call formal_run,window-order,sbr_scheduler_order.sby)

formal-segment-ownership:
	$(call formal_run,segment-ownership,sbr_sample_buffer_segments.sby)

formal-retire-order:
	$(call formal_run,retire-order,sbr_llr_retire_order.sby)

formal-retire-progress:
	$(call formal_run,retire-progress,sbr_llr_retire_progress.sby)

formal-metric-spread-two-track:
	$(call formal_run,metric-spread-two-track,sbr_sova_acs_spread.sby two_track)

formal-metric-spread-one-track:
	$(call formal_run,metric-spread-one-track,sbr_sova_acs_spread.sby one_track)

formal-metric-spread-two-track-full:
	$(call formal_run,metric-spread-two-track-full,sbr_sova_acs_spread.sby two_track_full)

formal-metric-spread-one-track-full:
	$(call formal_run,metric-spread-one-track-full,sbr_sova_acs_spread.sby one_track_full)

formal-axi-reset:
	$(call formal_run,axi-reset,sbr_axi_bus.sby reset)

formal-axi-hold:
	$(call formal_run,axi-hold,sbr_axi_bus.sby hold)

formal-axi-attributes:
	$(call formal_run,axi-attributes,sbr_axi_bus.sby attributes)

formal-axi-valid-hold:
	$(call formal_run,axi-valid-hold,sbr_axi_bus.sby valid_hold)

formal-axi-write-cache:
	$(call formal_run,axi-write-cache,sbr_axi_bus.sby write_cache)

formal-axi-boundary:
	$(call formal_run,axi-boundary,sbr_axi_bus.sby boundary)

formal-axi-read-rate:
	$(call formal_run,axi-read-rate,sbr_axi_bus.sby read_rate)

formal-axi-write-data:
	$(call formal_run,axi-write-data,sbr_axi_bus.sby write_data)

formal-axi-read-limit:
	$(call formal_run,axi-read-limit,sbr_axi_bus.sby read_limit)

formal-axi-write-limit:
	$(call formal_run,axi-write-limit,sbr_axi_bus.sby write_limit)

formal-apb-wait-states:
	$(call formal_run,apb-wait-states,sbr_regs_apb.sby wait_states)

formal-apb-slverr:
	$(call formal_run,apb-slverr,sbr_regs_apb.sby slverr)

formal-apb-reset:
	$(call formal_run,apb-reset,sbr_regs_apb.sby reset)

formal-apb-zone-wait:
	$(call formal_run,apb-zone-wait,sbr_regs_apb.sby zone_wait)

formal-apb-read-defined:
	$(call formal_run,apb-read-defined,sbr_regs_apb.sby read_defined)

# Mutants of dv/mutants/mutants.tsv, each on a copy of the committed rtl/.
# Every job runs one pytest with a Verilator build of SBR_BUILD_JOBS (2)
# compile jobs, so half the cores as jobs keeps the machine about full.
MUTANT_JOBS ?= $(shell echo $$(( $$(nproc) / 2 > 1 ? $$(nproc) / 2 : 1 )))

mutants:
	$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS)

clean:
	rm -rf $(BUILD)
