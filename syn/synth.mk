# Full-size synthesis: every distinct unit once, side by side, then the top timed through their models

SYNTH_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
SYNTH_ROOT    := $(abspath $(SYNTH_SYN_DIR)/..)

SYNTH_WORK   ?= $(SYNTH_ROOT)/build/synth
SYNTH_MODELS := $(SYNTH_WORK)/models
SYNTH_CORES  ?= 2
SYNTH_JOBS   ?= 4
SYNTH_PYTHON ?= python3

synth_sources = $(addprefix $(SYNTH_ROOT)/,$(shell sed -e 's://.*::' -e '/^\s*$$/d' \
  -e '/^[-+]/d' $(SYNTH_ROOT)/rtl/sbr_top.f))

# Longest first, so that make -j starts the engine and the equalizer at once
# and the short units share the remaining jobs.
SYNTH_UNITS ?= sbr_sova_engine sbr_equalizer sbr_llr sbr_sample_buffer sbr_scheduler \
  sbr_bmu_lane sbr_sync sbr_axi sbr_regs sbr_frontend_lane sbr_timing sbr_defect \
  sbr_frontend sbr_top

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

# Everything that decides a unit's netlist besides its RTL goes into its digest
synth_settings = boxes=$(strip $(SYNTH_BOXES_$(1))) flat=$(filter $(1),$(SYNTH_FLAT))
synth_digest = $(SYNTH_PYTHON) $(SYNTH_SYN_DIR)/synth_digest.py $(1) --root $(2) \
  --settings "$(call synth_settings,$(1))"

synth_netlist_in = $(1)/$(2)/results/asap7/$(2)/base/1_2_yosys.v
synth_netlist = $(call synth_netlist_in,$(SYNTH_WORK),$(1))
synth_stamp   = $(SYNTH_WORK)/$(1)/netlist.digest
synth_summary = $(SYNTH_MODELS)/$(1).summary

# A unit's timing is redone when its netlist, a box's netlist or the timing
# set-up changes. The key is the list of those digests.
synth_timing_files = $(SYNTH_SYN_DIR)/synth_timing.tcl $(SYNTH_SYN_DIR)/synth_unit.sdc \
  $(SYNTH_SYN_DIR)/unit.sdc
synth_timing_key = $$(cat $(synth_timing_files) | sha256sum | cut -c1-16) \
  $$(cut -d' ' -f1 $(call synth_stamp,$(1))) \
  $(foreach box,$(SYNTH_BOXES_$(1)),$(box)=$$(sed -n 's/^rtl_digest //p' $(call synth_summary,$(box)) 2>/dev/null))

synth_record_boxes = for box in $(SYNTH_BOXES_sbr_$*); do \
	  echo "box_digest $$box $$(sed -n 's/^rtl_digest //p' $(SYNTH_MODELS)/$$box.summary 2>/dev/null)" >> $$summary; \
	done;

# A netlist of the same digest from the run in SYNTH_FROM, with its summary
# and models where that run timed it
synth_take = mkdir -p $(dir $(call synth_netlist,$(1))) $(SYNTH_MODELS); \
	cp $(call synth_netlist_in,$(SYNTH_FROM),$(1)) $(call synth_netlist,$(1)); \
	cp $(SYNTH_FROM)/$(1)/netlist.digest $(call synth_stamp,$(1)); \
	rm -f $(call synth_summary,$(1)); \
	if grep -qxF "rtl_digest $$digest" $(SYNTH_FROM)/models/$(1).summary 2>/dev/null; then \
	  cp $(SYNTH_FROM)/models/$(1).summary $(call synth_summary,$(1)); \
	  echo "taken_from $(abspath $(SYNTH_FROM))" >> $(call synth_summary,$(1)); \
	  for corner in WC BC; do \
	    test ! -f $(SYNTH_FROM)/models/$(1)_$$corner.lib || cp $(SYNTH_FROM)/models/$(1)_$$corner.lib $(SYNTH_MODELS)/; \
	  done; \
	  test ! -f $(SYNTH_FROM)/$(1)/timing.log || cp $(SYNTH_FROM)/$(1)/timing.log $(SYNTH_WORK)/$(1)/; \
	fi;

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

synth_need_flow = test -n "$(FLOW_HOME)" || { echo "set FLOW_HOME to the OpenROAD flow directory"; exit 1; }

.PHONY: synth synth-all synth-report
synth:
	@$(synth_need_flow)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -f $(SYNTH_SYN_DIR)/synth.mk -k -j$(SYNTH_JOBS) synth-all; \
	status=$$?; \
	echo "make synth wall time $$(( $$(date +%s) - start )) s"; \
	$(MAKE) --no-print-directory -f $(SYNTH_SYN_DIR)/synth.mk synth-report || status=1; \
	exit $$status

