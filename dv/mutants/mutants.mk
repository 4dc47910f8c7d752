# MUTANTS
# A unit joins the list once its own tests pass.
MUTANT_DN_UNITS := dn_tx dn_rx dn_filter dn_merge dn_regs
MUTANT_EDAC_UNITS := edac_issue edac_decode edac_scrub edac_rsp edac_regs
MUTANT_UNITS ?= input table allocator crossbar config timecode fault apb $(MUTANT_DN_UNITS) $(MUTANT_EDAC_UNITS)
MUTANT_JOBS ?= $(shell nproc)
MUTANT_BUILD ?= $(or $(BUILD),build)/mutants

.PHONY: mutants mutants-draw

mutants:
	$(or $(PYTHON),python3) dv/mutants/run.py --units $(MUTANT_UNITS) --jobs $(MUTANT_JOBS) \
		--build $(MUTANT_BUILD)

# Adds rows only, and only where the table holds fewer than asked for: 30 for each block
mutants-draw:
	$(or $(PYTHON),python3) dv/mutants/draw.py --count 30 \
		--units $(filter-out $(MUTANT_DN_UNITS) $(MUTANT_EDAC_UNITS),$(MUTANT_UNITS))
	$(or $(PYTHON),python3) dv/mutants/draw.py --units $(MUTANT_DN_UNITS) --count 30
	$(or $(PYTHON),python3) dv/mutants/draw.py --units $(MUTANT_EDAC_UNITS) --count 30
