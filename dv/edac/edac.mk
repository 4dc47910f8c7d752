# SETTINGS
EDAC_DIR ?= dv/edac
EDAC_BUILD ?= $(or $(BUILD),build)/edac
EDAC_TOP := wwk_edac_tb
EDAC_SEED ?= 1
EDAC_JOBS ?= 2
# the longest modules start first, so that they do not finish the run alone
EDAC_FIRST := test_random test_scrub
EDAC_TESTS ?= $(EDAC_FIRST) $(filter-out $(EDAC_FIRST),$(sort $(basename $(notdir $(wildcard $(EDAC_DIR)/tests/test_*.py)))))
EDAC_FILE_LIST ?= rtl/wwk_edac.f
EDAC_DEFINES ?=
PYTHON ?= python3
VERILATOR ?= verilator

ifndef sim_cocotb
include tools/sim.mk
endif

EDAC_ROOT := $(abspath .)
EDAC_SOURCES := $(EDAC_BUILD)/sources.f
EDAC_RTL := $(filter %.sv %.v,$(shell sed -e 's/\#.*//' $(EDAC_FILE_LIST) 2>/dev/null))
EDAC_PYTHON_BIN = $(shell $(PYTHON) -c 'import sys; print(sys.executable)')
EDAC_LIBPYTHON = $(shell $(PYTHON) -m cocotb_tools.config --libpython)
EDAC_PYGPI = $(shell $(PYTHON) -m cocotb_tools.config --pygpi-entry-point)
EDAC_COCOTB_LIB = $(shell $(PYTHON) -m cocotb_tools.config --lib-dir)
EDAC_COCOTB_SHARE = $(shell $(PYTHON) -m cocotb_tools.config --share)

# cocotb environment of one run: $(1) test module
# The APB host's reset and the protected-register walk are imported from dv/env.
edac_env = PYTHONPATH=$(EDAC_ROOT)/$(EDAC_DIR)/env:$(EDAC_ROOT)/$(EDAC_DIR)/model:$(EDAC_ROOT)/$(EDAC_DIR)/tests:$(EDAC_ROOT)/dv/env \
	COCOTB_TOPLEVEL=$(EDAC_TOP) COCOTB_TEST_MODULES=$(1) COCOTB_RANDOM_SEED=$(EDAC_SEED) \
	COCOTB_RESULTS_FILE=results.xml COCOTB_ANSI_OUTPUT=0 PYTHONDONTWRITEBYTECODE=1 DV_DEFINES='$(EDAC_DEFINES)' \
	PYGPI_PYTHON_BIN=$(EDAC_PYTHON_BIN) GPI_USERS='$(EDAC_LIBPYTHON);$(EDAC_PYGPI)'

# VERILATOR
# The controller's own units and the shared wrappers it instantiates are measured.
EDAC_COVERED := 'wwk_edac*' wwk_apb_slave.sv wwk_tmr_reg.sv wwk_parity_reg.sv wwk_sram_sp.sv 'wwk_reg_*'
EDAC_VLT_DIR := $(EDAC_BUILD)/verilator
EDAC_VLT_CONFIG := $(EDAC_DIR)/tb/wwk_edac_tb.vlt
EDAC_VLT_FLAGS := --cc --exe --vpi --prefix Vtop -o Vtop --top-module $(EDAC_TOP) \
	--timescale 1ns/1ps $(addprefix -D,$(EDAC_DEFINES)) --assert --coverage-line --coverage-user --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style \
	--output-split 4000 --output-split-cfuncs 400 -LDFLAGS "-Wl,-rpath,$(EDAC_COCOTB_LIB) -L$(EDAC_COCOTB_LIB) -lcocotbvpi_verilator"
# The reset test starts every flop from a random value.
EDAC_VLT_OPTS_test_reset ?= +verilator+rand+reset+2

.PHONY: test-edac test-edac-verilator test-edac-notmr test-edac-model edac-runs edac-vlt-runs edac-clean

# FILE LIST
# Entries of the design list are relative to the repository root, and the runs start in
# their own folders, so the list is rewritten with absolute paths.
# The cover points sit in the harness.
EDAC_TB_FILES := $(EDAC_DIR)/tb/wwk_edac_cover.sv $(EDAC_DIR)/tb/wwk_edac_tb.sv
EDAC_TB_FILES += formal/edac/wwk_edac_check.sv formal/edac/wwk_edac_bind.sv

$(EDAC_SOURCES): $(EDAC_FILE_LIST) $(EDAC_RTL) $(EDAC_TB_FILES)
	@mkdir -p $(@D)
	@sed -e 's/#.*//' -e 's|//.*||' $(EDAC_FILE_LIST) | awk 'NF { \
		if ($$1 ~ /^[-+\/]/) print $$0; else print "$(EDAC_ROOT)/" $$1 }' > $@
	@printf '$(EDAC_ROOT)/%s\n' $(EDAC_TB_FILES) >> $@

