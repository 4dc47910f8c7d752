# SETTINGS
PNR_DIR ?= build-pnr
PNR_DN_DIR ?= build-pnr-dn
PNR_EDAC_DIR ?= build-pnr-edac
PNR_BLOCKS ?= router dn edac
PNR_CORES ?= 4
PNR_CONFIG := syn/pnr/config.mk
PNR_HOOKS := syn/pnr/final_reports.tcl
LAYOUT_EXE ?= $(shell command -v laypnr)
EQUIV ?= eqcheck
EQUIV_BUDGET ?= 3600

# BLOCKS
# Each block has its own folder, and its targets end in its suffix (pnr-layout-dn).
PNR_ALL := router dn edac
PNR_DIR_router = $(PNR_DIR)
PNR_DIR_dn = $(PNR_DN_DIR)
PNR_DIR_edac = $(PNR_EDAC_DIR)
PNR_SUFFIX_router :=
PNR_SUFFIX_dn := -dn
PNR_SUFFIX_edac := -edac
PNR_TOP_router := $(TOP)
PNR_TOP_dn := $(DUAL_NET_TOP)
PNR_TOP_edac := $(EDAC_RTL_TOP)
PNR_LIST_router := $(RTL_F)
PNR_LIST_dn := $(DUAL_NET_F)
PNR_LIST_edac := $(EDAC_F)
PNR_FILES_router := $(RTL_FILES)
PNR_FILES_dn := $(DUAL_NET_FILES)
PNR_FILES_edac := $(EDAC_FILES)
PNR_SDC_router := $(SYNTH_SDC)
PNR_SDC_dn := $(SYNTH_DN_SDC)
PNR_SDC_edac := $(SYNTH_EDAC_SDC)
PNR_MACROS_router := 1
PNR_MACROS_dn := 2
PNR_MACROS_edac := 2

# Block of a path inside a block's folder, and that block's files
pnr_block = $(strip $(foreach block,$(PNR_ALL),$(if $(filter $(PNR_DIR_$(block))/%,$(1)),$(block))))
pnr_base = $(PNR_DIR_$(1))/flow/$(2)/asap7/$(PNR_TOP_$(1))/base
pnr_routed = $(call pnr_base,$(1),results)/6_final.v

# Every file target inside a block's folder knows its block.
$(foreach block,$(PNR_ALL),$(eval $(PNR_DIR_$(block))/%: PNR_BLOCK := $(block)))
pnr_folder = $(PNR_DIR_$(PNR_BLOCK))

pnr_unknown := $(filter-out $(PNR_ALL),$(PNR_BLOCKS))
ifneq ($(pnr_unknown),)
$(error PNR_BLOCKS names $(pnr_unknown), not one of $(PNR_ALL))
endif

PNR_SNAPSHOTS := $(foreach block,$(PNR_ALL),$(PNR_DIR_$(block))/rtl/files.f)
PNR_NETLISTS := $(foreach block,$(PNR_ALL),$(PNR_DIR_$(block))/syn/netlist.v)
PNR_ROUTED_ALL := $(foreach block,$(PNR_ALL),$(call pnr_routed,$(block)))
PNR_LAYOUT_REPORTS := $(foreach block,$(PNR_ALL),$(PNR_DIR_$(block))/layout.txt)
PNR_VERDICTS := $(foreach block,$(PNR_ALL),$(PNR_DIR_$(block))/equiv/verdict.txt)

