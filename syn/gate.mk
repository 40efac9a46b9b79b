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

# Simulation view of the netlist
# Every standard cell is replaced by its Liberty function and flattened into
# the module that holds it, because Verilator does not read the UDPs of the
# platform's cell models. The modules, flops, macros and the clock gate stay
# as they are.
GATE_SIM_NETLIST := $(GATE_WORK)/sbr_top_sim.v
GATE_LIB_DIR     = $(FLOW_HOME)/platforms/asap7/lib/NLDM
GATE_CELL_LIBS   = $(foreach group,AO INVBUF OA SIMPLE SEQ,$(wildcard $(GATE_LIB_DIR)/asap7sc7p5t_$(group)_RVT_SS_nldm_*.lib*))
GATE_MACRO_LIBS  = $(wildcard $(GATE_LIB_DIR)/fakeram7_*.lib $(GATE_LIB_DIR)/fakeregfile_*.lib)

GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_SEQUENTIAL = $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_SEQ_RVT_*.v)
GATE_MACROS = $(addprefix $(GATE_ROOT)/,$(shell sed -e 's://.*::' -e '/^\s*$$/d' \
  $(GATE_ROOT)/dv/macros/macros.f))

.PHONY: gate gate-netlist gate-reset gate-test gate-test-engine gate-test-ports
gate: gate-reset gate-test gate-test-engine gate-test-ports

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

gate_sim_script = $(foreach lib,$(GATE_CELL_LIBS),read_liberty -ignore_miss_func $(lib);) \
  $(foreach lib,$(GATE_MACRO_LIBS),read_liberty -lib $(lib);) \
  read_verilog $(GATE_NETLIST); hierarchy -top sbr_top; \
  setattr -mod -set keep_hierarchy 1 sbr_*; flatten; hierarchy -top sbr_top; \
  select -assert-none t:*_ASAP7_75t_R t:ICGx1_ASAP7_75t_R %d; \
  opt_clean -purge; stat; write_verilog -noattr $(GATE_SIM_NETLIST)

$(GATE_SIM_NETLIST): $(GATE_NETLIST)
	@test -n "$(GATE_CELL_LIBS)" || { echo "no ASAP7 Liberty files under $(GATE_LIB_DIR)"; exit 1; }
	ulimit -v $(GATE_MEMORY_KB); yosys -q -l $(GATE_WORK)/sim_view.log -p '$(gate_sim_script)'

# Reset from X in Icarus. The clock gate is the platform's cell model, whose
# latch is a UDP.
gate-reset: $(GATE_SIM_NETLIST)
	@test -n "$(GATE_SEQUENTIAL)" || { echo "no ASAP7 cell models under $(GATE_CELL_DIR)"; exit 1; }
	ulimit -v $(GATE_MEMORY_KB); iverilog -g2012 -DSBR_SMALL -o $(GATE_WORK)/reset.vvp -s tb_gate_reset \
	  $(GATE_ROOT)/rtl/sbr_pkg.sv $(GATE_SEQUENTIAL) $(filter-out %/ICGx1_ASAP7_75t_R.sv,$(GATE_MACROS)) \
	  $(GATE_SIM_NETLIST) $(GATE_ROOT)/dv/gate/tb_gate_reset.sv \
	  > $(GATE_WORK)/reset_build.log 2>&1 || { tail -20 $(GATE_WORK)/reset_build.log; exit 1; }
	ulimit -v $(GATE_MEMORY_KB); vvp -n $(GATE_WORK)/reset.vvp | tee $(GATE_WORK)/reset.log
	@grep -q '^GATE RESET PASS' $(GATE_WORK)/reset.log

# One-track test on the netlist in Verilator, with the project's clock gate and
# macro models. The view is split into one file a module with short names.
# The large and the repeated modules are each verilated once, on their own,
# into a protected library (BLOCKS in dv/gate/test_gate.py), because Verilator
# needs more than 10 GB for the whole view in one verilation, and its own
# --hierarchical mode parses the whole view before it splits it.
GATE_SIM_LIBRARY := $(GATE_WORK)/sbr_top_sim

$(GATE_SIM_LIBRARY)/sbr_top.v: $(GATE_SIM_NETLIST) $(GATE_ROOT)/dv/gate/gate_library.py \
  $(GATE_ROOT)/dv/gate/gate_unit.py
	$(PYTHON) $(GATE_ROOT)/dv/gate/gate_library.py $(GATE_SIM_NETLIST) $(GATE_SIM_LIBRARY)

gate-test: $(GATE_SIM_LIBRARY)/sbr_top.v
	ulimit -v $(GATE_MEMORY_KB); SBR_TB_SMALL=1 SBR_GATE_LIBRARY=$(GATE_SIM_LIBRARY) \
	  $(PYTHON) -m pytest -q -p no:cacheprovider -s \
	  $(GATE_ROOT)/dv/gate/test_gate.py::test_gate_onetrack_bitexact

# The same test on the RTL top with some units from the netlist, which
# Verilator builds in far less memory than the whole netlist. The port units
# drive every control output but the LLR stream's.
GATE_ENGINE_NETLIST := $(GATE_WORK)/sbr_sova_engine_gate.v
GATE_PORTS_NETLIST  := $(GATE_WORK)/sbr_ports_gate.v

$(GATE_ENGINE_NETLIST): $(GATE_SIM_NETLIST) $(GATE_ROOT)/dv/gate/gate_unit.py
	$(PYTHON) $(GATE_ROOT)/dv/gate/gate_unit.py $(GATE_SIM_NETLIST) $@ sbr_sova_engine

$(GATE_PORTS_NETLIST): $(GATE_SIM_NETLIST) $(GATE_ROOT)/dv/gate/gate_unit.py
	$(PYTHON) $(GATE_ROOT)/dv/gate/gate_unit.py $(GATE_SIM_NETLIST) $@ sbr_regs sbr_axi sbr_timing

gate-test-engine: $(GATE_ENGINE_NETLIST)
	ulimit -v $(GATE_MEMORY_KB); SBR_TB_SMALL=1 SBR_GATE_ENGINE_NETLIST=$(GATE_ENGINE_NETLIST) \
	  $(PYTHON) -m pytest -q -p no:cacheprovider -s \
	  $(GATE_ROOT)/dv/gate/test_gate.py::test_gate_engine_onetrack_bitexact

gate-test-ports: $(GATE_PORTS_NETLIST)
	ulimit -v $(GATE_MEMORY_KB); SBR_TB_SMALL=1 SBR_GATE_PORTS_NETLIST=$(GATE_PORTS_NETLIST) \
	  $(PYTHON) -m pytest -q -p no:cacheprovider -s \
	  $(GATE_ROOT)/dv/gate/test_gate.py::test_gate_ports_onetrack_bitexact
