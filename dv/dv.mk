# SETTINGS
DV_DIR ?= dv
DV_BUILD ?= $(or $(BUILD),build)/tb
DV_TOP := wwk_tb
DV_SEED ?= 1
DV_JOBS ?= $(shell nproc)
DV_TESTS ?= $(sort $(basename $(notdir $(wildcard $(DV_DIR)/tests/test_*.py))))
PYTHON ?= python3
VERILATOR ?= verilator
RTL_FILE_LIST ?= rtl/wwk_router.f
DV_DEFINES ?=

include tools/sim.mk

DV_ROOT := $(abspath .)
DV_SOURCES := $(DV_BUILD)/sources.f
DV_RTL := $(filter %.sv %.v,$(shell sed -e 's/\#.*//' $(RTL_FILE_LIST) 2>/dev/null))
DV_PYTHON_BIN = $(shell $(PYTHON) -c 'import sys; print(sys.executable)')
DV_LIBPYTHON = $(shell $(PYTHON) -m cocotb_tools.config --libpython)
DV_PYGPI = $(shell $(PYTHON) -m cocotb_tools.config --pygpi-entry-point)
DV_COCOTB_LIB = $(shell $(PYTHON) -m cocotb_tools.config --lib-dir)
DV_COCOTB_SHARE = $(shell $(PYTHON) -m cocotb_tools.config --share)

# cocotb environment of one run: $(1) test module
dv_env = PYTHONPATH=$(DV_ROOT)/$(DV_DIR):$(DV_ROOT)/$(DV_DIR)/env:$(DV_ROOT)/$(DV_DIR)/tests \
	COCOTB_TOPLEVEL=$(DV_TOP) COCOTB_TEST_MODULES=$(1) COCOTB_RANDOM_SEED=$(DV_SEED) \
	COCOTB_RESULTS_FILE=results.xml COCOTB_ANSI_OUTPUT=0 PYTHONDONTWRITEBYTECODE=1 DV_DEFINES='$(DV_DEFINES)' \
	PYGPI_PYTHON_BIN=$(DV_PYTHON_BIN) GPI_USERS='$(DV_LIBPYTHON);$(DV_PYGPI)'

# VERILATOR
DV_VLT_DIR := $(DV_BUILD)/verilator
DV_VLT_CONFIG := $(DV_DIR)/tb/wwk_tb.vlt $(DV_DIR)/tb/wwk_ram.vlt
DV_VLT_FLAGS := --cc --exe --vpi --prefix Vtop -o Vtop --top-module $(DV_TOP) \
	--timescale 1ns/1ps $(addprefix -D,$(DV_DEFINES)) --assert --coverage-line --coverage-user --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style \
	--output-split 4000 --output-split-cfuncs 400 -LDFLAGS "-Wl,-rpath,$(DV_COCOTB_LIB) -L$(DV_COCOTB_LIB) -lcocotbvpi_verilator"
DV_VLT_RUN_OPTS ?=

# these modules start from a random state
DV_VLT_OPTS_test_reset ?= +verilator+rand+reset+2
DV_VLT_OPTS_test_stress ?= +verilator+rand+reset+2

.PHONY: test test-verilator test-notmr test-notc dv-runs dv-vlt-runs dv-clean

# FILE LIST
# Entries of the design list are relative to the repository root, and the runs start in
# their own folders, so the list is rewritten with absolute paths.
$(DV_SOURCES): $(RTL_FILE_LIST) $(DV_RTL) $(DV_DIR)/tb/wwk_tb.sv $(DV_DIR)/tb/wwk_cover.sv
	@mkdir -p $(@D)
	@sed -e 's/#.*//' -e 's|//.*||' $(RTL_FILE_LIST) | awk 'NF { \
		if ($$1 ~ /^[-+\/]/) print $$0; else print "$(DV_ROOT)/" $$1 }' > $@
	@echo "$(DV_ROOT)/$(DV_DIR)/tb/wwk_tb.sv" >> $@
	@echo "$(DV_ROOT)/$(DV_DIR)/tb/wwk_cover.sv" >> $@

# SIMULATOR RUNS
dv_runs := $(foreach test,$(DV_TESTS),$(DV_BUILD)/sim/$(test)/results.xml)

