# Wewak-RTR router

BUILD ?= build
RTL_F := rtl/wwk_router.f
TOP := wwk_router
PYTHON ?= python3

# Four shipped builds of the router: default, TMR removed, time-codes removed, both removed
BUILDS := default notmr notc notmr_notc
DEFINES_default :=
DEFINES_notmr := WWK_TMR_OFF
DEFINES_notc := WWK_TIMECODE_OFF
DEFINES_notmr_notc := WWK_TMR_OFF WWK_TIMECODE_OFF

# Two shipped builds of the dual-network interface: default and TMR removed
DUAL_NET_TOP := wwk_dual_net
DUAL_NET_F := rtl/wwk_dual_net.f
DUAL_NET_BUILDS := dn dn_notmr
DEFINES_dn :=
DEFINES_dn_notmr := WWK_TMR_OFF
DUAL_NET_FILES := $(shell cat $(DUAL_NET_F))

# Two shipped builds of the payload EDAC controller: default and TMR removed
EDAC_RTL_TOP := wwk_edac
EDAC_F := rtl/wwk_edac.f
EDAC_BUILDS := edac edac_notmr
DEFINES_edac :=
DEFINES_edac_notmr := WWK_TMR_OFF
EDAC_FILES := $(shell cat $(EDAC_F))

RTL_FILES := $(shell cat $(RTL_F))

# Only the layout configuration times the reset, so synthesis never sees this from the shell.
unexport WWK_TIME_RESET

# Prerequisites that depend on the build name are expanded a second time.
.SECONDEXPANSION:

include tools/tools.mk
include dv/dv.mk
include dv/unit/allocator/allocator.mk
include dv/unit/route_table/route_table.mk
include dv/unit/secded/secded.mk
include formal/formal.mk
include dv/mutants/mutants.mk
include formal/murphi/model.mk
include dv/dn/dn.mk
include dv/dn/sys/sys.mk
include dv/edac/edac.mk

.PHONY: all ci lint lint-verilator lint-slang lint-format elab test test-units test-model coverage formal clean

all: ci

ci: lint elab test coverage formal mutants

# Protocol models of the dual-network interface and the EDAC pipeline, outside CI: make model

# LINT
lint: lint-verilator lint-slang lint-format

lint-verilator: $(addprefix $(BUILD)/lint/verilator-,$(BUILDS) $(DUAL_NET_BUILDS) $(EDAC_BUILDS))
lint-slang: $(addprefix $(BUILD)/lint/slang-,$(BUILDS) $(DUAL_NET_BUILDS) $(EDAC_BUILDS))

# Each shipped build has its own file list, which sets the build's defines.
build_list = $(if $(filter default,$(1)),$(RTL_F),$(if $(filter dn,$(1)),$(DUAL_NET_F),\
	$(if $(filter dn_%,$(1)),rtl/wwk_dual_net_$(1:dn_%=%).f,$(if $(filter edac,$(1)),$(EDAC_F),\
	$(if $(filter edac_%,$(1)),rtl/wwk_edac_$(1:edac_%=%).f,rtl/wwk_router_$(1).f)))))
build_top = $(if $(filter dn%,$(1)),$(DUAL_NET_TOP),$(if $(filter edac%,$(1)),$(EDAC_RTL_TOP),$(TOP)))
build_files = $(if $(filter dn%,$(1)),$(DUAL_NET_FILES),\
	$(if $(filter edac%,$(1)),$(EDAC_FILES),$(RTL_FILES)))

$(BUILD)/lint/verilator-%: $$(call build_files,$$*) rtl/lint.vlt
	@mkdir -p $(dir $@)
	verilator --lint-only -Wall --top-module $(call build_top,$*) rtl/lint.vlt -f $(call build_list,$*)
	@touch $@

$(BUILD)/lint/slang-%: $$(call build_files,$$*)
	@mkdir -p $(dir $@)
	slang --top $(call build_top,$*) -Wextra -Werror -f $(call build_list,$*)
	@touch $@

# FORMAT
# Every file of every shipped list is compared with the formatter's output, and no file is
# rewritten. The formatter's own check mode is not used because it exits 0 on a syntax error
# or a missing file.
VERIBLE_FORMAT ?= verible-verilog-format
FORMAT_FLAGS := rtl/.verible-format
FORMAT_LISTS := $(wildcard rtl/*.f)
FORMAT_FILES := $(sort $(filter %.sv %.v,$(shell sed -e 's/\#.*//' -e 's|//.*||' $(FORMAT_LISTS))))

lint-format: $(BUILD)/lint/format

$(BUILD)/lint/format: $(FORMAT_LISTS) $(FORMAT_FILES) $(FORMAT_FLAGS)
	@test -n "$(FORMAT_FILES)" || { echo "no RTL files in $(FORMAT_LISTS)"; exit 1; }
	@rm -rf $@.out && mkdir -p $@.out
	@status=0; for file in $(FORMAT_FILES); do \
	  out=$@.out/$$(basename $$file); \
	  if ! $(VERIBLE_FORMAT) --flagfile=$(FORMAT_FLAGS) --failsafe_success=false $$file > $$out; then \
	    echo "$$file: the formatter failed"; status=1; \
	  elif ! cmp -s $$file $$out; then \
	    echo "$$file: not formatted, $$(diff $$file $$out | grep -c '^>') lines differ"; status=1; \
	  fi; \
	done; \
	if [ $$status -ne 0 ]; then \
	  echo "format in place with: $(VERIBLE_FORMAT) --flagfile=$(FORMAT_FLAGS) --inplace FILES"; exit 1; \
	fi
	@echo "$(words $(FORMAT_FILES)) RTL files formatted"
	@touch $@

# ELABORATION
elab: $(addprefix $(BUILD)/elab/,$(BUILDS) $(DUAL_NET_BUILDS) $(EDAC_BUILDS))

# TESTS
test: test-top test-notmr test-notc test-units test-model test-dn test-dn-notmr test-dn-small test-dn-model test-dn-sys test-edac test-edac-notmr test-edac-model synth

test-units: alloc-test table-test secded-test

test-model:
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/model

# COVERAGE
coverage: test-verilator test-dn-verilator test-edac-verilator
	$(PYTHON) dv/coverage.py $(DV_VLT_DIR)/coverage.dat --waivers dv/coverage_waivers.txt

# FORMAL
formal: formal-allocator formal-dn-filter formal-edac

clean:
	rm -rf $(BUILD)
