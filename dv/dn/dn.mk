# SETTINGS
DN_DIR ?= dv/dn
DN_BUILD ?= $(or $(BUILD),build)/dn
DN_TOP := wwk_dn_tb
DN_SEED ?= 1
DN_JOBS ?= 3
# the longest modules start first, so that they do not finish the run alone
DN_FIRST := test_wrap test_random test_rx
# modules for the build with a small twin filter only
DN_SMALL_TESTS := test_filter_small
DN_SMALL_ENTRIES ?= 2
DN_TESTS ?= $(DN_FIRST) $(filter-out $(DN_FIRST) $(DN_SMALL_TESTS),$(sort $(basename $(notdir $(wildcard $(DN_DIR)/tests/test_*.py)))))
DN_FILE_LIST ?= rtl/wwk_dual_net.f
DN_DEFINES ?=
PYTHON ?= python3
VERILATOR ?= verilator

ifndef sim_cocotb
include tools/sim.mk
endif

DN_ROOT := $(abspath .)
DN_SOURCES := $(DN_BUILD)/sources.f
DN_RTL := $(filter %.sv %.v,$(shell sed -e 's/\#.*//' $(DN_FILE_LIST) 2>/dev/null))
DN_PYTHON_BIN = $(shell $(PYTHON) -c 'import sys; print(sys.executable)')
DN_LIBPYTHON = $(shell $(PYTHON) -m cocotb_tools.config --libpython)
DN_PYGPI = $(shell $(PYTHON) -m cocotb_tools.config --pygpi-entry-point)
DN_COCOTB_LIB = $(shell $(PYTHON) -m cocotb_tools.config --lib-dir)
DN_COCOTB_SHARE = $(shell $(PYTHON) -m cocotb_tools.config --share)

# cocotb environment of one run: $(1) test module
# The router's APB watcher is imported from dv/env.
dn_env = PYTHONPATH=$(DN_ROOT)/$(DN_DIR)/env:$(DN_ROOT)/$(DN_DIR)/model:$(DN_ROOT)/$(DN_DIR)/tests:$(DN_ROOT)/dv/env \
	COCOTB_TOPLEVEL=$(DN_TOP) COCOTB_TEST_MODULES=$(1) COCOTB_RANDOM_SEED=$(DN_SEED) \
	COCOTB_RESULTS_FILE=results.xml COCOTB_ANSI_OUTPUT=0 PYTHONDONTWRITEBYTECODE=1 DV_DEFINES='$(DN_DEFINES)' \
	PYGPI_PYTHON_BIN=$(DN_PYTHON_BIN) GPI_USERS='$(DN_LIBPYTHON);$(DN_PYGPI)'

# VERILATOR
# The interface's own units and the router's wrappers that it instantiates are measured.
DN_COVERED := 'wwk_dn_*' wwk_dual_net.sv wwk_tmr_reg.sv wwk_parity_reg.sv wwk_sram_sp.sv wwk_apb_slave.sv \
	'wwk_reg_*'
DN_VLT_DIR := $(DN_BUILD)/verilator
DN_VLT_CONFIG := $(DN_DIR)/tb/wwk_dn_tb.vlt
DN_VLT_FLAGS := --cc --exe --vpi --prefix Vtop -o Vtop --top-module $(DN_TOP) \
	--timescale 1ns/1ps $(addprefix -D,$(DN_DEFINES)) --assert --coverage-line --coverage-user --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style \
	--output-split 4000 --output-split-cfuncs 400 -LDFLAGS "-Wl,-rpath,$(DN_COCOTB_LIB) -L$(DN_COCOTB_LIB) -lcocotbvpi_verilator"

.PHONY: test-dn test-dn-verilator test-dn-notmr test-dn-small test-dn-model dn-runs dn-vlt-runs dn-clean

# FILE LIST
# Entries of the design list are relative to the repository root, and the runs start in
# their own folders, so the list is rewritten with absolute paths.
# The twin filter's checker is bound into every filter instance, and the cover points into the top.
DN_CHECKERS := formal/dn_filter/wwk_dn_filter_check.sv $(DN_DIR)/tb/wwk_dn_filter_bind.sv $(DN_DIR)/tb/wwk_dn_cover.sv

$(DN_SOURCES): $(DN_FILE_LIST) $(DN_RTL) $(DN_DIR)/tb/wwk_dn_tb.sv $(DN_CHECKERS)
	@mkdir -p $(@D)
	@sed -e 's/#.*//' -e 's|//.*||' $(DN_FILE_LIST) | awk 'NF { \
		if ($$1 ~ /^[-+\/]/) print $$0; else print "$(DN_ROOT)/" $$1 }' > $@
	@printf '$(DN_ROOT)/%s\n' $(DN_CHECKERS) $(DN_DIR)/tb/wwk_dn_tb.sv >> $@

