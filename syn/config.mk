# OpenROAD-flow-scripts settings for laying out one unit at a time on ASAP7.
# The full block is laid out unit by unit, and PNR_TOP names the unit.

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = jundiai_$(PNR_TOP)
export SDC_FILE = $(DESIGN_DIR)/constraints.sdc

# Corners and RAM macros
export CORNERS = WC BC
export JND_MACROS = fakeram7_64x256 fakeram7_128x64 fakeram_256x64 fakeram7_2048x39 \
	fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(JND_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(JND_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2

# The fakeram macros have no layout, so their cells stay empty in the GDS
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.55