# A run depends on the build only for order, so that a design file edited during the
# runs does not start a rebuild in the middle of them.
$(DV_BUILD)/sim/%/results.xml: | $(DV_SOURCES)
	@rm -rf $(@D) && mkdir -p $(@D)
	@echo "simulating $*"
	@start=$$(date +%s); cd $(@D) && $(call dv_env,$*) \
		$(call sim_cocotb,$(DV_ROOT)/$(DV_SOURCES),$(DV_TOP),$(DV_SEED),$(SIM_OPTS_$*),$(DV_DEFINES)) > sim.log 2>&1; \
		echo $$? > exit_status; echo "$* took $$(( $$(date +%s) - $$start )) s"

dv-runs: $(dv_runs)

test-top: $(DV_SOURCES)
	@rm -rf $(DV_BUILD)/sim
	@start=$$(date +%s); $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j$(DV_JOBS) dv-runs; \
		echo "simulator runs took $$(( $$(date +%s) - $$start )) s"
	@$(PYTHON) $(DV_DIR)/results.py --known $(DV_DIR)/known_failures.txt $(foreach test,$(DV_TESTS),$(DV_BUILD)/sim/$(test))

# VERILATOR RUNS
$(DV_VLT_DIR)/obj/Vtop: $(DV_SOURCES) $(DV_VLT_CONFIG)
	@mkdir -p $(DV_VLT_DIR)/obj
	$(VERILATOR) $(DV_VLT_FLAGS) -Mdir $(DV_VLT_DIR)/obj $(DV_VLT_CONFIG) -f $(DV_SOURCES) \
		$(DV_COCOTB_SHARE)/lib/verilator/verilator.cpp > $(DV_VLT_DIR)/build.log 2>&1 \
		|| (tail -30 $(DV_VLT_DIR)/build.log; exit 1)
	$(MAKE) -s -j$(DV_JOBS) -C $(DV_VLT_DIR)/obj -f Vtop.mk OPT_FAST=-O1 OPT_SLOW=-O0 >> $(DV_VLT_DIR)/build.log 2>&1 \
		|| (tail -30 $(DV_VLT_DIR)/build.log; exit 1)

dv_vlt_runs := $(foreach test,$(DV_TESTS),$(DV_VLT_DIR)/run/$(test)/results.xml)

$(DV_VLT_DIR)/run/%/results.xml: | $(DV_VLT_DIR)/obj/Vtop
	@rm -rf $(@D) && mkdir -p $(@D)
	@echo "verilating $*"
	@start=$$(date +%s); cd $(@D) && $(call dv_env,$*) $(DV_ROOT)/$(DV_VLT_DIR)/obj/Vtop \
		+verilator+seed+$(DV_SEED) +verilator+coverage+file+coverage.dat $(DV_VLT_RUN_OPTS) $(DV_VLT_OPTS_$*) \
		> sim.log 2>&1; echo $$? > exit_status; echo "$* took $$(( $$(date +%s) - $$start )) s"

dv-vlt-runs: $(dv_vlt_runs)

test-verilator: $(DV_VLT_DIR)/obj/Vtop
	@rm -rf $(DV_VLT_DIR)/run
	@start=$$(date +%s); $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j$(DV_JOBS) dv-vlt-runs; \
		echo "Verilator runs took $$(( $$(date +%s) - $$start )) s"
	@verilator_coverage --write $(DV_VLT_DIR)/coverage.dat $(DV_VLT_DIR)/run/*/coverage.dat \
		> $(DV_VLT_DIR)/coverage.log 2>&1 || (cat $(DV_VLT_DIR)/coverage.log; exit 1)
	@$(PYTHON) $(DV_DIR)/results.py --known $(DV_DIR)/known_failures.txt $(foreach test,$(DV_TESTS),$(DV_VLT_DIR)/run/$(test))

# BUILD VARIANTS
# The whole suite on the builds without TMR and without time-codes, each in a folder of its own
test-notmr:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) test-top DV_BUILD=$(DV_BUILD)/notmr DV_DEFINES=WWK_TMR_OFF

test-notc:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) test-top DV_BUILD=$(DV_BUILD)/notc DV_DEFINES=WWK_TIMECODE_OFF

dv-clean:
	rm -rf $(DV_BUILD)
