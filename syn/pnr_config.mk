# OpenROAD flow configuration for the layout of one unit
include $(UNIT_SYN_DIR)/unit_config.mk

export SDC_FILE = $(UNIT_SYN_DIR)/pnr.sdc

export SYNTH_HIERARCHICAL = 0
export CORE_UTILIZATION   = 45
export PLACE_DENSITY      = 0.60

export PRE_FLOORPLAN_TCL  = $(UNIT_SYN_DIR)/pnr_floorplan_pre.tcl
export POST_FLOORPLAN_TCL = $(UNIT_SYN_DIR)/pnr_floorplan_post.tcl
