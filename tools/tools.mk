# Commands of the team's synthesis, layout, simulation and equivalence tools

SYNTH ?= gatesyn

# Elaboration check: no unintended latch, loop, undriven or multiply driven net
ELAB_BLACKBOXES := syn/fakeram7_256x32_bb.v syn/fakeram7_2048x39_bb.v

$(BUILD)/elab/%: $$(call build_files,$$*) $(ELAB_BLACKBOXES)
	@mkdir -p $(dir $@)
	$(SYNTH) lint --top $(call build_top,$*) --rules chip --no-latches $(addprefix --ours ,$(ELAB_BLACKBOXES)) --empty-blackboxes \
	  $(addprefix -D ,$(DEFINES_$*)) -D SYNTHESIS $(call build_files,$*) > $@.log 2>&1 || { cat $@.log; exit 1; }
	@touch $@

# SYNTHESIS
include tools/synth.mk

# LAYOUT, EQUIVALENCE AND GATE LEVEL
include tools/pnr.mk
