# SETTINGS
TABLE_DIR := dv/unit/route_table
TABLE_BUILD ?= build/table_tb
TABLE_SEED ?= 1
TABLE_LENGTH ?= 1
TABLE_JOBS ?= $(shell nproc)
TABLE_PYTHON ?= python3
TABLE_VERILATOR ?= verilator
TABLE_DEFINES ?=
TABLE_TOP := wwk_table_harness

ifndef sim_cocotb
include tools/sim.mk
endif

# The design list is in compile order, so everything up to the table itself is what the
# table needs, and files the designer adds for it are picked up from there.
TABLE_ROOT := $(abspath .)
TABLE_RTL := $(filter %.sv,$(shell sed -n '1,/wwk_route_table\.sv/p' rtl/wwk_router.f))
TABLE_COVERED := $(filter rtl/wwk_route_table.sv rtl/wwk_sram_sp.sv rtl/wwk_secded%,$(TABLE_RTL))
TABLE_SOURCES := $(TABLE_RTL) $(TABLE_DIR)/wwk_table_harness.sv
TABLE_TESTS := $(shell sed -n 's/^async def \(test_[a-z0-9_]*\).*/\1/p' $(TABLE_DIR)/test_route_table.py)
TABLE_PY := $(wildcard $(TABLE_DIR)/*.py)
TABLE_LIST := $(TABLE_BUILD)/$(TABLE_TOP).f

TABLE_PYTHON_BIN = $(shell $(TABLE_PYTHON) -c 'import sys; print(sys.executable)')
TABLE_LIBPYTHON = $(shell cd /tmp && $(TABLE_PYTHON) -m cocotb_tools.config --libpython)
TABLE_PYGPI = $(shell cd /tmp && $(TABLE_PYTHON) -m cocotb_tools.config --pygpi-entry-point)
TABLE_COCOTB_LIB = $(shell cd /tmp && $(TABLE_PYTHON) -m cocotb_tools.config --lib-dir)
TABLE_COCOTB_SHARE = $(shell cd /tmp && $(TABLE_PYTHON) -m cocotb_tools.config --share)

# cocotb environment of one test: $(1) test
table_env = PYTHONPATH=$(TABLE_ROOT)/$(TABLE_DIR) COCOTB_TOPLEVEL=$(TABLE_TOP) \
	COCOTB_TEST_MODULES=test_route_table COCOTB_TEST_FILTER='\.$(1)$$' \
	COCOTB_RANDOM_SEED=$(TABLE_SEED) TABLE_SEED=$(TABLE_SEED) TABLE_LENGTH=$(TABLE_LENGTH) \
	COCOTB_RESULTS_FILE=results.xml COCOTB_ANSI_OUTPUT=0 \
	PYGPI_PYTHON_BIN=$(TABLE_PYTHON_BIN) GPI_USERS='$(TABLE_LIBPYTHON);$(TABLE_PYGPI)'

.PHONY: table-test table-coverage table-runs table-vlt-runs table-clean

# FILE LIST
$(TABLE_LIST): $(TABLE_SOURCES) rtl/wwk_router.f
	@mkdir -p $(@D)
	@printf '%s\n' $(addprefix -D,$(TABLE_DEFINES)) $(addprefix $(TABLE_ROOT)/,$(TABLE_SOURCES)) > $@

# SIMULATOR RUNS
table_runs := $(foreach test,$(TABLE_TESTS),$(TABLE_BUILD)/sim/$(test)/results.xml)

$(TABLE_BUILD)/sim/%/results.xml: $(TABLE_PY) $(TABLE_LIST)
	@rm -rf $(@D) && mkdir -p $(@D)
	@start=$$(date +%s); cd $(@D) && $(call table_env,$*) \
		$(call sim_cocotb,$(TABLE_ROOT)/$(TABLE_LIST),$(TABLE_TOP),$(TABLE_SEED),) \
		> sim.log 2>&1; echo $$? > exit_status; echo "$* took $$(( $$(date +%s) - $$start )) s"

table-runs: $(table_runs)

table-test:
	@rm -rf $(TABLE_BUILD)/sim
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j$(TABLE_JOBS) table-runs
	@$(TABLE_PYTHON) dv/results.py --known dv/known_failures.txt $(dir $(table_runs))

# VERILATOR RUNS
TABLE_VLT_FLAGS := --cc --exe --vpi --public-flat-rw --prefix Vtop -o Vtop --timescale 1ns/1ps \
	--assert --coverage-line --coverage-user -Wno-fatal -Wno-lint -Wno-style -O2 \
	-LDFLAGS "-Wl,-rpath,$(TABLE_COCOTB_LIB) -L$(TABLE_COCOTB_LIB) -lcocotbvpi_verilator"

$(TABLE_BUILD)/vlt/obj/Vtop: $(TABLE_LIST)
	@mkdir -p $(@D)
	$(TABLE_VERILATOR) $(TABLE_VLT_FLAGS) --top-module $(TABLE_TOP) -Mdir $(@D) -f $< \
		$(TABLE_COCOTB_SHARE)/lib/verilator/verilator.cpp > $(@D)/build.log 2>&1 \
		|| (tail -30 $(@D)/build.log; exit 1)
	$(MAKE) -s -C $(@D) -f Vtop.mk >> $(@D)/build.log 2>&1 || (tail -30 $(@D)/build.log; exit 1)

table_vlt_runs := $(foreach test,$(TABLE_TESTS),$(TABLE_BUILD)/vlt/run/$(test)/results.xml)

$(TABLE_BUILD)/vlt/run/%/results.xml: $(TABLE_PY) $(TABLE_BUILD)/vlt/obj/Vtop
	@rm -rf $(@D) && mkdir -p $(@D)
	@start=$$(date +%s); cd $(@D) && $(call table_env,$*) \
		$(TABLE_ROOT)/$(TABLE_BUILD)/vlt/obj/Vtop +verilator+seed+$(TABLE_SEED) \
		+verilator+coverage+file+coverage.dat > sim.log 2>&1; echo $$? > exit_status; \
		echo "$* (Verilator) took $$(( $$(date +%s) - $$start )) s"

table-vlt-runs: $(table_vlt_runs)

table-coverage: $(TABLE_BUILD)/vlt/obj/Vtop
	@rm -rf $(TABLE_BUILD)/vlt/run
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j$(TABLE_JOBS) table-vlt-runs
	@verilator_coverage --write $(TABLE_BUILD)/vlt/coverage.dat $(TABLE_BUILD)/vlt/run/*/coverage.dat \
		--write-info $(TABLE_BUILD)/vlt/coverage.info > $(TABLE_BUILD)/vlt/coverage.log 2>&1 \
		|| (cat $(TABLE_BUILD)/vlt/coverage.log; exit 1)
	@verilator_coverage --annotate $(TABLE_BUILD)/vlt/annotated --annotate-min 1 \
		$(TABLE_BUILD)/vlt/coverage.dat >> $(TABLE_BUILD)/vlt/coverage.log 2>&1
	@$(TABLE_PYTHON) dv/unit/allocator/coverage_summary.py $(TABLE_BUILD)/vlt/coverage.info $(TABLE_COVERED)
	@$(TABLE_PYTHON) dv/results.py --known dv/known_failures.txt $(dir $(table_vlt_runs))

table-clean:
	rm -rf $(TABLE_BUILD)
