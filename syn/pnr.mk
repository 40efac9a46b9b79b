# Layout of single units on ASAP7: make pnr, or make pnr-unit UNIT=<module>

PNR_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PNR_ROOT    := $(abspath $(PNR_SYN_DIR)/..)
PNR_WORK    ?= $(PNR_ROOT)/build/pnr
PNR_CORES   ?= 4
PNR_TARGET  ?= finish

# Units in order of importance. Units under about 40,000 cells are laid out
# whole. The SOVA engine, scheduler, LLR unit and equalizer track are over that
# even at the reduced size and are laid out with the layout set of SBR_LAYOUT
# on top of it, the LLR unit with one lane. The sample buffer is laid out at
# the reduced size. The sync unit is 85,000 cells whole, so each of its
# modules is laid out alone, the sector start FIFO (sbr_fifo) at the sync
# unit's width and depth.
PNR_UNITS ?= sbr_sova_engine sbr_bmu_lane sbr_defect sbr_timing sbr_frontend_lane sbr_regs sbr_axi \
  sbr_sample_buffer sbr_sync_soft sbr_sync_seq sbr_sync_writer sbr_sync_detect sbr_fifo \
  sbr_scheduler sbr_llr sbr_equalizer_track

PNR_DEFINES_sbr_sova_engine     := -D SBR_SMALL -D SBR_LAYOUT
PNR_DEFINES_sbr_scheduler       := -D SBR_SMALL -D SBR_LAYOUT
PNR_DEFINES_sbr_equalizer_track := -D SBR_SMALL -D SBR_LAYOUT
PNR_DEFINES_sbr_llr             := -D SBR_SMALL -D SBR_LAYOUT -D SBR_LAYOUT_LLR
PNR_DEFINES_sbr_sample_buffer   := -D SBR_SMALL

# Top-level parameters of a unit laid out at another instance's size
PNR_PARAMS_sbr_fifo := WIDTH 365 DEPTH 8

# The defect and timing units have about 3,700 and 3,900 port bits for 12,000
# and 18,000 cells, and at the default utilization their die edges are too
# short for the pins.
PNR_UTILIZATION_sbr_defect := 20
PNR_UTILIZATION_sbr_timing := 25

# The register unit has about 4,050 port bits. With the earlier port clock
# latencies its hold repair added 4,822 buffers at 45 %, and detailed
# placement failed after it at 45 % and at 30 %. With the ports on a
# reference pin the repair at 30 % adds 528 buffers and detailed placement
# passes, and the unit signs off (doc/results.rst).
PNR_UTILIZATION_sbr_regs := 30

# The scheduler's hold repair put 15.9 % more area near the decision store's
# inputs, and at 45 % detailed placement could not place 9 of the buffers.
# With the ports on a reference pin it signs off at 35 % (doc/results.rst).
PNR_UTILIZATION_sbr_scheduler := 35

# The AXI manager's hold repair after CTS added 5,218 buffers at 45 %, and
# detailed placement could not place 9 of them. On the final RTL the
# placement after global routing's repair failed at 35 % and the power grid
# at 33 %, and it signs off at 34 % (doc/results.rst).
PNR_UTILIZATION_sbr_axi := 34

# The sequencer has 8,210 port bits for a small core, which need a die edge
# of about 790 um at the pin pitch (8 % gave 785 um).
PNR_UTILIZATION_sbr_sync_seq := 7

PNR_FILELIST_sbr_bmu_lane        := rtl/sbr_bmu.f
PNR_FILELIST_sbr_frontend_lane   := rtl/sbr_frontend.f
PNR_FILELIST_sbr_sample_buffer   := rtl/sbr_top.f
PNR_FILELIST_sbr_sync_soft       := rtl/sbr_sync.f
PNR_FILELIST_sbr_sync_seq        := rtl/sbr_sync.f
PNR_FILELIST_sbr_sync_writer     := rtl/sbr_sync.f
PNR_FILELIST_sbr_sync_detect     := rtl/sbr_sync.f
PNR_FILELIST_sbr_fifo            := rtl/sbr_sync.f
PNR_FILELIST_sbr_scheduler       := rtl/sbr_top.f
PNR_FILELIST_sbr_equalizer_track := rtl/sbr_equalizer.f
pnr_filelist = $(PNR_ROOT)/$(or $(PNR_FILELIST_$(1)),rtl/$(1).f)

pnr_sources = $(addprefix $(PNR_ROOT)/,$(shell sed -e 's://.*::' -e '/^\s*$$/d' \
  -e '/^[-+]/d' $(call pnr_filelist,$(1))))

pnr_flow = $(MAKE) -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(PNR_SYN_DIR)/pnr_config.mk \
  WORK_HOME=$(PNR_WORK)/$(1) \
  UNIT=$(1) \
  UNIT_SYN_DIR=$(PNR_SYN_DIR) \
  UNIT_FILES="$(call pnr_sources,$(1))" \
  UNIT_DEFINES="$(PNR_DEFINES_$(1))" \
  NUM_CORES=$(PNR_CORES) \
  $(if $(PNR_UTILIZATION_$(1)),CORE_UTILIZATION=$(PNR_UTILIZATION_$(1))) \
  $(if $(PNR_PARAMS_$(1)),VERILOG_TOP_PARAMS="$(PNR_PARAMS_$(1))")

.PHONY: pnr pnr-unit pnr-report
pnr:
	@test -n "$(FLOW_HOME)" || { echo "set FLOW_HOME to the OpenROAD flow directory"; exit 1; }
	@for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory -f $(PNR_SYN_DIR)/pnr.mk pnr-unit UNIT=$$unit || true; \
	done
	@$(MAKE) --no-print-directory -f $(PNR_SYN_DIR)/pnr.mk pnr-report

pnr-unit:
	@test -n "$(UNIT)" || { echo "set UNIT"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "set FLOW_HOME to the OpenROAD flow directory"; exit 1; }
	@mkdir -p $(PNR_WORK)/$(UNIT)
	@rm -f $(PNR_WORK)/$(UNIT)/signoff.log
	@echo "laying out $(UNIT)"
	@$(call pnr_flow,$(UNIT)) $(PNR_TARGET) > $(PNR_WORK)/$(UNIT)/flow.log 2>&1 \
	  || { tail -20 $(PNR_WORK)/$(UNIT)/flow.log; exit 1; }
	@$(call pnr_flow,$(UNIT)) run RUN_SCRIPT=$(PNR_SYN_DIR)/pnr_signoff.tcl RUN_LOG_NAME_STEM=signoff \
	  > $(PNR_WORK)/$(UNIT)/signoff.log 2>&1 \
	  || { tail -20 $(PNR_WORK)/$(UNIT)/signoff.log; exit 1; }
	@python3 $(PNR_SYN_DIR)/pnr_report.py $(PNR_WORK) $(UNIT)

pnr-report:
	@python3 $(PNR_SYN_DIR)/pnr_report.py $(PNR_WORK) $(PNR_UNITS)
