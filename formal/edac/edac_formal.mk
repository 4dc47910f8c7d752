# SETTINGS
# The defaults are those of formal/formal.mk, so the file also runs on its own.
FORMAL_BUILD ?= $(or $(BUILD),build)/formal
FORMAL_JOBS ?= 1
FORMAL_LIMIT ?= 290
SBY ?= sby

FORMAL_EDAC_ROOT := $(abspath .)
FORMAL_EDAC_TASKS := code data1 data2 order1 order2 wb1 wb2
FORMAL_EDAC_RTL := rtl/wwk_pkg.sv rtl/wwk_hsiao_pkg.sv rtl/wwk_secded_pkg.sv rtl/wwk_edac_pkg.sv \
	rtl/wwk_tmr_reg.sv rtl/wwk_parity_reg.sv rtl/wwk_apb_slave.sv rtl/wwk_reg_disagree.sv rtl/wwk_reg_counters.sv \
	rtl/wwk_reg_irq.sv $(wildcard rtl/wwk_edac_*.sv) rtl/wwk_edac.sv
FORMAL_EDAC_SOURCES := formal/edac/wwk_edac.sby formal/edac/wwk_edac_formal.sv formal/edac/wwk_edac_check.sv \
	formal/edac/wwk_edac_ram.sv formal/edac/wwk_edac_code_formal.sv $(FORMAL_EDAC_RTL)

.PHONY: formal-edac formal-edac-tasks formal-edac-bugs formal-edac-bug-runs

# EDAC CONTROLLER
# Each task runs under a wall-clock limit. Anything but PASS in its status file, a limit
# reached or an undecided proof included, fails the target.
$(FORMAL_BUILD)/edac_%/status: $(FORMAL_EDAC_SOURCES)
	@mkdir -p $(FORMAL_BUILD)
	@start=$$(date +%s); cd formal/edac && TMPDIR=/tmp timeout $(FORMAL_LIMIT) \
		$(SBY) -f -d $(FORMAL_EDAC_ROOT)/$(FORMAL_BUILD)/edac_$* wwk_edac.sby $* \
		> $(FORMAL_EDAC_ROOT)/$(FORMAL_BUILD)/edac_$*.log 2>&1; \
		echo "edac $*: exit $$?, $$(( $$(date +%s) - $$start )) s"
	@test -f $@ || echo "NO STATUS" > $@

formal-edac-tasks: $(foreach task,$(FORMAL_EDAC_TASKS),$(FORMAL_BUILD)/edac_$(task)/status)

formal-edac:
	@rm -rf $(foreach task,$(FORMAL_EDAC_TASKS),$(FORMAL_BUILD)/edac_$(task))
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j$(FORMAL_JOBS) formal-edac-tasks
	@failed=0; for task in $(FORMAL_EDAC_TASKS); do \
		result=$$(cat $(FORMAL_BUILD)/edac_$$task/status); \
		echo "edac $$task: $$result"; \
		[ "$${result%% *}" = PASS ] || failed=1; \
	done; exit $$failed

# DELIBERATE BUGS
# Each patch names the RTL file it changes and the task that must catch it. The file is copied
# to the build folder and patched there, the task reads the copy in place of the original, and
# it must then fail. The properties that failed first are printed.
FORMAL_EDAC_BUGS := $(basename $(notdir $(wildcard formal/edac/bugs/*.patch)))

$(FORMAL_BUILD)/edac_bug_%/status: formal/edac/bugs/%.patch $(FORMAL_EDAC_SOURCES)
	@rm -rf $(FORMAL_BUILD)/edac_bug_$*.src && mkdir -p $(FORMAL_BUILD)/edac_bug_$*.src
	@target=$$(sed -n 's|^--- \([a-z_]*\.sv\).*|\1|p' $< | head -1); \
		cp rtl/$$target $(FORMAL_BUILD)/edac_bug_$*.src/ \
		&& patch -s $(FORMAL_BUILD)/edac_bug_$*.src/$$target $< \
		&& sed -e "s|^\.\./\.\./rtl/$$target$$|$(FORMAL_EDAC_ROOT)/$(FORMAL_BUILD)/edac_bug_$*.src/$$target|" \
		-e 's|^\.\./\.\./|$(FORMAL_EDAC_ROOT)/|' -e 's|^wwk_edac_|$(FORMAL_EDAC_ROOT)/formal/edac/wwk_edac_|' \
		formal/edac/wwk_edac.sby > $(FORMAL_BUILD)/edac_bug_$*.src/bug.sby
	@start=$$(date +%s); cd $(FORMAL_BUILD)/edac_bug_$*.src && TMPDIR=/tmp timeout $(FORMAL_LIMIT) \
		$(SBY) -f -d $(FORMAL_EDAC_ROOT)/$(FORMAL_BUILD)/edac_bug_$* bug.sby $$(sed -n 's/^task: //p' $(FORMAL_EDAC_ROOT)/$<) \
		> $(FORMAL_EDAC_ROOT)/$(FORMAL_BUILD)/edac_bug_$*.log 2>&1; \
		echo "edac bug $*: exit $$?, $$(( $$(date +%s) - $$start )) s"
	@test -f $@ || echo "NO STATUS" > $@

formal-edac-bug-runs: $(foreach bug,$(FORMAL_EDAC_BUGS),$(FORMAL_BUILD)/edac_bug_$(bug)/status)

formal-edac-bugs:
	@rm -rf $(foreach bug,$(FORMAL_EDAC_BUGS),$(FORMAL_BUILD)/edac_bug_$(bug) $(FORMAL_BUILD)/edac_bug_$(bug).src)
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j$(FORMAL_JOBS) formal-edac-bug-runs
	@failed=0; for bug in $(FORMAL_EDAC_BUGS); do \
		result=$$(cat $(FORMAL_BUILD)/edac_bug_$$bug/status); \
		names=$$(sed -n 's/.*failed assertion [^ ]*\.\([a-z_]*\)_p .*/\1/p' $(FORMAL_BUILD)/edac_bug_$$bug.log | sort -u | tr '\n' ' '); \
		echo "edac bug $$bug: $${result%% *}, $$names"; \
		[ "$${result%% *}" = FAIL ] || failed=1; \
	done; exit $$failed
