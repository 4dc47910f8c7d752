# SETTINGS
FORMAL_BUILD ?= $(BUILD)/formal
FORMAL_JOBS ?= 1
FORMAL_LIMIT ?= 290
SBY ?= sby

FORMAL_ROOT := $(abspath .)
FORMAL_ALLOC_TASKS := own intake list select order progress aging count gap budget deadline bound count4 gap4 budget4 deadline4 bound4 reach
FORMAL_ALLOC_SOURCES := formal/allocator/wwk_alloc.sby formal/allocator/wwk_alloc_formal.sv \
	rtl/wwk_pkg.sv rtl/wwk_tmr_reg.sv rtl/wwk_parity_reg.sv rtl/wwk_find_first.sv $(wildcard rtl/wwk_alloc_*.sv) rtl/wwk_allocator.sv

.PHONY: formal-allocator formal-allocator-tasks

# ALLOCATOR
# Each task runs under a wall-clock limit. Anything but PASS in its status file, a limit
# reached or an undecided proof included, fails the target.
$(FORMAL_BUILD)/alloc_%/status: $(FORMAL_ALLOC_SOURCES)
	@mkdir -p $(FORMAL_BUILD)
	@start=$$(date +%s); cd formal/allocator && TMPDIR=/tmp timeout $(FORMAL_LIMIT) \
		$(SBY) -f -d $(FORMAL_ROOT)/$(FORMAL_BUILD)/alloc_$* wwk_alloc.sby $* \
		> $(FORMAL_ROOT)/$(FORMAL_BUILD)/alloc_$*.log 2>&1; \
		echo "allocator $*: exit $$?, $$(( $$(date +%s) - $$start )) s"
	@test -f $@ || echo "NO STATUS" > $@

formal-allocator-tasks: $(foreach task,$(FORMAL_ALLOC_TASKS),$(FORMAL_BUILD)/alloc_$(task)/status)

formal-allocator:
	@rm -rf $(foreach task,$(FORMAL_ALLOC_TASKS),$(FORMAL_BUILD)/alloc_$(task))
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j$(FORMAL_JOBS) formal-allocator-tasks
	@failed=0; for task in $(FORMAL_ALLOC_TASKS); do \
		result=$$(cat $(FORMAL_BUILD)/alloc_$$task/status); \
		echo "allocator $$task: $$result"; \
		[ "$${result%% *}" = PASS ] || failed=1; \
	done; exit $$failed

# TWIN FILTER
FORMAL_DN_FILTER_TASKS := prove2 prove3 prove4 plain2 plain3 plain4 reach
FORMAL_DN_FILTER_SOURCES := formal/dn_filter/wwk_dn_filter.sby formal/dn_filter/wwk_dn_filter_formal.sv \
	formal/dn_filter/wwk_dn_filter_check.sv rtl/wwk_pkg.sv rtl/wwk_dn_pkg.sv rtl/wwk_tmr_reg.sv \
	rtl/wwk_parity_reg.sv rtl/wwk_dn_filter.sv

.PHONY: formal-dn-filter formal-dn-filter-tasks formal-dn-filter-bugs formal-dn-filter-bug-runs

$(FORMAL_BUILD)/dn_filter_%/status: $(FORMAL_DN_FILTER_SOURCES)
	@mkdir -p $(FORMAL_BUILD)
	@start=$$(date +%s); cd formal/dn_filter && TMPDIR=/tmp timeout $(FORMAL_LIMIT) \
		$(SBY) -f -d $(FORMAL_ROOT)/$(FORMAL_BUILD)/dn_filter_$* wwk_dn_filter.sby $* \
		> $(FORMAL_ROOT)/$(FORMAL_BUILD)/dn_filter_$*.log 2>&1; \
		echo "twin filter $*: exit $$?, $$(( $$(date +%s) - $$start )) s"
	@test -f $@ || echo "NO STATUS" > $@

formal-dn-filter-tasks: $(foreach task,$(FORMAL_DN_FILTER_TASKS),$(FORMAL_BUILD)/dn_filter_$(task)/status)

