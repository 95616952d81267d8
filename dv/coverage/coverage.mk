# =============================================================================
# coverage.mk
# Line, branch and cover point coverage of the RTL
# =============================================================================

VERILATOR_COVERAGE ?= verilator_coverage

COV_DIR      := dv/coverage
COV_BUILD    := $(BUILD)/coverage
COV_DAT      := $(COV_BUILD)/dat
COV_FLAGS    := --coverage-line --coverage-user
COV_CHK_F    := rtl/chk/cover.f
COV_CHECKERS := $(shell cat $(COV_CHK_F) 2>/dev/null)
COV_DUMP     := $(COV_DIR)/ryg_cover_dump.sv
COV_TOP      := $(COV_BUILD)/top/ryg_rls_tb
COV_TOP_LIST := $(COV_BUILD)/top_tests.txt
COV_TESTS    ?= $(TOP_TESTS)
COV_MERGED   := $(COV_BUILD)/merged.dat
COV_JOBS     ?= 2
COV_SCRIPT   := $(COV_DIR)/coverage.py
COV_RTL      := $(wildcard rtl/*.sv rtl/*/*.sv rtl/*/*.f)

# -----------------------------------------------------------------------------
# Unit testbenches: sources from each unit.mk, extra options and run arguments
# -----------------------------------------------------------------------------
COV_UNITS := $(patsubst dv/unit/%/unit.mk,%,$(wildcard dv/unit/*/unit.mk))

COV_SOURCES_delta  = $(DELTA_SOURCES)
COV_SOURCES_fetch  = $(FETCH_UNIT_SOURCES)
COV_SOURCES_hist   = $(HIST_UNIT_SOURCES)
COV_SOURCES_llr    = $(LLR_SOURCES)
COV_SOURCES_regs   = $(REGS_UNIT_SOURCES)
COV_SOURCES_seq    = $(SEQ_SOURCES)
COV_SOURCES_sweep  = $(SWEEP_SOURCES)
COV_SOURCES_writer = $(WRITER_SOURCES)

COV_OPTIONS_sweep = -I$(SWEEP_TB_DIR)

# The unit runs take seconds, so their C++ is built without optimization to
# keep the build, which takes minutes, short
COV_UNIT_CXX_OPT := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

COV_ARGS_llr   = +cases_dir=dv/tests/cases
COV_ARGS_regs  = +verilator+seed+$(REGS_UNIT_SEED) +verilator+rand+reset+2
COV_ARGS_sweep = +verilator+seed+1

COV_UNIT_BINS := $(foreach unit,$(COV_UNITS),$(COV_BUILD)/unit-$(unit)/Vtb_$(unit))

# Every run writes its own data file, named after the test and seed or the unit
COV_UNIT_DATS := $(foreach unit,$(COV_UNITS),$(COV_DAT)/unit-$(unit).dat)

.PHONY: coverage coverage-build

