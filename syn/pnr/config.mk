# BLOCK
# The calling make names the block's top and constraints.
ifeq ($(and $(PNR_TOP),$(PNR_SDC)),)
$(error PNR_TOP and PNR_SDC must name the block's top and constraints)
endif

export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_TOP)
export PLATFORM = asap7

export SDC_FILE = $(PNR_SDC)

# The constraints lift the reset's false path where this is set, so that layout times recovery
# and removal.
export WWK_TIME_RESET = 1

# RAM MACROS
# Every block reads both sizes, and the flow places those that its netlist instantiates.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export MACRO_PLACE_HALO = 2 2

# The macros have no GDS in the platform, so their cells stay empty in the merged layout.
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60

# The 2048x39 macro is 166.6 um tall, more than the side of the EDAC controller's square core at
# 45 % (about 130 um), so that core is made twice as tall as it is wide.
ifeq ($(DESIGN_NAME),wwk_edac)
export CORE_ASPECT_RATIO = 2
endif

# REPAIR
export TNS_END_PERCENT = 100

# REPORTS
export POST_FINAL_REPORT_TCL = $(abspath $(dir $(DESIGN_CONFIG))final_reports.tcl)
