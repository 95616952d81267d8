# =============================================================================
# unit.mk
# Unit test of the level unit
# =============================================================================

RRS_LEVELS_BUILD   := $(BUILD)/unit-rrs-levels
RRS_LEVELS_SOURCES := rtl/ryg_pkg.sv rtl/rrs/ryg_rrs_pkg.sv $(shell cat rtl/rrs/levels/levels.f) \
                      rtl/rrs/chk/ryg_rrs_levels_chk.sv dv/rrs/unit/levels/tb_rrs_levels.sv

.PHONY: test-rrs-levels

test-rrs-levels:
	mkdir -p $(RRS_LEVELS_BUILD)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -j 2 --top-module tb_rrs_levels \
	  $(if $(UNIT_CXX_OPT),-MAKEFLAGS "$(UNIT_CXX_OPT)") \
	  --Mdir $(RRS_LEVELS_BUILD) -o tb_rrs_levels $(RRS_LEVELS_SOURCES) \
	  > $(RRS_LEVELS_BUILD)/build.log 2>&1 || { cat $(RRS_LEVELS_BUILD)/build.log; exit 1; }
	$(RRS_LEVELS_BUILD)/tb_rrs_levels > $(RRS_LEVELS_BUILD)/run.log 2>&1; status=$$?; \
	  cat $(RRS_LEVELS_BUILD)/run.log; \
	  test $$status -eq 0 && grep -q '^PASS rrs-levels$$' $(RRS_LEVELS_BUILD)/run.log
