# SETTINGS
MODEL_BUILD ?= $(or $(BUILD),build)/model
MODEL_LIMIT ?= 300
MODEL_THREADS ?= 2
MODEL_ONLY ?= %
RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_CFLAGS := -O2 -mcx16 -pthread
MODEL_DIR := formal/murphi

# EDAC RUNS
# The EDAC model does not finish within the limit with every feature on, so each run below
# leaves some out. The groups name what a run keeps.
MODEL_EDAC_BASE := Inits=0,Injections=0,HeldUpsets=0,DoubleUpsets=0
MODEL_EDAC_DOUBLE := Inits=0,Injections=0,HeldUpsets=0,SingleUpsets=0
MODEL_EDAC_HELD := Inits=0,Injections=0,MemoryUpsets=0,Scrubber=0
MODEL_EDAC_INIT := Injections=0,HeldUpsets=0,DoubleUpsets=0,Partials=0
MODEL_EDAC_INIT_PARTIAL := Injections=0,HeldUpsets=0,DoubleUpsets=0,Scrubber=0
MODEL_EDAC_INJECT := Inits=0,Upsets=0,Scrubber=0
MODEL_EDAC_PLAIN := Inits=0,Injections=0,Upsets=0
MODEL_EDAC_RUNS := \
	edac|edac_pipeline|$(MODEL_EDAC_BASE)| \
	edac_double|edac_pipeline|$(MODEL_EDAC_DOUBLE)| \
	edac_held|edac_pipeline|$(MODEL_EDAC_HELD)| \
	edac_init|edac_pipeline|$(MODEL_EDAC_INIT)| \
	edac_init_partial|edac_pipeline|$(MODEL_EDAC_INIT_PARTIAL)| \
	edac_inject|edac_pipeline|$(MODEL_EDAC_INJECT)| \
	edac_scrub_bound|edac_pipeline|$(MODEL_EDAC_PLAIN),ScrubWithin=5| \
	edac_no_cancel|edac_pipeline|$(MODEL_EDAC_BASE),Cancel=0|write-back_never_follows_a_younger_write \
	edac_no_hazard|edac_pipeline|$(MODEL_EDAC_PLAIN),Scrubber=0,Hazard=0|read_returns_the_last_write \
	edac_init_no_clear|edac_pipeline|$(MODEL_EDAC_INIT),InitClear=0|write-back_never_follows_a_younger_write \
	edac_init_no_drain|edac_pipeline|$(MODEL_EDAC_INIT),InitDrain=0|read_returns_the_last_write \
	edac_init_waits_for_write_back|edac_pipeline|$(MODEL_EDAC_INIT),InitWaitsForWriteBack=1|no_deadlock \
	edac_inject_next_stored|edac_pipeline|$(MODEL_EDAC_INJECT),InjectMarked=0|injection_hits_the_marked_write \
	edac_held_unchecked|edac_pipeline|$(MODEL_EDAC_HELD),HeldCheck=0|read_returns_the_last_write \
	edac_scrub_not_first|edac_pipeline|$(MODEL_EDAC_PLAIN),ScrubStarveFirst=0|scrub_read_issued_within_the_bound

# RUNS
# Each run is name|model|constant=value,...|property that must fail, with an underscore for
# each space of the property. A run with no property must end without an error, every cover hit.
MODEL_RUNS := \
	messages|dn_messages|| \
	messages_wide|dn_messages|Period=3,TransitLimit=2,QuietSlots=9,SeqSpace=8,Entries=2,CommitLimit=1,Resets=0| \
	pipeline|dn_pipeline|| \
	messages_one_period|dn_messages|SeqSpace=3|ownership \
	messages_wrap_transit|dn_messages|Period=3,TransitLimit=2,QuietSlots=9,SeqSpace=7,Entries=2,CommitLimit=1,Resets=0|ownership \
	messages_no_quiet|dn_messages|QuietSlots=0|ownership \
	messages_quiet_two_periods|dn_messages|QuietSlots=4|ownership \
	messages_receiver_reset|dn_messages|ExcuseReset=0|no_duplicate \
	messages_late_twin|dn_messages|TransitLimit=3,SeqSpace=8,Resets=0|no_duplicate \
	messages_commit_rule|dn_messages|Entries=2,CommitLimit=2|no_duplicate \
	messages_free_first|dn_messages|RingInsert=0|no_duplicate \
	messages_cut_commit|dn_messages|CommitCut=1|whole_copies_only \
	messages_drop_when_full|dn_messages|DropWhenFull=1|no_loss \
	messages_wait_for_free|dn_messages|WaitForFree=1|deadlock \
	pipeline_no_bypass|dn_pipeline|Bypass=0|adjacent_twins \
	pipeline_insert_bypass|dn_pipeline|Bypass=1|hit_frees_exactly_the_entry_it_matched \
	pipeline_age_first|dn_pipeline|AgeFirst=1|verdict_sees_every_earlier_change \
	pipeline_age_new_entry|dn_pipeline|AgeNewEntry=1|aging_meets_verdict \
	pipeline_parity_drops|dn_pipeline|ParityDrops=1|no_drop_of_a_first_copy \
	pipeline_parity_no_insert|dn_pipeline|ParityNoInsert=1|one_duplicate_per_upset \
	pipeline_hold_compare|dn_pipeline|HoldCompare=1|one_verdict_per_check \
	pipeline_wait_for_free|dn_pipeline|WaitForFree=1|verdict_within_two_cycles_of_the_EOP \
	$(MODEL_EDAC_RUNS)


