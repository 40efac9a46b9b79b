# OpenROAD flow configuration for one unit of the full-size synthesis
include $(UNIT_SYN_DIR)/unit_config.mk

export ADDITIONAL_LEFS = $(foreach macro,$(SYNTH_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SYNTH_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# Submodules over the size threshold keep their hierarchy, so ABC maps one
# submodule at a time and the memory of a run stays small
export SYNTH_HIERARCHICAL = 1
export SYNTH_BLACKBOXES   = $(SYNTH_BOXES)
