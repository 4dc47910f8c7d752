# SETTINGS
SYNTH_DIR ?= $(BUILD)/syn
SYNTH_SDC ?= syn/wwk_router.sdc
SYNTH_THREADS ?= 8
SYNTH_BUILDS := default notmr
PYTHON ?= python3

# ASAP7 slow corner, RVT. The macro comes last because the first file sets the time unit.
ASAP7_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR := $(ASAP7_PLATFORM)/lib/NLDM
SYNTH_LIBS := \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
	$(SYNTH_LIB_DIR)/fakeram7_256x32.lib

# The platform bars these cells in layout, so synthesis leaves them out too.
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Units kept as modules in the second run of each build, for a cell count per unit
SYNTH_UNITS := wwk_input_port wwk_route_table wwk_allocator wwk_crossbar wwk_output_port \
	wwk_config_port wwk_timecode wwk_fault_manager

SYNTH_INPUTS := $(RTL_F) $(RTL_FILES) $(SYNTH_SDC) $(SYNTH_LIBS) tools/synth.tcl tools/synth.mk

# Synthesis run: $(1) output folder, $(2) defines, $(3) modules kept
# A constraint that fails or matches nothing is only a warning (SDC-002), so it fails the run here.
synth_run = $(SYNTH) tools/synth.tcl out=$(1) top=$(TOP) list=$(RTL_F) sdc=$(SYNTH_SDC) \
	'libs=$(SYNTH_LIBS)' 'dont_use=$(SYNTH_DONT_USE)' 'defines=$(2)' 'units=$(3)' \
	threads=$(SYNTH_THREADS) > $(1)synth.log 2>&1 || { tail -n 40 $(1)synth.log; exit 1; }; \
	if grep '\[SDC-' $(1)synth.log; then rm -f $(1)netlist.v; exit 1; fi

.PHONY: synth

# SYNTHESIS
SYNTH_NETLISTS := $(foreach build,$(SYNTH_BUILDS),\
	$(SYNTH_DIR)/$(build)/flat/netlist.v $(SYNTH_DIR)/$(build)/units/netlist.v)

synth: $(SYNTH_NETLISTS)
	$(PYTHON) syn/report.py --dir $(SYNTH_DIR) --tmr default --plain notmr \
	  --known syn/known_misses.txt --out $(SYNTH_DIR)/report.txt

$(SYNTH_DIR)/%/flat/netlist.v: $(SYNTH_INPUTS)
	@rm -rf $(dir $@) && mkdir -p $(dir $@)
	$(call synth_run,$(dir $@),$(DEFINES_$*),)

$(SYNTH_DIR)/%/units/netlist.v: $(SYNTH_INPUTS)
	@rm -rf $(dir $@) && mkdir -p $(dir $@)
	$(call synth_run,$(dir $@),$(DEFINES_$*),$(SYNTH_UNITS))