formal-dn-filter:
	@rm -rf $(foreach task,$(FORMAL_DN_FILTER_TASKS),$(FORMAL_BUILD)/dn_filter_$(task))
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j$(FORMAL_JOBS) formal-dn-filter-tasks
	@failed=0; for task in $(FORMAL_DN_FILTER_TASKS); do \
		result=$$(cat $(FORMAL_BUILD)/dn_filter_$$task/status); \
		echo "twin filter $$task: $$result"; \
		[ "$${result%% *}" = PASS ] || failed=1; \
	done; exit $$failed

# DELIBERATE BUGS
# Each patch is applied to a copy of the filter in the build folder, and the task named by
# FORMAL_DN_BUG_TASK must then fail. The assertions that failed first are printed. The bug
# task leaves the lemmas out, so its failures are those of the properties.
FORMAL_DN_BUGS := $(basename $(notdir $(wildcard formal/dn_filter/bugs/*.patch)))
FORMAL_DN_BUG_TASK ?= bug

$(FORMAL_BUILD)/dn_bug_%/status: formal/dn_filter/bugs/%.patch $(FORMAL_DN_FILTER_SOURCES)
	@rm -rf $(FORMAL_BUILD)/dn_bug_$*.src && mkdir -p $(FORMAL_BUILD)/dn_bug_$*.src
	@cp rtl/wwk_dn_filter.sv $(FORMAL_BUILD)/dn_bug_$*.src/ \
		&& patch -s $(FORMAL_BUILD)/dn_bug_$*.src/wwk_dn_filter.sv $<
	@sed -e 's|^\.\./\.\./rtl/wwk_dn_filter\.sv$$|$(FORMAL_ROOT)/$(FORMAL_BUILD)/dn_bug_$*.src/wwk_dn_filter.sv|' \
		-e 's|^\.\./\.\./|$(FORMAL_ROOT)/|' -e 's|^wwk_dn_filter_|$(FORMAL_ROOT)/formal/dn_filter/wwk_dn_filter_|' \
		formal/dn_filter/wwk_dn_filter.sby > $(FORMAL_BUILD)/dn_bug_$*.src/bug.sby
	@start=$$(date +%s); cd $(FORMAL_BUILD)/dn_bug_$*.src && TMPDIR=/tmp timeout $(FORMAL_LIMIT) \
		$(SBY) -f -d $(FORMAL_ROOT)/$(FORMAL_BUILD)/dn_bug_$* bug.sby $(FORMAL_DN_BUG_TASK) \
		> $(FORMAL_ROOT)/$(FORMAL_BUILD)/dn_bug_$*.log 2>&1; \
		echo "twin filter bug $*: exit $$?, $$(( $$(date +%s) - $$start )) s"
	@test -f $@ || echo "NO STATUS" > $@

formal-dn-filter-bug-runs: $(foreach bug,$(FORMAL_DN_BUGS),$(FORMAL_BUILD)/dn_bug_$(bug)/status)

formal-dn-filter-bugs:
	@rm -rf $(foreach bug,$(FORMAL_DN_BUGS),$(FORMAL_BUILD)/dn_bug_$(bug) $(FORMAL_BUILD)/dn_bug_$(bug).src)
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j$(FORMAL_JOBS) formal-dn-filter-bug-runs
	@failed=0; for bug in $(FORMAL_DN_BUGS); do \
		result=$$(cat $(FORMAL_BUILD)/dn_bug_$$bug/status); \
		names=$$(sed -n 's/.*Assert failed in [a-z_]*: \([][a-z_.0-9]*\).*/\1/p' $(FORMAL_BUILD)/dn_bug_$$bug.log | tr '\n' ' '); \
		echo "twin filter bug $$bug: $${result%% *}, $$names"; \
		[ "$${result%% *}" = FAIL ] || failed=1; \
	done; exit $$failed

# EDAC CONTROLLER
include formal/edac/edac_formal.mk