# SIMULATOR RUNS
edac_runs := $(foreach test,$(EDAC_TESTS),$(EDAC_BUILD)/sim/$(test)/results.xml)

$(EDAC_BUILD)/sim/%/results.xml: | $(EDAC_SOURCES)
	@rm -rf $(@D) && mkdir -p $(@D)
	@echo "simulating $*"
	@start=$$(date +%s); cd $(@D) && $(call edac_env,$*) \
		$(call sim_cocotb,$(EDAC_ROOT)/$(EDAC_SOURCES),$(EDAC_TOP),$(EDAC_SEED),$(EDAC_SIM_OPTS_$*),$(EDAC_DEFINES)) > sim.log 2>&1; \
		echo $$? > exit_status; echo "$* took $$(( $$(date +%s) - $$start )) s"

edac-runs: $(edac_runs)

test-edac: $(EDAC_SOURCES)
	@rm -rf $(EDAC_BUILD)/sim
	@start=$$(date +%s); $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j$(EDAC_JOBS) edac-runs; \
		echo "simulator runs took $$(( $$(date +%s) - $$start )) s"
	@$(PYTHON) dv/results.py --known $(EDAC_DIR)/known_failures.txt $(foreach test,$(EDAC_TESTS),$(EDAC_BUILD)/sim/$(test))

# VERILATOR RUNS
$(EDAC_VLT_DIR)/obj/Vtop: $(EDAC_SOURCES) $(EDAC_VLT_CONFIG)
	@mkdir -p $(EDAC_VLT_DIR)/obj
	$(VERILATOR) $(EDAC_VLT_FLAGS) -Mdir $(EDAC_VLT_DIR)/obj $(EDAC_VLT_CONFIG) -f $(EDAC_SOURCES) \
		$(EDAC_COCOTB_SHARE)/lib/verilator/verilator.cpp > $(EDAC_VLT_DIR)/build.log 2>&1 \
		|| (tail -30 $(EDAC_VLT_DIR)/build.log; exit 1)
	$(MAKE) -s -j$(EDAC_JOBS) -C $(EDAC_VLT_DIR)/obj -f Vtop.mk OPT_FAST=-O1 OPT_SLOW=-O0 >> $(EDAC_VLT_DIR)/build.log 2>&1 \
		|| (tail -30 $(EDAC_VLT_DIR)/build.log; exit 1)

edac_vlt_runs := $(foreach test,$(EDAC_TESTS),$(EDAC_VLT_DIR)/run/$(test)/results.xml)

$(EDAC_VLT_DIR)/run/%/results.xml: | $(EDAC_VLT_DIR)/obj/Vtop
	@rm -rf $(@D) && mkdir -p $(@D)
	@echo "verilating $*"
	@start=$$(date +%s); cd $(@D) && $(call edac_env,$*) $(EDAC_ROOT)/$(EDAC_VLT_DIR)/obj/Vtop \
		+verilator+seed+$(EDAC_SEED) +verilator+coverage+file+coverage.dat $(EDAC_VLT_OPTS_$*) \
		> sim.log 2>&1; echo $$? > exit_status; echo "$* took $$(( $$(date +%s) - $$start )) s"

edac-vlt-runs: $(edac_vlt_runs)

# Line and branch coverage of the controller's units, merged over every run
test-edac-verilator: $(EDAC_VLT_DIR)/obj/Vtop
	@rm -rf $(EDAC_VLT_DIR)/run
	@start=$$(date +%s); $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j$(EDAC_JOBS) edac-vlt-runs; \
		echo "Verilator runs took $$(( $$(date +%s) - $$start )) s"
	@verilator_coverage --write $(EDAC_VLT_DIR)/coverage.dat $(EDAC_VLT_DIR)/run/*/coverage.dat \
		> $(EDAC_VLT_DIR)/coverage.log 2>&1 || (cat $(EDAC_VLT_DIR)/coverage.log; exit 1)
	@status=0; $(PYTHON) dv/results.py --known $(EDAC_DIR)/known_failures.txt \
		$(foreach test,$(EDAC_TESTS),$(EDAC_VLT_DIR)/run/$(test)) || status=1; \
	$(PYTHON) dv/coverage.py $(EDAC_VLT_DIR)/coverage.dat --waivers $(EDAC_DIR)/coverage_waivers.txt \
		--files $(EDAC_COVERED) || status=1; exit $$status

# BUILD VARIANTS
test-edac-notmr:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) test-edac EDAC_BUILD=$(EDAC_BUILD)/notmr \
		EDAC_DEFINES=WWK_TMR_OFF

# MODEL SELF-TESTS
test-edac-model:
	PYTHONDONTWRITEBYTECODE=1 $(PYTHON) -m pytest -q -p no:cacheprovider $(EDAC_DIR)/model

edac-clean:
	rm -rf $(EDAC_BUILD)
