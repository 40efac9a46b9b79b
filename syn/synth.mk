# Full-size synthesis: every distinct unit once, then the top with its units as boxes

SYNTH_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
SYNTH_ROOT    := $(abspath $(SYNTH_SYN_DIR)/..)

SYNTH_WORK   ?= $(SYNTH_ROOT)/build/synth
SYNTH_MODELS := $(SYNTH_WORK)/models
SYNTH_CORES  ?= 2

synth_sources = $(addprefix $(SYNTH_ROOT)/,$(shell sed -e 's://.*::' -e '/^\s*$$/d' \
  -e '/^[-+]/d' $(SYNTH_ROOT)/rtl/sbr_top.f))

# Units in run order. The top's netlist needs no models, so it is made first
# and timed again once every unit has its models. A unit with boxes of its own
# comes after them.
SYNTH_UNITS ?= sbr_top sbr_regs sbr_axi sbr_frontend_lane sbr_frontend sbr_timing sbr_sync \
  sbr_defect sbr_sample_buffer sbr_scheduler sbr_llr sbr_bmu_lane sbr_sova_engine \
  sbr_equalizer

# The front end's three lanes are one box, mapped once. The BMU is only wiring
# around its ten lanes, so the top boxes the lanes and flattens the BMU,
# because a timing model of the BMU took longer to write than the lane took to
# synthesize.
SYNTH_BOXES_sbr_frontend := sbr_frontend_lane
SYNTH_BOXES_sbr_top := sbr_regs sbr_axi sbr_frontend sbr_timing sbr_sync sbr_equalizer \
  sbr_defect sbr_sample_buffer sbr_scheduler sbr_llr sbr_sova_engine sbr_bmu_lane

# The engine is mapped flat, as make synth-unit maps it. Its reliability update
# is over the keep threshold, and mapped on its own, apart from the context
# select in front of it, it left the engine 683 ps worse than the flat netlist
# (-335.8 ps against +347.2).
SYNTH_FLAT := sbr_sova_engine

synth_flow = $(MAKE) -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(SYNTH_SYN_DIR)/synth_config.mk \
  WORK_HOME=$(SYNTH_WORK)/$(1) \
  UNIT=$(1) \
  UNIT_SYN_DIR=$(SYNTH_SYN_DIR) \
  UNIT_FILES="$(synth_sources)" \
  UNIT_DEFINES= \
  SDC_FILE=$(SYNTH_SYN_DIR)/synth_unit.sdc \
  SYNTH_BOXES="$(SYNTH_BOXES_$(1))" \
  SYNTH_FLATTEN=$(filter $(1),$(SYNTH_FLAT)) \
  SYNTH_MODELS=$(SYNTH_MODELS) \
  SYNTH_TOP=sbr_top \
  NUM_CORES=$(SYNTH_CORES) \
  TMPDIR=/tmp

.PHONY: synth synth-report
synth:
	@test -n "$(FLOW_HOME)" || { echo "set FLOW_HOME to the OpenROAD flow directory"; exit 1; }
	@failed=""; start=$$(date +%s); \
	for unit in $(SYNTH_UNITS); do \
	  $(MAKE) --no-print-directory -f $(SYNTH_SYN_DIR)/synth.mk synth-$$unit || failed="$$failed $$unit"; \
	done; \
	$(MAKE) --no-print-directory -f $(SYNTH_SYN_DIR)/synth.mk synth-timing-sbr_top || failed="$$failed sbr_top"; \
	echo "make synth wall time $$(( $$(date +%s) - start )) s"; \
	$(MAKE) --no-print-directory -f $(SYNTH_SYN_DIR)/synth.mk synth-report || failed="$$failed report"; \
	test -z "$$failed" || { echo "synthesis failed:$$failed"; exit 1; }

# One unit: netlist, then timing and its model at both corners
synth-sbr_%:
	@test -n "$(FLOW_HOME)" || { echo "set FLOW_HOME to the OpenROAD flow directory"; exit 1; }
	@mkdir -p $(SYNTH_WORK)/sbr_$* $(SYNTH_MODELS)
	@rm -f $(SYNTH_MODELS)/sbr_$*.summary
	@echo "synthesizing sbr_$*"
	@start=$$(date +%s); \
	$(call synth_flow,sbr_$*) do-yosys-canonicalize do-yosys > $(SYNTH_WORK)/sbr_$*/yosys.log 2>&1 \
	  || { tail -20 $(SYNTH_WORK)/sbr_$*/yosys.log; exit 1; }; \
	$(MAKE) --no-print-directory -f $(SYNTH_SYN_DIR)/synth.mk synth-timing-sbr_$* || exit 1; \
	echo "seconds $$(( $$(date +%s) - start ))" >> $(SYNTH_MODELS)/sbr_$*.summary

# Timing of a unit already synthesized. The script rewrites the summary, so
# the synthesis time of an earlier run is carried over into the new one.
synth-timing-sbr_%:
	@mkdir -p $(SYNTH_MODELS)
	@seconds="$$(grep -s '^seconds ' $(SYNTH_MODELS)/sbr_$*.summary)"; \
	$(call synth_flow,sbr_$*) run OPENROAD_EXE=$$(command -v sta) \
	  RUN_SCRIPT=$(SYNTH_SYN_DIR)/synth_timing.tcl RUN_LOG_NAME_STEM=synth_timing \
	  > $(SYNTH_WORK)/sbr_$*/timing.log 2>&1; \
	grep -q '^SYNTH_DONE ' $(SYNTH_WORK)/sbr_$*/timing.log \
	  || { grep -E '^Error' $(SYNTH_WORK)/sbr_$*/timing.log; exit 1; }; \
	test -z "$$seconds" || echo "$$seconds" >> $(SYNTH_MODELS)/sbr_$*.summary
	@grep -E '^corner ' $(SYNTH_WORK)/sbr_$*/timing.log

# A unit whose netlist was made elsewhere, for example by make synth-unit, is
# only timed and modelled here. Its summary names the netlist instead of a run time.
synth-import-sbr_%:
	@test -f "$(SYNTH_NETLIST)" || { echo "set SYNTH_NETLIST to the netlist of sbr_$*"; exit 1; }
	@mkdir -p $(SYNTH_WORK)/sbr_$*/results/asap7/sbr_$*/base $(SYNTH_MODELS)
	@rm -f $(SYNTH_MODELS)/sbr_$*.summary
	@cp $(SYNTH_NETLIST) $(SYNTH_WORK)/sbr_$*/results/asap7/sbr_$*/base/1_2_yosys.v
	@$(MAKE) --no-print-directory -f $(SYNTH_SYN_DIR)/synth.mk synth-timing-sbr_$*
	@echo "imported $(abspath $(SYNTH_NETLIST))" >> $(SYNTH_MODELS)/sbr_$*.summary

synth-report:
	@tclsh $(SYNTH_SYN_DIR)/synth_report.tcl $(SYNTH_MODELS) $(SYNTH_UNITS)
