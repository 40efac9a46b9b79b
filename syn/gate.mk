# Gate-level runs of the reduced top: make gate

GATE_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
GATE_ROOT    := $(abspath $(GATE_SYN_DIR)/..)
GATE_WORK    ?= $(GATE_ROOT)/build/gate
GATE_NETLIST := $(GATE_WORK)/results/asap7/sbr_top/base/1_2_yosys.v
# Address-space limit of the synthesis in KB, so that it fails on its own
# rather than waking the out-of-memory killer on a shared machine
GATE_MEMORY_KB ?= 8000000

gate_sources = $(addprefix $(GATE_ROOT)/,$(shell sed -e 's://.*::' -e '/^\s*$$/d' \
  -e '/^[-+]/d' $(GATE_ROOT)/rtl/sbr_top.f))

# Every module keeps its hierarchy. The canonicalize hook merges the
# frontend's per-instance copies, so a repeated module is mapped once.
gate_flow = $(MAKE) -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(GATE_SYN_DIR)/pnr_config.mk \
  WORK_HOME=$(GATE_WORK) \
  UNIT=sbr_top \
  UNIT_SYN_DIR=$(GATE_SYN_DIR) \
  UNIT_FILES="$(gate_sources)" \
  UNIT_DEFINES="-D SBR_SMALL" \
  SYNTH_HIERARCHICAL=1 \
  SYNTH_CANONICALIZE_TCL=$(GATE_SYN_DIR)/gate_canonicalize.tcl

GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_COMBINATIONAL = $(foreach group,AO INVBUF OA SIMPLE,$(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_$(group)_RVT_*.v))
GATE_SEQUENTIAL    = $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_SEQ_RVT_*.v)
GATE_MACROS = $(filter-out %/ICGx1_ASAP7_75t_R.sv,$(addprefix $(GATE_ROOT)/,$(shell sed -e 's://.*::' \
  -e '/^\s*$$/d' $(GATE_ROOT)/dv/macros/macros.f)))

.PHONY: gate gate-netlist gate-reset gate-test
gate: gate-reset gate-test

gate-netlist: $(GATE_NETLIST)

$(GATE_NETLIST): $(gate_sources) $(GATE_SYN_DIR)/pnr_config.mk $(GATE_SYN_DIR)/unit_config.mk \
  $(GATE_SYN_DIR)/gate_canonicalize.tcl $(GATE_SYN_DIR)/gate_dedup.py
	@test -n "$(FLOW_HOME)" || { echo "set FLOW_HOME to the OpenROAD flow directory"; exit 1; }
	@mkdir -p $(GATE_WORK)
	@echo "synthesizing the reduced top"
	@start=$$(date +%s); ulimit -v $(GATE_MEMORY_KB); \
	$(gate_flow) -j1 do-yosys-canonicalize do-yosys > $(GATE_WORK)/yosys.log 2>&1 \
	  || { tail -20 $(GATE_WORK)/yosys.log; exit 1; }; \
	echo "seconds $$(( $$(date +%s) - start ))" > $(GATE_WORK)/synth_time
	@grep -h 'Peak memory' $(GATE_WORK)/logs/asap7/sbr_top/base/1_*.log
	@grep -A3 -m1 'Chip area' $(GATE_WORK)/reports/asap7/sbr_top/base/synth_stat.txt || true

# Reset from X in Icarus, with the UDP flops and latches of the cell models
gate-reset: $(GATE_NETLIST)
	@test -n "$(GATE_SEQUENTIAL)" || { echo "no ASAP7 cell models under $(GATE_CELL_DIR)"; exit 1; }
	iverilog -g2012 -DSBR_SMALL -o $(GATE_WORK)/reset.vvp -s tb_gate_reset \
	  $(GATE_ROOT)/rtl/sbr_pkg.sv $(GATE_COMBINATIONAL) $(GATE_SEQUENTIAL) $(GATE_CELL_DIR)/empty.v \
	  $(GATE_MACROS) $(GATE_NETLIST) $(GATE_ROOT)/dv/gate/tb_gate_reset.sv \
	  > $(GATE_WORK)/reset_build.log 2>&1 || { tail -20 $(GATE_WORK)/reset_build.log; exit 1; }
	vvp -n $(GATE_WORK)/reset.vvp | tee $(GATE_WORK)/reset.log
	@grep -q '^GATE RESET PASS' $(GATE_WORK)/reset.log

# One-track test on the netlist in Verilator. Verilator takes no UDP, so the
# combinational models go in without theirs.
gate-test: $(GATE_NETLIST)
	@test -n "$(GATE_COMBINATIONAL)" || { echo "no ASAP7 cell models under $(GATE_CELL_DIR)"; exit 1; }
	@sed '/^primitive/,/^endprimitive/d' $(GATE_COMBINATIONAL) > $(GATE_WORK)/cells_verilator.v
	SBR_TB_SMALL=1 SBR_GATE_NETLIST=$(GATE_NETLIST) SBR_GATE_CELLS=$(GATE_WORK)/cells_verilator.v \
	  $(PYTHON) -m pytest -q -p no:cacheprovider -s $(GATE_ROOT)/dv/gate/test_gate.py
