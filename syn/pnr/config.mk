export DESIGN_NAME = wwk_router
export DESIGN_NICKNAME = wwk_router
export PLATFORM = asap7

export SDC_FILE = $(abspath $(dir $(DESIGN_CONFIG))../wwk_router.sdc)

# ROUTING TABLE MACRO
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
