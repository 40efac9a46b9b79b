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

# Hold is repaired to 20 ps of slack rather than to zero, at CTS and after
# global routing. Extraction after detailed routing takes several picoseconds
# of hold from paths into RAM macro pins: the engine's ring write data left
# global routing's repair at +0.04 ps and signed off at -11.3 ps, and the
# register unit's zone RAM input signed off at -15.5 ps. Setup repair keeps
# its zero margin, and floorplan's repair uses no hold margin.
export HOLD_SLACK_MARGIN = 20
