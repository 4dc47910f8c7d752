# BLOCK
# The calling make names the block's top and constraints.
ifeq ($(and $(PNR_TOP),$(PNR_SDC)),)
$(error PNR_TOP and PNR_SDC must name the block's top and constraints)
endif

export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_TOP)
export PLATFORM = asap7

export SDC_FILE = $(PNR_SDC)

# RAM MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
export MACRO_PLACE_HALO = 2 2

# The macro has no GDS in the platform, so its cell stays empty in the merged layout.
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60

# REPAIR
export TNS_END_PERCENT = 100

# REPORTS
export POST_FINAL_REPORT_TCL = $(abspath $(dir $(DESIGN_CONFIG))final_reports.tcl)