# The report runs even when a run fails, so that the figures are always
# printed, and the target fails afterwards.
coverage: coverage-build
	rm -rf $(COV_DAT) $(COV_BUILD)/logs $(COV_BUILD)/annotate
	mkdir -p $(COV_DAT) $(COV_BUILD)/logs
	awk '{sub(/[#].*/, "")} NF {print $$0, "+verilator+coverage+file+$(COV_DAT)/top-" $$1 "-" $$2 ".dat"}' \
	  $(COV_TESTS) > $(COV_TOP_LIST)
	@status=0; \
	$(PYTHON) $(TB_DIR)/run_top_tests.py $(COV_TOP) $(COV_TOP_LIST) $(TOP_KNOWN) \
	  $(COV_BUILD)/logs --jobs $(COV_JOBS) || status=1; \
	$(foreach unit,$(COV_UNITS),$(call COV_UNIT_RUN,$(unit))) \
	present=; \
	for dat in $$(awk '{sub(/^[+]verilator[+]coverage[+]file[+]/, "", $$NF); print $$NF}' \
	             $(COV_TOP_LIST)) $(COV_UNIT_DATS); do \
	  if [ -f $$dat ]; then present="$$present $$dat"; \
	  else echo "FAIL coverage: no data file $$dat"; status=1; fi; \
	done; \
	$(VERILATOR_COVERAGE) --write $(COV_MERGED) $$present > $(COV_BUILD)/merge.log 2>&1 || \
	  { cat $(COV_BUILD)/merge.log; echo "FAIL coverage: merge"; status=1; }; \
	$(VERILATOR_COVERAGE) --annotate $(COV_BUILD)/annotate --annotate-points --annotate-min 1 \
	  $(COV_MERGED) > $(COV_BUILD)/annotate.log 2>&1 || \
	  { cat $(COV_BUILD)/annotate.log; echo "FAIL coverage: annotation"; status=1; }; \
	$(PYTHON) $(COV_SCRIPT) $(COV_MERGED) --exclusions $(COV_DIR)/exclusions.txt \
	  --plan doc/test_plan.rst --cover-list $(COV_CHK_F) > $(COV_BUILD)/report.txt 2>&1 || status=1; \
	cat $(COV_BUILD)/report.txt; \
	exit $$status

coverage-build: $(COV_TOP) $(COV_UNIT_BINS)

# One unit run, passing when the testbench prints its PASS line
COV_UNIT_RUN = $(COV_BUILD)/unit-$(1)/Vtb_$(1) $(COV_ARGS_$(1)) \
  +verilator+coverage+file+$(COV_DAT)/unit-$(1).dat > $(COV_BUILD)/logs/unit-$(1).log 2>&1 \
  && grep -q '^PASS $(1)' $(COV_BUILD)/logs/unit-$(1).log && echo "PASS unit $(1)" \
  || { echo "FAIL unit $(1) (log $(COV_BUILD)/logs/unit-$(1).log)"; status=1; };

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
# The harness lists come from top.mk, which may be read after this file, so
# they are expanded a second time once every makefile has been read.
.SECONDEXPANSION:
$(COV_TOP): $$(TB_SOURCES) $$(TB_MODEL) $$(TB_HEADERS) $$(TB_RTL) $(COV_CHK_F) $(COV_CHECKERS) \
            $(COV_DUMP)
	mkdir -p $(@D)
	$(VERILATE) --cc --exe --build -j 2 --assert -Wno-fatal --x-assign unique \
	  --x-initial unique -O2 $(COV_FLAGS) --top-module ryg_rls_top -f rtl/ryg_rls.f \
	  -f rtl/chk/chk.f -f $(COV_CHK_F) $(COV_DUMP) --Mdir $(@D) -o $(@F) \
	  -CFLAGS "$(TB_CFLAGS)" $(abspath $(TB_SOURCES) $(TB_MODEL)) > $(@D)/build.log 2>&1 || \
	  { tail -n 40 $(@D)/build.log; exit 1; }

define COV_UNIT_RULE
$(COV_BUILD)/unit-$(1)/Vtb_$(1): $(COV_RTL) $(wildcard dv/unit/$(1)/*) dv/unit/$(1)/unit.mk
	@test -n "$$(strip $$(COV_SOURCES_$(1)))" || \
	  { echo "FAIL coverage: no source list for unit $(1) in coverage.mk"; exit 1; }
	mkdir -p $$(@D)
	$$(VERILATOR) --binary --timing --assert -Wno-fatal -j 2 $$(COV_FLAGS) \
	  -MAKEFLAGS "$$(COV_UNIT_CXX_OPT)" --top-module tb_$(1) $$(COV_OPTIONS_$(1)) \
	  --Mdir $$(@D) -o $$(@F) \
	  $$(COV_SOURCES_$(1)) -f $$(COV_CHK_F) > $$(@D)/build.log 2>&1 || \
	  { tail -n 40 $$(@D)/build.log; exit 1; }
endef
$(foreach unit,$(COV_UNITS),$(eval $(call COV_UNIT_RULE,$(unit))))
