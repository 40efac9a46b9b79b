# OpenROAD flow configuration for one unit synthesized and timed alone
export PLATFORM      = asap7
export DESIGN_NAME   = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export VERILOG_FILES = $(UNIT_FILES)
export SDC_FILE      = $(UNIT_SYN_DIR)/unit.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export VERILOG_DEFINES    = $(UNIT_DEFINES)

# RAM macros of the platform, so a unit with a RAM wrapper keeps its macros
UNIT_MACROS ?= fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_128x64 fakeram7_256x32 \
  fakeram7_256x34 fakeram7_2048x39 fakeram7_64x256 fakeram7_256x256 fakeregfile_32x46 \
  fakeregfile_64x64 fakeregfile_128x64

export ADDITIONAL_LEFS ?= $(foreach macro,$(UNIT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS ?= $(foreach macro,$(UNIT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Adders go through the generic techmap, not the platform map
export ADDER_MAP_FILE :=

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
export CORE_UTILIZATION = 50
export PLACE_DENSITY    = 0.60
