# Saraburi-TDMR build, lint, test and implementation targets

TOP       := sbr_top
FILELIST  := rtl/sbr_top.f
BUILD     := build
PYTHON    ?= python3
JOBS      ?= $(shell nproc)

include syn/unit.mk
-include syn/synth.mk

.PHONY: all lint lint-verilator lint-slang format-check test test-long elab \
        formal mutants clean

all: lint test elab

# Lint: both shipped builds, full size and reduced
lint: lint-verilator lint-slang format-check

lint-verilator:
	verilator --lint-only -Wall --top-module $(TOP) rtl/sbr_lint.vlt -f $(FILELIST)
	verilator --lint-only -Wall --top-module $(TOP) +define+SBR_SMALL rtl/sbr_lint.vlt -f $(FILELIST)

# slang at its default warning level, every warning an error
lint-slang:
	slang --top $(TOP) -f $(FILELIST) -Werror
	slang --top $(TOP) -DSBR_SMALL -f $(FILELIST) -Werror

format-check:
	@for file in $$(sed -e 's://.*::' -e '/^\s*$$/d' -e '/^[-+]/d' $(FILELIST)); do \
	  verible-verilog-format --flagfile .verible-format --verify $$file > /dev/null 2>&1 \
	    || { echo "not formatted: $$file"; exit 1; }; \
	done

# Self-checking unit and top-level tests; the long top-level runs are a
# separate tier outside CI
test:
	$(PYTHON) -m pytest dv/tests -q -p no:cacheprovider -m "not long" --durations=20

test-long:
	$(PYTHON) -m pytest dv/tests -q -p no:cacheprovider -m long --durations=20

# Elaboration: no latch, combinational loop, undriven or multiply driven net
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	yosys -q -l $(BUILD)/elab/yosys_small.log -s syn/elab_small.ys

# Bounded proofs at reduced size, outside CI (each takes several minutes)
formal:
	cd dv/formal && sby -f -d ../../$(BUILD)/formal/scheduler_order sbr_scheduler_order.sby
	cd dv/formal && sby -f -d ../../$(BUILD)/formal/buffer_segments sbr_sample_buffer_segments.sby

# Mutants of dv/mutants/mutants.tsv, each on a copy of rtl/ (outside CI)
mutants:
	$(PYTHON) dv/mutants/run.py

clean:
	rm -rf $(BUILD)
