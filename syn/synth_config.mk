# OpenROAD flow configuration for one unit of the full-size synthesis
include $(UNIT_SYN_DIR)/unit_config.mk

# Submodules over the size threshold keep their hierarchy, so ABC maps one
# submodule at a time and the memory of a run stays small. A unit with boxes
# is flattened instead, because the keep pass needs a size for every box and
# a box has none. Such a unit is only glue around its boxes. A unit named in
# SYNTH_FLAT is flattened too.
export SYNTH_HIERARCHICAL = $(if $(strip $(SYNTH_BOXES) $(SYNTH_FLATTEN)),0,1)
export SYNTH_BLACKBOXES   = $(SYNTH_BOXES)
