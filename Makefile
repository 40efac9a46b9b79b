# Saraburi-TDMR build, lint, test and implementation targets

TOP       := sbr_top
FILELIST  := rtl/sbr_top.f
BUILD     := build
PYTHON    ?= python3
JOBS      ?= $(shell nproc)

.PHONY: all lint lint-verilator lint-slang format-check test test-quick elab \
        synth-unit synth pnr model clean

all: lint test elab

# Lint: both shipped builds, full size and reduced
lint: lint-verilator lint-slang format-check

lint-verilator:
	verilator --lint-only -Wall --top-module $(TOP) rtl/sbr_lint.vlt -f $(FILELIST)
	verilator --lint-only -Wall --top-module $(TOP) +define+SBR_SMALL rtl/sbr_lint.vlt -f $(FILELIST)

lint-slang:
	slang --top $(TOP) -f $(FILELIST) -Weverything -Wno-unused -Wno-padding \
	  -Wno-implicit-port-type-mismatch
	slang --top $(TOP) -DSBR_SMALL -f $(FILELIST) -Weverything -Wno-unused -Wno-padding \
	  -Wno-implicit-port-type-mismatch

format-check:
	verible-verilog-format --flagfile .verible-format --verify $(shell sed -e 's://.*::' -e '/^\s*$$/d' -e '/^[-+]/d' $(FILELIST))

# Self-checking unit and top-level tests
test:
	$(PYTHON) -m pytest dv/tests -q -p no:cacheprovider

# Elaboration: no latch, combinational loop, undriven or multiply driven net
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	yosys -q -l $(BUILD)/elab/yosys_small.log -s syn/elab_small.ys

clean:
	rm -rf $(BUILD)
