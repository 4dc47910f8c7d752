# SETTINGS
SYNTH_DIR ?= $(BUILD)/syn
SYNTH_SDC ?= syn/wwk_router.sdc
SYNTH_THREADS ?= 8
SYNTH_BUILDS := default notmr
PYTHON ?= python3

# ASAP7 slow corner, RVT. The macros come last because the first file sets the time unit.
ASAP7_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR := $(ASAP7_PLATFORM)/lib/NLDM
SYNTH_LIBS := \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
	$(SYNTH_LIB_DIR)/fakeram7_256x32.lib \
	$(SYNTH_LIB_DIR)/fakeram7_2048x39.lib

# The platform bars these cells in layout, so synthesis leaves them out too.
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Units kept as modules in the second run of each build, for a cell count per unit
SYNTH_UNITS := wwk_input_port wwk_route_table wwk_allocator wwk_crossbar wwk_output_port \
	wwk_config_port wwk_timecode wwk_fault_manager
SYNTH_DN_UNITS := wwk_dn_tx wwk_dn_link_out wwk_dn_rx wwk_dn_filter wwk_dn_merge wwk_dn_regs
SYNTH_DN_SDC ?= syn/wwk_dual_net.sdc
SYNTH_DN_BUILDS := dn dn_notmr
SYNTH_EDAC_UNITS := wwk_edac_issue wwk_edac_decode wwk_edac_scrub wwk_edac_rsp wwk_edac_regs
SYNTH_EDAC_SDC ?= syn/wwk_edac.sdc
SYNTH_EDAC_BUILDS := edac edac_notmr

# Top, file list, constraints and kept units of a build
synth_block = $(if $(filter dn%,$(1)),DN_,$(if $(filter edac%,$(1)),EDAC_))
synth_top = $(call build_top,$(1))
synth_list = $(if $(filter dn%,$(1)),$(DUAL_NET_F),$(if $(filter edac%,$(1)),$(EDAC_F),$(RTL_F)))
synth_sdc = $(SYNTH_$(call synth_block,$(1))SDC)
synth_units = $(SYNTH_$(call synth_block,$(1))UNITS)

SYNTH_INPUTS = $(call synth_list,$*) $(call build_files,$*) $(call synth_sdc,$*) $(SYNTH_LIBS) \
	tools/synth.tcl tools/synth.mk

# Synthesis run: $(1) output folder, $(2) build, $(3) modules kept
# A constraint that fails or matches nothing is only a warning (SDC-002), so it fails the run here.
synth_run = $(SYNTH) tools/synth.tcl out=$(1) top=$(call synth_top,$(2)) list=$(call synth_list,$(2)) \
	sdc=$(call synth_sdc,$(2)) 'libs=$(SYNTH_LIBS)' 'dont_use=$(SYNTH_DONT_USE)' \
	'defines=$(DEFINES_$(2))' 'units=$(3)' threads=$(SYNTH_THREADS) > $(1)synth.log 2>&1 \
	|| { tail -n 40 $(1)synth.log; exit 1; }; \
	if grep '\[SDC-' $(1)synth.log; then rm -f $(1)netlist.v; exit 1; fi

.PHONY: synth synth-router synth-dn synth-edac

# SYNTHESIS
synth_netlists = $(foreach build,$(1),\
	$(SYNTH_DIR)/$(build)/flat/netlist.v $(SYNTH_DIR)/$(build)/units/netlist.v)

SYNTH_NETLISTS := $(call synth_netlists,$(SYNTH_BUILDS))
SYNTH_DN_NETLISTS := $(call synth_netlists,$(SYNTH_DN_BUILDS))
SYNTH_EDAC_NETLISTS := $(call synth_netlists,$(SYNTH_EDAC_BUILDS))

synth: synth-router synth-dn synth-edac

synth-router: $(SYNTH_NETLISTS)
	$(PYTHON) syn/report.py --dir $(SYNTH_DIR) --tmr default --plain notmr \
	  --known syn/known_misses.txt --out $(SYNTH_DIR)/report.txt

# The dual-network interface holds one RAM macro per network.
synth-dn: $(SYNTH_DN_NETLISTS)
	$(PYTHON) syn/report.py --dir $(SYNTH_DIR) --tmr dn --plain dn_notmr --top $(DUAL_NET_TOP) \
	  --macro-count 2 --known syn/known_misses_dn.txt --out $(SYNTH_DIR)/report_dn.txt

# The EDAC controller holds one RAM macro per bank, and the default configuration has two banks.
synth-edac: $(SYNTH_EDAC_NETLISTS)
	$(PYTHON) syn/report.py --dir $(SYNTH_DIR) --tmr edac --plain edac_notmr --top $(EDAC_RTL_TOP) \
	  --macro-count 2 --known syn/known_misses_edac.txt --out $(SYNTH_DIR)/report_edac.txt

$(SYNTH_DIR)/%/flat/netlist.v: $$(SYNTH_INPUTS)
	@rm -rf $(dir $@) && mkdir -p $(dir $@)
	$(call synth_run,$(dir $@),$*,)

$(SYNTH_DIR)/%/units/netlist.v: $$(SYNTH_INPUTS)
	@rm -rf $(dir $@) && mkdir -p $(dir $@)
	$(call synth_run,$(dir $@),$*,$(call synth_units,$*))
