# SETTINGS
SECDED_DIR := dv/unit/secded
SECDED_BUILD ?= $(or $(BUILD),build)/secded_tb
SECDED_SEED ?= 1
SECDED_JOBS ?= 2
SECDED_PYTHON ?= python3
SECDED_VERILATOR ?= verilator
SECDED_TOP := wwk_secded_harness

ifndef sim_cocotb
include tools/sim.mk
endif

SECDED_ROOT := $(abspath .)
SECDED_RTL := rtl/wwk_pkg.sv rtl/wwk_hsiao_pkg.sv rtl/wwk_secded_pkg.sv
SECDED_SOURCES := $(SECDED_RTL) $(SECDED_DIR)/wwk_secded_harness.sv
SECDED_TESTS := $(shell sed -n 's/^async def \(test_[a-z0-9_]*\).*/\1/p' $(SECDED_DIR)/test_secded.py)
SECDED_PY := $(wildcard $(SECDED_DIR)/*.py) rtl/wwk_hsiao_pkg.sv
SECDED_LIST := $(SECDED_BUILD)/$(SECDED_TOP).f
SECDED_GENERATOR := rtl/gen/hsiao_table.py

SECDED_PYTHON_BIN = $(shell $(SECDED_PYTHON) -c 'import sys; print(sys.executable)')
SECDED_LIBPYTHON = $(shell cd /tmp && $(SECDED_PYTHON) -m cocotb_tools.config --libpython)
SECDED_PYGPI = $(shell cd /tmp && $(SECDED_PYTHON) -m cocotb_tools.config --pygpi-entry-point)
SECDED_COCOTB_LIB = $(shell cd /tmp && $(SECDED_PYTHON) -m cocotb_tools.config --lib-dir)
SECDED_COCOTB_SHARE = $(shell cd /tmp && $(SECDED_PYTHON) -m cocotb_tools.config --share)

# cocotb environment of one test: $(1) test
secded_env = PYTHONPATH=$(SECDED_ROOT)/$(SECDED_DIR) COCOTB_TOPLEVEL=$(SECDED_TOP) \
	COCOTB_TEST_MODULES=test_secded COCOTB_TEST_FILTER='\.$(1)$$' \
	COCOTB_RANDOM_SEED=$(SECDED_SEED) SECDED_SEED=$(SECDED_SEED) \
	COCOTB_RESULTS_FILE=results.xml COCOTB_ANSI_OUTPUT=0 \
	PYGPI_PYTHON_BIN=$(SECDED_PYTHON_BIN) GPI_USERS='$(SECDED_LIBPYTHON);$(SECDED_PYGPI)'

.PHONY: secded-test secded-table secded-coverage secded-runs secded-vlt-runs secded-clean

# GENERATED TABLE
# The committed package must be exactly what its generator writes.
secded-table:
	@mkdir -p $(SECDED_BUILD)
	$(SECDED_PYTHON) $(SECDED_GENERATOR) --out $(SECDED_BUILD)/wwk_hsiao_pkg.sv
	@cmp rtl/wwk_hsiao_pkg.sv $(SECDED_BUILD)/wwk_hsiao_pkg.sv \
		|| { echo "rtl/wwk_hsiao_pkg.sv differs from the output of $(SECDED_GENERATOR)"; exit 1; }

# FILE LIST
$(SECDED_LIST): $(SECDED_SOURCES)
	@mkdir -p $(@D)
	@printf '%s\n' $(addprefix $(SECDED_ROOT)/,$(SECDED_SOURCES)) > $@

# SIMULATOR RUNS
secded_runs := $(foreach test,$(SECDED_TESTS),$(SECDED_BUILD)/sim/$(test)/results.xml)

$(SECDED_BUILD)/sim/%/results.xml: $(SECDED_PY) $(SECDED_LIST)
	@rm -rf $(@D) && mkdir -p $(@D)
	@start=$$(date +%s); cd $(@D) && $(call secded_env,$*) \
		$(call sim_cocotb,$(SECDED_ROOT)/$(SECDED_LIST),$(SECDED_TOP),$(SECDED_SEED),) \
		> sim.log 2>&1; echo $$? > exit_status; echo "$* took $$(( $$(date +%s) - $$start )) s"

secded-runs: $(secded_runs)

secded-test: secded-table
	@rm -rf $(SECDED_BUILD)/sim
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j$(SECDED_JOBS) secded-runs
	@$(SECDED_PYTHON) dv/results.py --known dv/known_failures.txt $(dir $(secded_runs))

# VERILATOR RUNS
SECDED_VLT_FLAGS := --cc --exe --vpi --public-flat-rw --prefix Vtop -o Vtop --timescale 1ns/1ps \
	--assert --coverage-line --coverage-user -Wno-fatal -Wno-lint -Wno-style -O2 \
	-LDFLAGS "-Wl,-rpath,$(SECDED_COCOTB_LIB) -L$(SECDED_COCOTB_LIB) -lcocotbvpi_verilator"

$(SECDED_BUILD)/vlt/obj/Vtop: $(SECDED_LIST)
	@mkdir -p $(@D)
	$(SECDED_VERILATOR) $(SECDED_VLT_FLAGS) --top-module $(SECDED_TOP) -Mdir $(@D) -f $< \
		$(SECDED_COCOTB_SHARE)/lib/verilator/verilator.cpp > $(@D)/build.log 2>&1 \
		|| (tail -30 $(@D)/build.log; exit 1)
	$(MAKE) -s -C $(@D) -f Vtop.mk >> $(@D)/build.log 2>&1 || (tail -30 $(@D)/build.log; exit 1)

secded_vlt_runs := $(foreach test,$(SECDED_TESTS),$(SECDED_BUILD)/vlt/run/$(test)/results.xml)

$(SECDED_BUILD)/vlt/run/%/results.xml: $(SECDED_PY) $(SECDED_BUILD)/vlt/obj/Vtop
	@rm -rf $(@D) && mkdir -p $(@D)
	@start=$$(date +%s); cd $(@D) && $(call secded_env,$*) \
		$(SECDED_ROOT)/$(SECDED_BUILD)/vlt/obj/Vtop +verilator+seed+$(SECDED_SEED) \
		+verilator+coverage+file+coverage.dat > sim.log 2>&1; echo $$? > exit_status; \
		echo "$* (Verilator) took $$(( $$(date +%s) - $$start )) s"

secded-vlt-runs: $(secded_vlt_runs)

# The package's lines of the routing table code and of the table functions, which run at
# elaboration, count as not hit here.
secded-coverage: $(SECDED_BUILD)/vlt/obj/Vtop
	@rm -rf $(SECDED_BUILD)/vlt/run
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j$(SECDED_JOBS) secded-vlt-runs
	@verilator_coverage --write $(SECDED_BUILD)/vlt/coverage.dat $(SECDED_BUILD)/vlt/run/*/coverage.dat \
		--write-info $(SECDED_BUILD)/vlt/coverage.info > $(SECDED_BUILD)/vlt/coverage.log 2>&1 \
		|| (cat $(SECDED_BUILD)/vlt/coverage.log; exit 1)
	@$(SECDED_PYTHON) dv/unit/allocator/coverage_summary.py $(SECDED_BUILD)/vlt/coverage.info \
		$(SECDED_RTL) $(SECDED_DIR)/wwk_secded_harness.sv
	@$(SECDED_PYTHON) dv/results.py --known dv/known_failures.txt $(dir $(secded_vlt_runs))

secded-clean:
	rm -rf $(SECDED_BUILD)