.PHONY: model

# Every run is generated, compiled and checked under MODEL_LIMIT seconds. A run fails on a
# missing tool, a constant that is not in the model, a time-out, a summary that cannot be read,
# an error in a run that must pass, and a pass or another error in a run that must fail.
model:
	@command -v $(RUMUR) > /dev/null || { echo "model: $(RUMUR) not found"; exit 1; }
	@mkdir -p $(MODEL_BUILD)
	@failed=0; count=0; \
	for run in $(foreach run,$(MODEL_RUNS),$(if $(filter $(MODEL_ONLY),$(firstword $(subst |, ,$(run)))),'$(run)')); do \
		count=$$((count + 1)); \
		name=$${run%%|*}; rest=$${run#*|}; \
		source=$${rest%%|*}; rest=$${rest#*|}; \
		settings=$${rest%%|*}; expect=$$(echo "$${rest#*|}" | tr '_' ' '); \
		model=$(MODEL_BUILD)/$$name.m; log=$(MODEL_BUILD)/$$name.log; \
		cp $(MODEL_DIR)/$$source.m $$model || { failed=1; continue; }; \
		bad=0; \
		for setting in $$(echo "$$settings" | tr ',' ' '); do \
			constant=$${setting%%=*}; value=$${setting#*=}; \
			grep -q "^  $$constant: [0-9]*;" $$model || { echo "$$name: no constant $$constant"; bad=1; }; \
			sed -i "s/^  $$constant: [0-9]*;/  $$constant: $$value;/" $$model; \
		done; \
		[ $$bad = 0 ] || { failed=1; continue; }; \
		$(RUMUR) --quiet --threads $(MODEL_THREADS) --deadlock-detection stuck \
			--colour off $$model --output $(MODEL_BUILD)/$$name.c > $$log 2>&1 \
			&& $(MODEL_CC) $(MODEL_CFLAGS) $(MODEL_BUILD)/$$name.c -o $(MODEL_BUILD)/$$name >> $$log 2>&1 \
			|| { echo "$$name: FAIL, model did not build, see $$log"; failed=1; continue; }; \
		start=$$(date +%s); \
		timeout $(MODEL_LIMIT) $(MODEL_BUILD)/$$name > $$log 2>&1; status=$$?; \
		seconds=$$(( $$(date +%s) - start )); \
		states=$$(sed -n '/State Space Explored:/{n;n;p;}' $$log | sed 's/^[[:space:]]*//'); \
		error=$$(grep -A3 "error trace for the error:" $$log | sed -n '2,4p' | grep -v '^[[:space:]]*$$' \
			| head -1 | sed 's/^[[:space:]]*//'); \
		if [ $$status = 124 ]; then \
			verdict="FAIL, time-out after $(MODEL_LIMIT) s"; failed=1; \
		elif [ -z "$$states" ]; then \
			verdict="FAIL, no summary (exit $$status)"; failed=1; \
		elif [ -z "$$expect" ]; then \
			if [ $$status = 0 ] && grep -q "No error found" $$log; then verdict=PASS; \
			else verdict="FAIL, $${error:-covers not hit}"; failed=1; fi; \
		elif [ $$status != 0 ] && echo "$$error" | grep -q -- "$$expect\$$"; then \
			verdict="PASS, fails as expected: $$error"; \
		else \
			verdict="FAIL, expected $$expect, got $${error:-no error}"; failed=1; \
		fi; \
		echo "$$name: $$verdict; $$states ($$seconds s wall)"; \
	done; \
	[ $$count -gt 0 ] || { echo "model: no run matches $(MODEL_ONLY)"; failed=1; }; \
	exit $$failed