synth-all: $(addprefix synth-sbr_,$(patsubst sbr_%,%,$(SYNTH_UNITS)))

# A unit's timing follows its netlist in the same job, so that models come in
# early. A unit with boxes waits for their models.
$(foreach unit,$(SYNTH_UNITS),$(if $(SYNTH_BOXES_$(unit)),$(eval \
  synth-$(unit): $(addprefix synth-,$(SYNTH_BOXES_$(unit))))))

# One unit: its netlist unless that is of the current RTL, then its timing
# unless that is of the current netlists. SYNTH_FORCE=1 redoes both. With
# SYNTH_FROM set to the work folder of another run, a netlist of the current
# RTL is taken from there instead of being made again.
synth-sbr_%:
	@$(MAKE) --no-print-directory -f $(SYNTH_SYN_DIR)/synth.mk synth-netlist-sbr_$*
	@key="$(call synth_timing_key,sbr_$*)"; \
	if [ -z "$(SYNTH_FORCE)" ] && grep -qxF "timing_key $$key" $(call synth_summary,sbr_$*) 2>/dev/null; then \
	  echo "sbr_$* timing is of the current netlists"; \
	else \
	  $(MAKE) --no-print-directory -f $(SYNTH_SYN_DIR)/synth.mk synth-timing-sbr_$* || exit 1; \
	fi

# The flow's two synthesis goals have no order between them, so under our
# job server they ran side by side and the second read a file the first had
# not written yet. The flow therefore runs with -j1.
synth-netlist-sbr_%:
	@$(synth_need_flow)
	@mkdir -p $(SYNTH_WORK)/sbr_$*
	@digest=$$($(call synth_digest,sbr_$*,$(SYNTH_ROOT))) || exit 1; \
	if [ -z "$(SYNTH_FORCE)" ] && [ -f $(call synth_netlist,sbr_$*) ] \
	    && [ "$$(cut -d' ' -f1 $(call synth_stamp,sbr_$*) 2>/dev/null)" = "$$digest" ]; then \
	  echo "sbr_$* netlist is of the current RTL ($$digest)"; exit 0; \
	fi; \
	if [ -z "$(SYNTH_FORCE)" ] && [ -n "$(SYNTH_FROM)" ] && [ -f $(call synth_netlist_in,$(SYNTH_FROM),sbr_$*) ] \
	    && [ "$$(cut -d' ' -f1 $(SYNTH_FROM)/sbr_$*/netlist.digest 2>/dev/null)" = "$$digest" ]; then \
	  $(call synth_take,sbr_$*) \
	  echo "sbr_$* taken from $(SYNTH_FROM) ($$digest)"; exit 0; \
	fi; \
	rm -f $(call synth_stamp,sbr_$*); \
	echo "synthesizing sbr_$* ($$digest)"; \
	start=$$(date +%s); \
	$(call synth_flow,sbr_$*) -j1 do-yosys-canonicalize do-yosys > $(SYNTH_WORK)/sbr_$*/yosys.log 2>&1 \
	  || { tail -20 $(SYNTH_WORK)/sbr_$*/yosys.log; exit 1; }; \
	after=$$($(call synth_digest,sbr_$*,$(SYNTH_ROOT))) || exit 1; \
	test "$$after" = "$$digest" || { echo "sbr_$* RTL changed during its synthesis"; exit 1; }; \
	echo "$$digest $$(( $$(date +%s) - start ))" > $(call synth_stamp,sbr_$*)

# Timing of a unit already synthesized, against the models there are so far.
# The summary gets the unit's digest and its boxes', and the synthesis time
# plus this timing's.
synth-timing-sbr_%:
	@$(synth_need_flow)
	@test -f $(call synth_stamp,sbr_$*) || { echo "sbr_$* has no netlist of a known RTL"; exit 1; }
	@mkdir -p $(SYNTH_MODELS)
	@key="$(call synth_timing_key,sbr_$*)"; \
	start=$$(date +%s); \
	$(call synth_flow,sbr_$*) run OPENROAD_EXE=$$(command -v sta) \
	  RUN_SCRIPT=$(SYNTH_SYN_DIR)/synth_timing.tcl RUN_LOG_NAME_STEM=synth_timing \
	  > $(SYNTH_WORK)/sbr_$*/timing.log 2>&1; \
	grep -q '^SYNTH_DONE ' $(SYNTH_WORK)/sbr_$*/timing.log \
	  || { grep -E '^Error' $(SYNTH_WORK)/sbr_$*/timing.log; exit 1; }; \
	read digest seconds < $(call synth_stamp,sbr_$*); \
	summary=$(call synth_summary,sbr_$*); \
	echo "rtl_digest $$digest" >> $$summary; \
	$(synth_record_boxes) \
	echo "timing_key $$key" >> $$summary; \
	case "$$seconds" in \
	  imported) echo "imported $$(cat $(SYNTH_WORK)/sbr_$*/netlist.source)" >> $$summary ;; \
	  *) echo "seconds $$(( seconds + $$(date +%s) - start ))" >> $$summary ;; \
	esac
	@grep -E '^corner ' $(SYNTH_WORK)/sbr_$*/timing.log

