# OpenROAD flow configuration for the layout of one unit
include $(UNIT_SYN_DIR)/unit_config.mk

export SDC_FILE = $(UNIT_SYN_DIR)/pnr.sdc

export SYNTH_HIERARCHICAL = 0
export CORE_UTILIZATION   = 45
export PLACE_DENSITY      = 0.60

export PRE_FLOORPLAN_TCL  = $(UNIT_SYN_DIR)/pnr_floorplan_pre.tcl
export POST_FLOORPLAN_TCL = $(UNIT_SYN_DIR)/pnr_floorplan_post.tcl

# The hold repair of CTS runs in the hook, after the port clock has its latency
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(UNIT_SYN_DIR)/pnr_cts_post.tcl
