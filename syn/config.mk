# OpenROAD-flow-scripts settings for laying out one unit at a time on ASAP7.
# The full block is laid out unit by unit, and PNR_TOP names the unit.

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = jundiai_$(PNR_TOP)
export SDC_FILE = $(DESIGN_DIR)/constraints.sdc

# Seven other jobs share the machine, so a layout takes four threads at most
export NUM_CORES ?= 4

# Corners and RAM macros
# The flow's single-corner steps (power grid, resizer defaults) run at the slow
# corner. Both corners are timed and repaired.
export CORNER = WC
export CORNERS = WC BC
export JND_MACROS = fakeram7_64x256 fakeram7_128x64 fakeram_256x64 fakeram7_2048x39 \
	fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(JND_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(JND_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
# Every fakeram and fakeregfile has all its pins on M4 along one edge (the
# fakeregfile on every track), so a macro needs a channel of about 10 um on each
# side for the router to reach them
export MACRO_PLACE_HALO = 10 10
export RTLMP_ARGS = -halo_width $(word 1,$(MACRO_PLACE_HALO)) -halo_height $(word 2,$(MACRO_PLACE_HALO)) \
	-target_util $(PLACE_DENSITY) $(PNR_MACRO_PLACER_OPTIONS)

# The fakeram macros have no layout, so their cells stay empty in the GDS
export GDS_ALLOW_EMPTY = fake.*

# Timing hooks
# The reset port is a false path until the design is placed (see
# constraints.sdc), and the hook before clock tree synthesis takes it back.
export PRE_CTS_TCL = $(DESIGN_DIR)/reset_timing.tcl
export POST_CTS_TCL = $(DESIGN_DIR)/hold_repair.tcl
export POST_FINAL_REPORT_TCL = $(DESIGN_DIR)/signoff.tcl

# Units laid out by parts keep the parts' modules from synthesis to the
# final netlist, so that each part can be proved against its own RTL
ifneq ($(strip $(PNR_PARTS)),)
export OPENROAD_HIERARCHICAL = 1
# Such a unit gets one clock tree to the parts' clock ports and another inside
# each part. With the clock pin at a corner of the acquisition engine's 1 mm
# die the tree reached 1,083 ps at WC, and every input then needs as much hold
# padding, which missed setup at WC by 83 ps. The pin goes mid-edge instead.
export PRE_IO_PLACEMENT_TCL = $(DESIGN_DIR)/clock_pin.tcl
endif

# Floorplan
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.55

# Per-unit floorplans
# Units with RAM macros get a larger core, because the halos take several
# times the area of the small macros themselves. The acquisition engine is
# mostly macros (104 of them, about 285,000 um2 of its 326,000). The host has
# 4,238 pins with six inputs and little logic, so its die is sized for the pins.
# At 35 % the acquisition engine missed setup at WC by 56 ps on input ports
# that reach registers deep inside its parts, whose clock trees need long hold
# buffer chains on those inputs. A die 4 % narrower at 38 % shortens both.
ifeq ($(PNR_TOP),jnd_acq)
export CORE_UTILIZATION = 38
endif
ifeq ($(PNR_TOP),jnd_corr_engine)
export CORE_UTILIZATION = 35
endif
ifeq ($(PNR_TOP),jnd_dma)
export CORE_UTILIZATION = 25
export MACRO_PLACEMENT_TCL = $(DESIGN_DIR)/dma_macros.tcl
endif
ifeq ($(PNR_TOP),jnd_code_ram)
export CORE_UTILIZATION = 20
endif
ifeq ($(PNR_TOP),jnd_meas)
export CORE_UTILIZATION = 15
endif
ifeq ($(PNR_TOP),jnd_host)
export CORE_UTILIZATION = 13
# The host's input paths were repaired to exactly 0 ps of hold at the
# extracted fast corner, and one ended at -0.04 ps after routing, so its hold
# repair keeps 5 ps in hand
export HOLD_SLACK_MARGIN = 5
endif
