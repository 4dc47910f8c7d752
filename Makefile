# Wewak-RTR router

BUILD ?= build
RTL_F := rtl/wwk_router.f
TOP := wwk_router
PYTHON ?= python3

# Four shipped builds: default, TMR removed, time-codes removed, both removed
BUILDS := default notmr notc notmr_notc
DEFINES_default :=
DEFINES_notmr := WWK_TMR_OFF
DEFINES_notc := WWK_TIMECODE_OFF
DEFINES_notmr_notc := WWK_TMR_OFF WWK_TIMECODE_OFF

RTL_FILES := $(shell cat $(RTL_F))

include tools/tools.mk
include dv/dv.mk
include dv/unit/allocator/allocator.mk
include dv/unit/route_table/route_table.mk
include formal/formal.mk
include dv/mutants/mutants.mk

.PHONY: all ci lint lint-verilator lint-slang elab test test-units test-model coverage formal clean

all: ci

ci: lint elab test coverage formal mutants

# LINT
lint: lint-verilator lint-slang

lint-verilator: $(addprefix $(BUILD)/lint/verilator-,$(BUILDS))
lint-slang: $(addprefix $(BUILD)/lint/slang-,$(BUILDS))

# Each shipped build has its own file list, which sets the build's defines.
build_list = $(if $(filter default,$(1)),$(RTL_F),rtl/wwk_router_$(1).f)

$(BUILD)/lint/verilator-%: $(RTL_FILES) rtl/lint.vlt
	@mkdir -p $(dir $@)
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint.vlt -f $(call build_list,$*)
	@touch $@

$(BUILD)/lint/slang-%: $(RTL_FILES)
	@mkdir -p $(dir $@)
	slang --top $(TOP) -Wextra -Werror -f $(call build_list,$*)
	@touch $@

# ELABORATION
elab: $(addprefix $(BUILD)/elab/,$(BUILDS))

# TESTS
test: test-top test-notmr test-notc test-units test-model synth

test-units: alloc-test table-test

test-model:
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/model

# COVERAGE
coverage: test-verilator
	$(PYTHON) dv/coverage.py $(DV_VLT_DIR)/coverage.dat --waivers dv/coverage_waivers.txt

# FORMAL
formal: formal-allocator

clean:
	rm -rf $(BUILD)
