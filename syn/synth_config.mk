# OpenROAD flow configuration for one unit of the full-size synthesis
include $(UNIT_SYN_DIR)/unit_config.mk

# Submodules over the size threshold keep their hierarchy, so ABC maps one
# submodule at a time and the memory of a run stays small
export SYNTH_HIERARCHICAL = 1
export SYNTH_BLACKBOXES   = $(SYNTH_BOXES)
