# SETTINGS
ALLOC_DIR := dv/unit/allocator
ALLOC_BUILD ?= $(BUILD)/alloc_tb
ALLOC_SEED ?= 1
ALLOC_LENGTH ?= 1
ALLOC_JOBS ?= $(shell nproc)
ALLOC_PYTHON ?= python3
ALLOC_VERILATOR ?= verilator
ALLOC_DEFINES ?=

ifndef sim_cocotb
include tools/sim.mk
endif

ALLOC_ROOT := $(abspath .)
ALLOC_RTL := rtl/wwk_pkg.sv rtl/wwk_tmr_reg.sv rtl/wwk_parity_reg.sv rtl/wwk_find_first.sv \
	$(sort $(wildcard rtl/wwk_alloc_*.sv)) rtl/wwk_allocator.sv
ALLOC_TESTS := $(shell sed -n 's/^async def \(test_[a-z0-9_]*\).*/\1/p' $(ALLOC_DIR)/test_allocator.py)
ALLOC_PY := $(wildcard $(ALLOC_DIR)/*.py)

# Full size through the harness, and four ports through the proof wrapper, whose
# properties then run as concurrent assertions.
ALLOC_TOPS := wwk_alloc_harness wwk_alloc_formal
ALLOC_SOURCES_wwk_alloc_harness := $(ALLOC_RTL) $(ALLOC_DIR)/wwk_alloc_harness.sv
ALLOC_SOURCES_wwk_alloc_formal := $(ALLOC_RTL) formal/allocator/wwk_alloc_formal.sv

alloc_top = $(firstword $(subst /, ,$(1)))
alloc_test = $(lastword $(subst /, ,$(1)))

ALLOC_PYTHON_BIN = $(shell $(ALLOC_PYTHON) -c 'import sys; print(sys.executable)')
ALLOC_LIBPYTHON = $(shell cd /tmp && $(ALLOC_PYTHON) -m cocotb_tools.config --libpython)
ALLOC_PYGPI = $(shell cd /tmp && $(ALLOC_PYTHON) -m cocotb_tools.config --pygpi-entry-point)
ALLOC_COCOTB_LIB = $(shell cd /tmp && $(ALLOC_PYTHON) -m cocotb_tools.config --lib-dir)
ALLOC_COCOTB_SHARE = $(shell cd /tmp && $(ALLOC_PYTHON) -m cocotb_tools.config --share)

# cocotb environment: $(1) top, $(2) test
alloc_env = PYTHONPATH=$(ALLOC_ROOT)/$(ALLOC_DIR) COCOTB_TOPLEVEL=$(1) COCOTB_TEST_MODULES=test_allocator \
	COCOTB_TEST_FILTER='\.$(2)$$' COCOTB_RANDOM_SEED=$(ALLOC_SEED) ALLOC_SEED=$(ALLOC_SEED) \
	ALLOC_LENGTH=$(ALLOC_LENGTH) COCOTB_RESULTS_FILE=results.xml COCOTB_ANSI_OUTPUT=0 \
	PYGPI_PYTHON_BIN=$(ALLOC_PYTHON_BIN) GPI_USERS='$(ALLOC_LIBPYTHON);$(ALLOC_PYGPI)'

.PHONY: alloc-test alloc-coverage alloc-runs alloc-vlt-runs alloc-clean

# FILE LISTS
$(ALLOC_BUILD)/wwk_alloc_%.f: $(ALLOC_RTL) $(ALLOC_DIR)/wwk_alloc_harness.sv formal/allocator/wwk_alloc_formal.sv
	@mkdir -p $(@D)
	@printf '%s\n' $(addprefix -D,$(ALLOC_DEFINES)) $(addprefix $(ALLOC_ROOT)/,$(ALLOC_SOURCES_wwk_alloc_$*)) > $@

# The proof wrapper builds without TMR, so its registers carry no parity to upset.
ALLOC_TESTS_wwk_alloc_harness := $(ALLOC_TESTS)
ALLOC_TESTS_wwk_alloc_formal := $(filter-out test_parity_upsets,$(ALLOC_TESTS))

# SIMULATOR RUNS
alloc_runs := $(foreach top,$(ALLOC_TOPS),$(foreach test,$(ALLOC_TESTS_$(top)),$(ALLOC_BUILD)/sim/$(top)/$(test)/results.xml))

$(ALLOC_BUILD)/sim/%/results.xml: $(ALLOC_PY) $(ALLOC_BUILD)/wwk_alloc_harness.f $(ALLOC_BUILD)/wwk_alloc_formal.f
	@rm -rf $(@D) && mkdir -p $(@D)
	@start=$$(date +%s); cd $(@D) && $(call alloc_env,$(call alloc_top,$*),$(call alloc_test,$*)) \
		$(call sim_cocotb,$(ALLOC_ROOT)/$(ALLOC_BUILD)/$(call alloc_top,$*).f,$(call alloc_top,$*),$(ALLOC_SEED),) \
		> sim.log 2>&1; echo $$? > exit_status; echo "$* took $$(( $$(date +%s) - $$start )) s"

alloc-runs: $(alloc_runs)

alloc-test:
	@rm -rf $(ALLOC_BUILD)/sim
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j$(ALLOC_JOBS) alloc-runs
	@$(ALLOC_PYTHON) dv/results.py --known dv/known_failures.txt $(dir $(alloc_runs))

# VERILATOR RUNS
ALLOC_VLT_FLAGS := --cc --exe --vpi --public-flat-rw --prefix Vtop -o Vtop --timescale 1ns/1ps \
	--assert --coverage-line --coverage-user -Wno-fatal -Wno-lint -Wno-style -O2 \
	-LDFLAGS "-Wl,-rpath,$(ALLOC_COCOTB_LIB) -L$(ALLOC_COCOTB_LIB) -lcocotbvpi_verilator"

$(ALLOC_BUILD)/vlt/%/obj/Vtop: $(ALLOC_BUILD)/%.f
	@mkdir -p $(@D)
	$(ALLOC_VERILATOR) $(ALLOC_VLT_FLAGS) --top-module $* -Mdir $(@D) -f $< \
		$(ALLOC_COCOTB_SHARE)/lib/verilator/verilator.cpp > $(@D)/build.log 2>&1 \
		|| (tail -30 $(@D)/build.log; exit 1)
	$(MAKE) -s -C $(@D) -f Vtop.mk >> $(@D)/build.log 2>&1 || (tail -30 $(@D)/build.log; exit 1)

alloc_vlt_runs := $(foreach top,$(ALLOC_TOPS),$(foreach test,$(ALLOC_TESTS_$(top)),$(ALLOC_BUILD)/vlt/$(top)/run/$(test)/results.xml))

define alloc_vlt_rule
$(ALLOC_BUILD)/vlt/$(1)/run/%/results.xml: $(ALLOC_PY) $(ALLOC_BUILD)/vlt/$(1)/obj/Vtop
	@rm -rf $$(@D) && mkdir -p $$(@D)
	@start=$$$$(date +%s); cd $$(@D) && $$(call alloc_env,$(1),$$*) \
		$(ALLOC_ROOT)/$(ALLOC_BUILD)/vlt/$(1)/obj/Vtop +verilator+seed+$(ALLOC_SEED) \
		+verilator+coverage+file+coverage.dat > sim.log 2>&1; echo $$$$? > exit_status; \
		echo "$(1)/$$* (Verilator) took $$$$(( $$$$(date +%s) - $$$$start )) s"
endef
$(foreach top,$(ALLOC_TOPS),$(eval $(call alloc_vlt_rule,$(top))))

alloc-vlt-runs: $(alloc_vlt_runs)

alloc-coverage: $(foreach top,$(ALLOC_TOPS),$(ALLOC_BUILD)/vlt/$(top)/obj/Vtop)
	@rm -rf $(ALLOC_BUILD)/vlt/*/run
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j$(ALLOC_JOBS) alloc-vlt-runs
	@verilator_coverage --write $(ALLOC_BUILD)/vlt/coverage.dat $(ALLOC_BUILD)/vlt/*/run/*/coverage.dat \
		--write-info $(ALLOC_BUILD)/vlt/coverage.info > $(ALLOC_BUILD)/vlt/coverage.log 2>&1 \
		|| (cat $(ALLOC_BUILD)/vlt/coverage.log; exit 1)
	@verilator_coverage --annotate $(ALLOC_BUILD)/vlt/annotated --annotate-min 1 \
		$(ALLOC_BUILD)/vlt/coverage.dat >> $(ALLOC_BUILD)/vlt/coverage.log 2>&1
	@$(ALLOC_PYTHON) $(ALLOC_DIR)/coverage_summary.py $(ALLOC_BUILD)/vlt/coverage.info $(ALLOC_RTL)
	@$(ALLOC_PYTHON) dv/results.py --known dv/known_failures.txt $(dir $(alloc_vlt_runs))

alloc-clean:
	rm -rf $(ALLOC_BUILD)