# A netlist made elsewhere, for example by make synth-unit, is only timed and
# modelled here. SYNTH_SOURCE_ROOT names the checkout it was synthesized from,
# whose RTL gives its digest, so the report can tell whether it is current.
synth-import-sbr_%:
	@test -f "$(SYNTH_NETLIST)" || { echo "set SYNTH_NETLIST to the netlist of sbr_$*"; exit 1; }
	@test -d "$(SYNTH_SOURCE_ROOT)" || { echo "set SYNTH_SOURCE_ROOT to the checkout sbr_$* was synthesized from"; exit 1; }
	@mkdir -p $(dir $(call synth_netlist,sbr_$*))
	@cp $(SYNTH_NETLIST) $(call synth_netlist,sbr_$*)
	@echo "$(abspath $(SYNTH_NETLIST))" > $(SYNTH_WORK)/sbr_$*/netlist.source
	@digest=$$($(call synth_digest,sbr_$*,$(SYNTH_SOURCE_ROOT))) || exit 1; \
	echo "$$digest imported" > $(call synth_stamp,sbr_$*)
	@$(MAKE) --no-print-directory -f $(SYNTH_SYN_DIR)/synth.mk synth-timing-sbr_$*

# Results of another make synth run of the same checkout's RTL, for example
# one started before a change to this file. The netlist, summary and models are
# copied as they are, so the timing set-up must be the same.
synth-adopt-sbr_%:
	@test -d "$(SYNTH_FROM)/sbr_$*" || { echo "set SYNTH_FROM to the work folder of the other run"; exit 1; }
	@test -d "$(SYNTH_SOURCE_ROOT)" || { echo "set SYNTH_SOURCE_ROOT to the checkout of the other run"; exit 1; }
	@for file in $(synth_timing_files); do \
	  cmp -s $$file $(SYNTH_SOURCE_ROOT)/syn/$$(basename $$file) \
	    || { echo "$$(basename $$file) differs from the other run's, so its timing cannot be taken"; exit 1; }; \
	done
	@test -z "$$(git -C $(SYNTH_SOURCE_ROOT) status --porcelain -- rtl syn)" \
	  || { echo "the other run's checkout has changes, so its RTL is not known"; exit 1; }
	@grep -q '^seconds ' $(SYNTH_FROM)/models/sbr_$*.summary \
	  || { echo "the other run did not finish sbr_$*"; exit 1; }
	@mkdir -p $(dir $(call synth_netlist,sbr_$*)) $(SYNTH_MODELS)
	@cp $(SYNTH_FROM)/sbr_$*/results/asap7/sbr_$*/base/1_2_yosys.v $(call synth_netlist,sbr_$*)
	@cp $(SYNTH_FROM)/sbr_$*/timing.log $(SYNTH_WORK)/sbr_$*/timing.log
	@cp $(SYNTH_FROM)/models/sbr_$*.summary $(call synth_summary,sbr_$*)
	@for corner in WC BC; do \
	  test ! -f $(SYNTH_FROM)/models/sbr_$*_$$corner.lib || cp $(SYNTH_FROM)/models/sbr_$*_$$corner.lib $(SYNTH_MODELS)/; \
	done
	@digest=$$($(call synth_digest,sbr_$*,$(SYNTH_SOURCE_ROOT))) || exit 1; \
	seconds=$$(sed -n 's/^seconds //p' $(SYNTH_FROM)/models/sbr_$*.summary); \
	echo "$$digest $$seconds" > $(call synth_stamp,sbr_$*); \
	key="$(call synth_timing_key,sbr_$*)"; \
	summary=$(call synth_summary,sbr_$*); \
	$(synth_record_boxes) \
	echo "rtl_digest $$digest" >> $$summary; \
	echo "timing_key $$key" >> $$summary; \
	echo "taken_from $(abspath $(SYNTH_FROM))" >> $$summary
	@echo "sbr_$* taken from $(SYNTH_FROM)"

# The report recomputes every unit's digest, so a unit synthesized or timed
# on other RTL than the checkout's fails it.
synth-report:
	@mkdir -p $(SYNTH_WORK)
	@rm -f $(SYNTH_WORK)/current.digests
	@$(foreach unit,$(SYNTH_UNITS),digest=$$($(call synth_digest,$(unit),$(SYNTH_ROOT))) || exit 1; \
	  echo "$(unit) $$digest" >> $(SYNTH_WORK)/current.digests;)
	@tclsh $(SYNTH_SYN_DIR)/synth_report.tcl $(SYNTH_MODELS) $(SYNTH_WORK)/current.digests
