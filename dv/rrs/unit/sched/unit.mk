# =============================================================================
# unit.mk
# Unit test of the context scheduler
# =============================================================================

RRS_SCHED_BUILD   := $(BUILD)/unit-rrs-sched
RRS_SCHED_SOURCES := rtl/ryg_pkg.sv rtl/rrs/ryg_rrs_pkg.sv $(shell cat rtl/rrs/sched/sched.f) \
                     rtl/rrs/chk/ryg_rrs_sched_chk.sv \
                     rtl/rrs/chk/ryg_rrs_sched_deliv_chk.sv dv/rrs/unit/sched/tb_rrs_sched.sv

.PHONY: test-rrs-sched

test-rrs-sched:
	mkdir -p $(RRS_SCHED_BUILD)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -j 2 --top-module tb_rrs_sched \
	  $(if $(UNIT_CXX_OPT),-MAKEFLAGS "$(UNIT_CXX_OPT)") \
	  --Mdir $(RRS_SCHED_BUILD) -o tb_rrs_sched $(RRS_SCHED_SOURCES) \
	  > $(RRS_SCHED_BUILD)/build.log 2>&1 || { cat $(RRS_SCHED_BUILD)/build.log; exit 1; }
	$(RRS_SCHED_BUILD)/tb_rrs_sched > $(RRS_SCHED_BUILD)/run.log 2>&1; status=$$?; \
	  cat $(RRS_SCHED_BUILD)/run.log; \
	  test $$status -eq 0 && grep -q '^PASS rrs-sched$$' $(RRS_SCHED_BUILD)/run.log