# SIMULATOR RUNS
dn_runs := $(foreach test,$(DN_TESTS),$(DN_BUILD)/sim/$(test)/results.xml)

$(DN_BUILD)/sim/%/results.xml: | $(DN_SOURCES)
	@rm -rf $(@D) && mkdir -p $(@D)
	@echo "simulating $*"
	@start=$$(date +%s); cd $(@D) && $(call dn_env,$*) \
		$(call sim_cocotb,$(DN_ROOT)/$(DN_SOURCES),$(DN_TOP),$(DN_SEED),$(DN_SIM_OPTS_$*),$(DN_DEFINES)) > sim.log 2>&1; \
		echo $$? > exit_status; echo "$* took $$(( $$(date +%s) - $$start )) s"

dn-runs: $(dn_runs)

test-dn: $(DN_SOURCES)
	@rm -rf $(DN_BUILD)/sim
	@start=$$(date +%s); $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j$(DN_JOBS) dn-runs; \
		echo "simulator runs took $$(( $$(date +%s) - $$start )) s"
	@$(PYTHON) dv/results.py --known $(DN_DIR)/known_failures.txt $(foreach test,$(DN_TESTS),$(DN_BUILD)/sim/$(test))

# VERILATOR RUNS
$(DN_VLT_DIR)/obj/Vtop: $(DN_SOURCES) $(DN_VLT_CONFIG)
	@mkdir -p $(DN_VLT_DIR)/obj
	$(VERILATOR) $(DN_VLT_FLAGS) -Mdir $(DN_VLT_DIR)/obj $(DN_VLT_CONFIG) -f $(DN_SOURCES) \
		$(DN_COCOTB_SHARE)/lib/verilator/verilator.cpp > $(DN_VLT_DIR)/build.log 2>&1 \
		|| (tail -30 $(DN_VLT_DIR)/build.log; exit 1)
	$(MAKE) -s -j$(DN_JOBS) -C $(DN_VLT_DIR)/obj -f Vtop.mk OPT_FAST=-O1 OPT_SLOW=-O0 >> $(DN_VLT_DIR)/build.log 2>&1 \
		|| (tail -30 $(DN_VLT_DIR)/build.log; exit 1)

dn_vlt_runs := $(foreach test,$(DN_TESTS),$(DN_VLT_DIR)/run/$(test)/results.xml)

$(DN_VLT_DIR)/run/%/results.xml: | $(DN_VLT_DIR)/obj/Vtop
	@rm -rf $(@D) && mkdir -p $(@D)
	@echo "verilating $*"
	@start=$$(date +%s); cd $(@D) && $(call dn_env,$*) $(DN_ROOT)/$(DN_VLT_DIR)/obj/Vtop \
		+verilator+seed+$(DN_SEED) +verilator+coverage+file+coverage.dat $(DN_VLT_OPTS_$*) \
		> sim.log 2>&1; echo $$? > exit_status; echo "$* took $$(( $$(date +%s) - $$start )) s"

dn-vlt-runs: $(dn_vlt_runs)

# Line and branch coverage of the interface's units, merged over every run
test-dn-verilator: $(DN_VLT_DIR)/obj/Vtop
	@rm -rf $(DN_VLT_DIR)/run
	@start=$$(date +%s); $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j$(DN_JOBS) dn-vlt-runs; \
		echo "Verilator runs took $$(( $$(date +%s) - $$start )) s"
	@verilator_coverage --write $(DN_VLT_DIR)/coverage.dat $(DN_VLT_DIR)/run/*/coverage.dat \
		> $(DN_VLT_DIR)/coverage.log 2>&1 || (cat $(DN_VLT_DIR)/coverage.log; exit 1)
	@$(PYTHON) dv/coverage.py $(DN_VLT_DIR)/coverage.dat --waivers $(DN_DIR)/coverage_waivers.txt --files $(DN_COVERED)
	@$(PYTHON) dv/results.py --known $(DN_DIR)/known_failures.txt $(foreach test,$(DN_TESTS),$(DN_VLT_DIR)/run/$(test))

# BUILD VARIANTS
test-dn-notmr:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) test-dn DN_BUILD=$(DN_BUILD)/notmr DN_DEFINES=WWK_TMR_OFF

test-dn-small:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) test-dn DN_BUILD=$(DN_BUILD)/small \
		DN_DEFINES='$(strip $(DN_DEFINES) WWK_DN_FILTER_ENTRIES=$(DN_SMALL_ENTRIES))' DN_TESTS='$(DN_SMALL_TESTS)'

# MODEL SELF-TESTS
test-dn-model:
	PYTHONDONTWRITEBYTECODE=1 $(PYTHON) -m pytest -q -p no:cacheprovider $(DN_DIR)/model

dn-clean:
	rm -rf $(DN_BUILD)
