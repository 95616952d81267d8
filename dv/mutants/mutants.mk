# =============================================================================
# mutants.mk
# Mutant runs against the unit tests and equivalence proofs
# =============================================================================

# Every unit's rows run in continuous integration. A unit test build takes two
# cores, so four runs at once fill eight.
MUTANT_UNITS ?= regs seq sweep delta hist fetch llr writer rrs-regs rrs-intake rrs-sched \
                rrs-levels rrs-cmd rrs-data rrs-soft
MUTANT_JOBS  ?= 4

.PHONY: mutants

mutants:
	$(PYTHON) dv/mutants/run_mutants.py --build-dir $(BUILD)/mutants --jobs $(MUTANT_JOBS) \
	  $(MUTANT_UNITS)
