# SETTINGS
PNR_DIR ?= build-pnr
PNR_CORES ?= 4
PNR_CONFIG := syn/pnr/config.mk
PNR_HOOKS := syn/pnr/final_reports.tcl
LAYOUT_EXE ?= $(shell command -v laypnr)
EQUIV ?= eqcheck
EQUIV_BUDGET ?= 3600

PNR_RTL_DIR := $(PNR_DIR)/rtl
PNR_RTL_F := $(PNR_RTL_DIR)/files.f
PNR_SYNTH_DIR := $(PNR_DIR)/syn
PNR_FLOW_DIR := $(PNR_DIR)/flow
PNR_EQUIV_DIR := $(PNR_DIR)/equiv
PNR_GL_DIR := $(PNR_DIR)/gl
PNR_NETLIST := $(PNR_SYNTH_DIR)/netlist.v
PNR_RESULTS = $(PNR_FLOW_DIR)/results/asap7/$(TOP)/base
PNR_REPORTS = $(PNR_FLOW_DIR)/reports/asap7/$(TOP)/base
PNR_LOGS = $(PNR_FLOW_DIR)/logs/asap7/$(TOP)/base
PNR_ROUTED = $(PNR_RESULTS)/6_final.v

# Gate-level runs: the kit's RVT cell models, empty models of the physical cells, and a
# behavioral model of the RAM macro
GL_CELL_DIR := $(ASAP7_PLATFORM)/verilog/stdcell
GL_CELL_MODELS = $(sort $(wildcard $(GL_CELL_DIR)/*_RVT_*.v)) $(GL_CELL_DIR)/empty.v
GL_TESTS := test_path test_gl_reset
GL_SIM_OPTS = --timescale-override 1ns/1ps -nospecify --threads $(PNR_CORES)

.PHONY: pnr pnr-layout pnr-equiv pnr-gl

# LAYOUT SIGN-OFF
# Each step runs even where another fails, so that one run gives every figure.
pnr:
	@rm -f $(PNR_DIR)/layout.txt $(PNR_EQUIV_DIR)/verdict.txt $(PNR_GL_DIR)/results.txt
	@status=0; $(MAKE) --no-print-directory -k -j 2 pnr-layout pnr-equiv pnr-gl || status=1; \
	  echo; echo "== layout"; cat $(PNR_DIR)/layout.txt 2>/dev/null || echo "no layout report"; \
	  echo "== equivalence"; cat $(PNR_EQUIV_DIR)/verdict.txt 2>/dev/null || echo "no equivalence verdict"; \
	  echo "== gate level"; cat $(PNR_GL_DIR)/results.txt 2>/dev/null || echo "no gate-level results"; \
	  exit $$status

# RTL SNAPSHOT
# Synthesis, the reference of the equivalence check and the gate-level bench read one copy of
# the RTL, so that edits during a run cannot pair a netlist with other sources.
$(PNR_RTL_F): $(RTL_F) $(RTL_FILES)
	@rm -rf $(@D) && mkdir -p $(@D)
	@cp $(RTL_FILES) $(@D)/
	@printf '%s\n' $(addprefix $(@D)/,$(notdir $(RTL_FILES))) > $@
	@{ git log -1 --format='%h %s' && git diff --stat -- rtl \
	  && echo "snapshot sha256 $$(cat $$(cat $@) | sha256sum | cut -c1-16)"; } > $(PNR_DIR)/tree.txt 2>&1 || true
	@cat $(PNR_DIR)/tree.txt

# SYNTHESIS FOR LAYOUT
# The stages guide the equivalence check. The log is searched for SDC messages, because a
# constraint that fails or matches nothing is only a warning (SDC-002).
$(PNR_NETLIST): $(PNR_RTL_F) $(SYNTH_INPUTS)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(SYNTH) --top $(TOP) $(addprefix --lib ,$(SYNTH_LIBS)) $(foreach cell,$(SYNTH_DONT_USE),--dont-use '$(cell)') \
	  --sdc $(SYNTH_SDC) --same-polarity --reset rst_ni --threads $(PNR_CORES) --stages $(@D)/stages \
	  --stat $(@D)/cells.txt -o $(@D)/synth.v -D SYNTHESIS -f $(PNR_RTL_F) > $(@D)/synth.log 2>&1 \
	  || { tail -n 40 $(@D)/synth.log; exit 1; }
	@if grep '\[SDC-' $(@D)/synth.log; then exit 1; fi
	@mv $(@D)/synth.v $@

# PLACE AND ROUTE
# The stock flow runs in its own make, without this make's flags and variables.
$(PNR_ROUTED): $(PNR_NETLIST) $(PNR_CONFIG) $(PNR_HOOKS) $(SYNTH_SDC)
	@test -f "$(FLOW_HOME)/Makefile" || { echo "no OpenROAD-flow-scripts at FLOW_HOME='$(FLOW_HOME)'"; exit 1; }
	@test -x "$(LAYOUT_EXE)" || { echo "no router tool at LAYOUT_EXE='$(LAYOUT_EXE)'"; exit 1; }
	@rm -rf $(PNR_FLOW_DIR) && mkdir -p $(PNR_FLOW_DIR)
	@echo "layout of $(TOP) on $(PNR_CORES) cores, log in $(PNR_FLOW_DIR)/flow.log"
	cd $(PNR_FLOW_DIR) && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) WORK_HOME=$(abspath $(PNR_FLOW_DIR)) \
	  OPENROAD_EXE=$(LAYOUT_EXE) SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST)) NUM_CORES=$(PNR_CORES) \
	  finish > flow.log 2>&1 || { tail -n 40 flow.log; exit 1; }

pnr-layout: $(PNR_ROUTED)
	$(PYTHON) syn/pnr/check.py --reports $(PNR_REPORTS) --logs $(PNR_LOGS) --out $(PNR_DIR)/layout.txt

# EQUIVALENCE OF THE ROUTED NETLIST
# The checker refuses inputs in its working folder and paths through links, so the reference,
# netlist and stages are copied one folder below it.
pnr-equiv: $(PNR_ROUTED)
	@rm -rf $(PNR_EQUIV_DIR) && mkdir -p $(PNR_EQUIV_DIR)/in
	$(SYNTH) ref --top $(TOP) $(addprefix --lib ,$(SYNTH_LIBS)) -o $(PNR_EQUIV_DIR)/in/ref.v \
	  --findings $(PNR_EQUIV_DIR)/findings.txt -D SYNTHESIS -f $(PNR_RTL_F) > $(PNR_EQUIV_DIR)/ref.log 2>&1 \
	  || { tail -n 40 $(PNR_EQUIV_DIR)/ref.log; exit 1; }
	@cp $(PNR_ROUTED) $(PNR_EQUIV_DIR)/in/routed.v
	@cp -r $(PNR_SYNTH_DIR)/stages $(PNR_EQUIV_DIR)/in/stages
	@{ echo "input_paths: ['in/ref.v', 'in/routed.v']"; \
	  echo "verilog_design1_top: '$(TOP)'"; \
	  echo "verilog_design2_top: '$(TOP)'"; \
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
	  echo "log_file: 'equiv.log'"; } > $(PNR_EQUIV_DIR)/job.yaml
	@cd $(PNR_EQUIV_DIR) && $(EQUIV) --config job.yaml > run.log 2>&1; status=$$?; \
	  verdict=$$(grep -o 'Verdict: [A-Z-]* (exit [0-9]*)' run.log | tail -n 1); \
	  echo "routed netlist against the RTL: exit $$status, $${verdict:-no verdict}" > verdict.txt; \
	  cat verdict.txt; test $$status -eq 0

# GATE-LEVEL TESTS
# The synthesized netlist of the default build runs from unknown flops: no two-state start.
$(PNR_GL_DIR)/sources.f: $(PNR_NETLIST) dv/gl/fakeram7_256x32.sv dv/tb/wwk_tb.sv
	@mkdir -p $(@D)
	@printf '%s\n' $(abspath $(GL_CELL_MODELS) $(PNR_NETLIST) dv/gl/fakeram7_256x32.sv $(PNR_RTL_DIR)/wwk_pkg.sv \
	  dv/tb/wwk_tb.sv) > $@

pnr-gl: $(PNR_GL_DIR)/sources.f
	@test -n "$(GL_CELL_MODELS)" && test -f $(GL_CELL_DIR)/empty.v || { echo "no cell models in $(GL_CELL_DIR)"; exit 1; }
	@for test in $(GL_TESTS); do \
	  rm -rf $(PNR_GL_DIR)/$$test && mkdir -p $(PNR_GL_DIR)/$$test && echo "gate level: $$test"; \
	  (cd $(PNR_GL_DIR)/$$test && $(call dv_env,$$test) PYTHONPATH=$(DV_ROOT)/dv/gl:$(DV_ROOT)/dv:$(DV_ROOT)/dv/env:$(DV_ROOT)/dv/tests \
	    $(call sim_cocotb,$(abspath $(PNR_GL_DIR)/sources.f),$(DV_TOP),$(DV_SEED),$(GL_SIM_OPTS),) > sim.log 2>&1; \
	    echo $$? > exit_status) & \
	done; wait
	@$(PYTHON) dv/results.py --known dv/known_failures.txt $(addprefix $(PNR_GL_DIR)/,$(GL_TESTS)) \
	  > $(PNR_GL_DIR)/results.txt; status=$$?; cat $(PNR_GL_DIR)/results.txt; exit $$status

# GATE-LEVEL TESTS OF THE INTERFACE
# The interface's netlist holds the default configuration, so the harness instantiates it
# without parameters under WWK_DN_NETLIST, and the environment then models the default build.
PNR_DN_DIR ?= build-pnr-dn
GL_DN_DIR = $(PNR_DN_DIR)/gl
GL_DN_RTL_DIR = $(PNR_DN_DIR)/rtl
GL_DN_NETLIST = $(PNR_DN_DIR)/syn/netlist.v
GL_DN_TESTS := test_dn_gl_receive test_dn_gl_reset
GL_DN_DEFINES := WWK_DN_NETLIST

.PHONY: pnr-gl-dn

$(GL_DN_DIR)/sources.f: $(GL_DN_NETLIST) $(GL_DN_RTL_DIR)/files.f dv/gl/fakeram7_256x32.sv dv/dn/tb/wwk_dn_tb.sv
	@mkdir -p $(@D)
	@printf '%s\n' $(abspath $(GL_CELL_MODELS) $(GL_DN_NETLIST) dv/gl/fakeram7_256x32.sv \
	  $(GL_DN_RTL_DIR)/wwk_pkg.sv $(GL_DN_RTL_DIR)/wwk_dn_pkg.sv dv/dn/tb/wwk_dn_tb.sv) > $@

# Both tests run at once. The second PYTHONPATH replaces the one of dn_env, to add dv/gl.
pnr-gl-dn: DN_DEFINES = $(GL_DN_DEFINES)
pnr-gl-dn: $(GL_DN_DIR)/sources.f
	@test -n "$(GL_CELL_MODELS)" && test -f $(GL_CELL_DIR)/empty.v || { echo "no cell models in $(GL_CELL_DIR)"; exit 1; }
	@rm -f $(GL_DN_DIR)/results.txt
	@for test in $(GL_DN_TESTS); do \
	  rm -rf $(GL_DN_DIR)/$$test && mkdir -p $(GL_DN_DIR)/$$test && echo "gate level: $$test"; \
	  (cd $(GL_DN_DIR)/$$test && start=$$(date +%s) && $(call dn_env,$$test) \
	    PYTHONPATH=$(DN_ROOT)/dv/gl:$(DN_ROOT)/$(DN_DIR)/env:$(DN_ROOT)/$(DN_DIR)/model:$(DN_ROOT)/dv/env \
	    $(call sim_cocotb,$(abspath $(GL_DN_DIR)/sources.f),$(DN_TOP),$(DN_SEED),$(GL_SIM_OPTS),$(GL_DN_DEFINES)) \
	    > sim.log 2>&1; echo $$? > exit_status; echo "gate level: $$test took $$(( $$(date +%s) - $$start )) s") & \
	done; wait
	@$(PYTHON) dv/results.py --known $(DN_DIR)/known_failures.txt $(addprefix $(GL_DN_DIR)/,$(GL_DN_TESTS)) \
	  > $(GL_DN_DIR)/results.txt; status=$$?; cat $(GL_DN_DIR)/results.txt; exit $$status
