# =============================================================================
# mutants.mk
# Mutant runs against the unit tests
# =============================================================================

# Units whose rows all run in continuous integration. The sweep controller,
# delta engine, LLR unit and writer join once their survivors have a test or
# an equivalence proof.
MUTANT_UNITS ?= regs seq hist fetch
MUTANT_JOBS  ?= 4

.PHONY: mutants

mutants:
	$(PYTHON) dv/mutants/run_mutants.py --build-dir $(BUILD)/mutants --jobs $(MUTANT_JOBS) \
	  $(MUTANT_UNITS)
