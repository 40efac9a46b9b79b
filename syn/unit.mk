# Synthesis and timing of one unit alone:
# make synth-unit UNIT=<module> FILELIST=<file> [SMALL=1 [LAYOUT=1]] [HIER=1] [DEFINES=...]
# HIER=1 keeps every module, so that the report counts cells module by module.

UNIT_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
UNIT_ROOT    := $(abspath $(UNIT_SYN_DIR)/..)
SMALL        ?= 0
LAYOUT       ?= 0
HIER         ?= 0
DEFINES      ?=
UNIT_WORK    ?= $(UNIT_ROOT)/build/syn/$(UNIT)$(if $(filter 1,$(SMALL)),_small)$(if \
  $(filter 1,$(LAYOUT)),_layout)$(if $(filter 1,$(HIER)),_hier)

unit_sources = $(addprefix $(UNIT_ROOT)/,$(shell sed -e 's://.*::' -e '/^\s*$$/d' \
  -e '/^[-+]/d' $(FILELIST)))

unit_flow = $(MAKE) -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(UNIT_SYN_DIR)/unit_config.mk \
  WORK_HOME=$(abspath $(UNIT_WORK)) \
  UNIT=$(UNIT) \
  UNIT_SYN_DIR=$(UNIT_SYN_DIR) \
  UNIT_FILES="$(unit_sources)" \
  UNIT_DEFINES="$(if $(filter 1,$(SMALL)),-D SBR_SMALL)$(if $(filter 1,$(LAYOUT)), -D SBR_LAYOUT) $(DEFINES)" \
  $(if $(filter 1,$(HIER)),SYNTH_HIERARCHICAL=1)

.PHONY: synth-unit
synth-unit:
	@test -n "$(UNIT)" -a -n "$(FILELIST)" || { echo "set UNIT and FILELIST"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "set FLOW_HOME to the OpenROAD flow directory"; exit 1; }
	mkdir -p $(UNIT_WORK)
	$(unit_flow) synth
	$(unit_flow) run RUN_SCRIPT=$(UNIT_SYN_DIR)/unit_timing.tcl RUN_LOG_NAME_STEM=unit_timing \
	  > $(UNIT_WORK)/unit_timing.log 2>&1
	@grep -E '^corner ' $(UNIT_WORK)/unit_timing.log
	@grep -E '^UNIT_SLOW_WNS ' $(UNIT_WORK)/unit_timing.log | sed 's/^UNIT_SLOW_WNS/worst setup slack, slow corner:/'