# Gate-level runs: the kit's RVT cell models, empty models of the physical cells, and a
# behavioral model of each RAM macro
GL_CELL_DIR := $(ASAP7_PLATFORM)/verilog/stdcell
GL_CELL_MODELS = $(sort $(wildcard $(GL_CELL_DIR)/*_RVT_*.v)) $(GL_CELL_DIR)/empty.v
GL_SIM_OPTS = --timescale-override 1ns/1ps -nospecify --threads $(PNR_CORES)

.PHONY: pnr pnr-force $(foreach block,$(PNR_ALL),$(addsuffix $(PNR_SUFFIX_$(block)),pnr-layout pnr-equiv pnr-gl))

$(foreach block,$(PNR_ALL),$(eval pnr-layout$(PNR_SUFFIX_$(block)): $(PNR_DIR_$(block))/layout.txt))
$(foreach block,$(PNR_ALL),$(eval pnr-equiv$(PNR_SUFFIX_$(block)): $(PNR_DIR_$(block))/equiv/verdict.txt))

# LAYOUT SIGN-OFF
# The blocks run one after the other, to stay within PNR_CORES. Within a block every step runs
# even where another fails, so that one run gives every figure.
pnr:
	@rm -f $(foreach block,$(PNR_BLOCKS),$(PNR_DIR_$(block))/layout.txt \
	  $(PNR_DIR_$(block))/equiv/verdict.txt $(PNR_DIR_$(block))/gl/results.txt)
	@status=0; \
	$(foreach block,$(PNR_BLOCKS),start=$$(date +%s); \
	  $(MAKE) --no-print-directory -k -j 2 $(addsuffix $(PNR_SUFFIX_$(block)),pnr-layout pnr-equiv pnr-gl) \
	  || status=1; seconds=$$(( $$(date +%s) - start )); mkdir -p $(PNR_DIR_$(block)); \
	  echo "run time $$(( seconds / 60 )) min $$(( seconds % 60 )) s on $(PNR_CORES) cores" > $(PNR_DIR_$(block))/time.txt;) \
	$(foreach block,$(PNR_BLOCKS),echo; echo "==== $(PNR_TOP_$(block)) in $(PNR_DIR_$(block))"; \
	  cat $(PNR_DIR_$(block))/time.txt; \
	  echo "== layout"; cat $(PNR_DIR_$(block))/layout.txt 2>/dev/null || echo "no layout report"; \
	  echo "== equivalence"; cat $(PNR_DIR_$(block))/equiv/verdict.txt 2>/dev/null || echo "no equivalence verdict"; \
	  echo "== gate level"; cat $(PNR_DIR_$(block))/gl/results.txt 2>/dev/null || echo "no gate-level results";) \
	exit $$status

# RTL SNAPSHOT
# Synthesis, the reference of the equivalence check and the gate-level bench read one copy of
# the RTL, so that edits during a run cannot pair a netlist with other sources.
$(PNR_SNAPSHOTS): %/rtl/files.f: $$(PNR_LIST_$$(call pnr_block,$$@)) $$(PNR_FILES_$$(call pnr_block,$$@))
	@rm -rf $(@D) && mkdir -p $(@D)
	@cp $(PNR_FILES_$(PNR_BLOCK)) $(@D)/
	@printf '%s\n' $(addprefix $(@D)/,$(notdir $(PNR_FILES_$(PNR_BLOCK)))) > $@
	@{ git log -1 --format='%h %s' && git diff --stat -- rtl \
	  && echo "snapshot sha256 $$(cat $$(cat $@) | sha256sum | cut -c1-16)"; } > $*/tree.txt 2>&1 || true
	@cat $*/tree.txt

# SYNTHESIS FOR LAYOUT
# The stages guide the equivalence check. The log is searched for SDC messages, because a
# constraint that fails or matches nothing is only a warning (SDC-002).
$(PNR_NETLISTS): %/syn/netlist.v: %/rtl/files.f $$(PNR_SDC_$$(call pnr_block,$$@)) $(SYNTH_LIBS)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(SYNTH) --top $(PNR_TOP_$(PNR_BLOCK)) $(addprefix --lib ,$(SYNTH_LIBS)) \
	  $(foreach cell,$(SYNTH_DONT_USE),--dont-use '$(cell)') --sdc $(PNR_SDC_$(PNR_BLOCK)) \
	  --same-polarity --reset rst_ni --threads $(PNR_CORES) --stages $(@D)/stages \
	  --stat $(@D)/cells.txt -o $(@D)/synth.v -D SYNTHESIS -f $< > $(@D)/synth.log 2>&1 \
	  || { tail -n 40 $(@D)/synth.log; exit 1; }
	@if grep '\[SDC-' $(@D)/synth.log; then exit 1; fi
	@mv $(@D)/synth.v $@

# PLACE AND ROUTE
# The stock flow runs in its own make, without this make's flags and variables. The block's
# top and constraints reach the configuration as PNR_TOP and PNR_SDC.
$(PNR_ROUTED_ALL): $$(PNR_DIR_$$(call pnr_block,$$@))/syn/netlist.v $(PNR_CONFIG) $(PNR_HOOKS) \
  $$(PNR_SDC_$$(call pnr_block,$$@))
	@test -f "$(FLOW_HOME)/Makefile" || { echo "no OpenROAD-flow-scripts at FLOW_HOME='$(FLOW_HOME)'"; exit 1; }
	@test -x "$(LAYOUT_EXE)" || { echo "no router tool at LAYOUT_EXE='$(LAYOUT_EXE)'"; exit 1; }
	@rm -rf $(pnr_folder)/flow && mkdir -p $(pnr_folder)/flow
	@echo "layout of $(PNR_TOP_$(PNR_BLOCK)) on $(PNR_CORES) cores, log in $(pnr_folder)/flow/flow.log"
	cd $(pnr_folder)/flow && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) WORK_HOME=$(abspath $(pnr_folder)/flow) \
	  PNR_TOP=$(PNR_TOP_$(PNR_BLOCK)) PNR_SDC=$(abspath $(PNR_SDC_$(PNR_BLOCK))) \
	  OPENROAD_EXE=$(LAYOUT_EXE) SYNTH_NETLIST_FILES=$(abspath $<) \
	  NUM_CORES=$(PNR_CORES) finish > flow.log 2>&1 || { tail -n 40 flow.log; exit 1; }

# REPORT CHECKS
$(PNR_LAYOUT_REPORTS): %/layout.txt: $$(call pnr_routed,$$(call pnr_block,$$@)) syn/pnr/check.py pnr-force
	$(PYTHON) syn/pnr/check.py --reports $(call pnr_base,$(PNR_BLOCK),reports) \
	  --logs $(call pnr_base,$(PNR_BLOCK),logs) --macros $(PNR_MACROS_$(PNR_BLOCK)) --out $@

# EQUIVALENCE OF THE ROUTED NETLIST
# The checker refuses inputs in its working folder and paths through links, so the reference,
# netlist and stages are copied one folder below it.
$(PNR_VERDICTS): %/equiv/verdict.txt: $$(call pnr_routed,$$(call pnr_block,$$@)) pnr-force
	@rm -rf $(@D) && mkdir -p $(@D)/in
	$(SYNTH) ref --top $(PNR_TOP_$(PNR_BLOCK)) $(addprefix --lib ,$(SYNTH_LIBS)) -o $(@D)/in/ref.v \
	  --findings $(@D)/findings.txt -D SYNTHESIS -f $*/rtl/files.f > $(@D)/ref.log 2>&1 \
	  || { tail -n 40 $(@D)/ref.log; exit 1; }
	@cp $< $(@D)/in/routed.v
	@cp -r $*/syn/stages $(@D)/in/stages
	@{ echo "input_paths: ['in/ref.v', 'in/routed.v']"; \
	  echo "verilog_design1_top: '$(PNR_TOP_$(PNR_BLOCK))'"; \
	  echo "verilog_design2_top: '$(PNR_TOP_$(PNR_BLOCK))'"; \
	  libs=; for lib in $(abspath $(SYNTH_LIBS)); do libs="$$libs$${libs:+, }'$$lib'"; done; \
	  echo "liberty_files: [$$libs]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk_i']"; \
	  echo "hints: ['in/stages']"; \
	  echo "threads: $(PNR_CORES)"; \
	  echo "budget_wall_s: $(EQUIV_BUDGET)"; \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'equiv.log'"; } > $(@D)/job.yaml
	@cd $(@D) && $(EQUIV) --config job.yaml > run.log 2>&1; status=$$?; \
	  verdict=$$(grep -o 'Verdict: [A-Z-]* (exit [0-9]*)' run.log | tail -n 1); \
	  echo "routed netlist against the RTL: exit $$status, $${verdict:-no verdict}" > verdict.txt; \
	  cat verdict.txt; test $$status -eq 0

# GATE-LEVEL TESTS
# Each block's synthesized netlist of the default build runs in the testbench of its suite,
# from unknown flops: no two-state start. The table gives the test modules, the RAM model, the
# packages taken from the snapshot, the testbench files and the suite's cocotb environment.
# The EDAC harness is taken without the checker that the RTL runs bind into the controller's
# units, because the flat netlist keeps none of them.
PNR_GL_TESTS_router := test_path test_gl_reset
PNR_GL_TESTS_dn := test_dn_gl_receive test_dn_gl_reset
PNR_GL_TESTS_edac := test_edac_gl_traffic test_edac_gl_reset
PNR_GL_RAM_router := dv/gl/fakeram7_256x32.sv
PNR_GL_RAM_dn := dv/gl/fakeram7_256x32.sv
PNR_GL_RAM_edac := dv/gl/fakeram7_2048x39.sv
PNR_GL_PACKAGES_router := wwk_pkg.sv
PNR_GL_PACKAGES_dn := wwk_pkg.sv wwk_dn_pkg.sv
PNR_GL_PACKAGES_edac := wwk_pkg.sv wwk_edac_pkg.sv
PNR_GL_BENCH_router = dv/tb/wwk_tb.sv
PNR_GL_BENCH_dn = dv/dn/tb/wwk_dn_tb.sv
PNR_GL_BENCH_edac = $(EDAC_DIR)/tb/wwk_edac_cover.sv $(EDAC_DIR)/tb/wwk_edac_tb.sv
PNR_GL_TOP_router = $(DV_TOP)
PNR_GL_TOP_dn = $(DN_TOP)
PNR_GL_TOP_edac = $(EDAC_TOP)
PNR_GL_SEED_router = $(DV_SEED)
PNR_GL_SEED_dn = $(DN_SEED)
PNR_GL_SEED_edac = $(EDAC_SEED)
PNR_GL_ENV_router := dv_env
PNR_GL_ENV_dn := dn_env
PNR_GL_ENV_edac := edac_env
PNR_GL_PATH_router = dv/gl dv dv/env dv/tests
PNR_GL_PATH_dn = dv/gl $(DN_DIR)/env $(DN_DIR)/model dv/env
PNR_GL_PATH_edac = dv/gl $(EDAC_DIR)/env $(EDAC_DIR)/model dv/env
PNR_GL_KNOWN_router = dv/known_failures.txt
PNR_GL_KNOWN_dn = $(DN_DIR)/known_failures.txt
PNR_GL_KNOWN_edac = $(EDAC_DIR)/known_failures.txt

# The interface's netlist holds the default configuration, so its testbench instantiates it
# without parameters under WWK_DN_NETLIST, and the environment then models the default build.
PNR_GL_DEFINES_router :=
PNR_GL_DEFINES_dn := WWK_DN_NETLIST
PNR_GL_DEFINES_edac :=

PNR_GL_LISTS := $(foreach block,$(PNR_ALL),$(PNR_DIR_$(block))/gl/sources.f)
PNR_GL_TARGETS := $(foreach block,$(PNR_ALL),pnr-gl$(PNR_SUFFIX_$(block)))
$(foreach block,$(PNR_ALL),$(eval pnr-gl$(PNR_SUFFIX_$(block)): PNR_BLOCK := $(block)))
$(foreach block,$(PNR_ALL),$(eval pnr-gl$(PNR_SUFFIX_$(block)): $(PNR_DIR_$(block))/gl/sources.f))

pnr_space := $(subst ,, )
pnr_gl_dir = $(pnr_folder)/gl
pnr_gl_path = $(subst $(pnr_space),:,$(strip $(addprefix $(CURDIR)/,$(PNR_GL_PATH_$(PNR_BLOCK)))))

$(PNR_GL_LISTS): %/gl/sources.f: %/syn/netlist.v %/rtl/files.f $$(PNR_GL_RAM_$$(call pnr_block,$$@)) \
  $$(PNR_GL_BENCH_$$(call pnr_block,$$@))
	@mkdir -p $(@D)
	@printf '%s\n' $(abspath $(GL_CELL_MODELS) $< $(PNR_GL_RAM_$(PNR_BLOCK)) \
	  $(addprefix $*/rtl/,$(PNR_GL_PACKAGES_$(PNR_BLOCK))) $(PNR_GL_BENCH_$(PNR_BLOCK))) > $@

# The modules of a block run at once. PYTHONPATH and DV_DEFINES after the suite's environment
# replace its own, to add dv/gl and to name the netlist's defines.
$(PNR_GL_TARGETS):
	@test -n "$(GL_CELL_MODELS)" && test -f $(GL_CELL_DIR)/empty.v || { echo "no cell models in $(GL_CELL_DIR)"; exit 1; }
	@rm -f $(pnr_gl_dir)/results.txt
	@for test in $(PNR_GL_TESTS_$(PNR_BLOCK)); do \
	  rm -rf $(pnr_gl_dir)/$$test && mkdir -p $(pnr_gl_dir)/$$test && echo "gate level: $$test"; \
	  (cd $(pnr_gl_dir)/$$test && start=$$(date +%s) && $(call $(PNR_GL_ENV_$(PNR_BLOCK)),$$test) \
	    PYTHONPATH=$(pnr_gl_path) DV_DEFINES='$(PNR_GL_DEFINES_$(PNR_BLOCK))' \
	    $(call sim_cocotb,$(abspath $(pnr_gl_dir)/sources.f),$(PNR_GL_TOP_$(PNR_BLOCK)),$(PNR_GL_SEED_$(PNR_BLOCK)),$(GL_SIM_OPTS),$(PNR_GL_DEFINES_$(PNR_BLOCK))) \
	    > sim.log 2>&1; echo $$? > exit_status; echo "gate level: $$test took $$(( $$(date +%s) - $$start )) s") & \
	done; wait
	@$(PYTHON) dv/results.py --known $(PNR_GL_KNOWN_$(PNR_BLOCK)) $(addprefix $(pnr_gl_dir)/,$(PNR_GL_TESTS_$(PNR_BLOCK))) \
	  > $(pnr_gl_dir)/results.txt; status=$$?; cat $(pnr_gl_dir)/results.txt; exit $$status
