# =============================================================================
# unit.mk
# Unit test of the request intake
# =============================================================================

RRS_INTAKE_BUILD   := $(BUILD)/unit-rrs-intake
RRS_INTAKE_SOURCES := rtl/ryg_pkg.sv rtl/rrs/ryg_rrs_pkg.sv $(shell cat rtl/rrs/intake/intake.f) \
                      rtl/rrs/chk/ryg_rrs_intake_chk.sv dv/rrs/unit/intake/tb_rrs_intake.sv

.PHONY: test-rrs-intake

test-rrs-intake:
	mkdir -p $(RRS_INTAKE_BUILD)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -j 2 --top-module tb_rrs_intake \
	  $(if $(UNIT_CXX_OPT),-MAKEFLAGS "$(UNIT_CXX_OPT)") \
	  --Mdir $(RRS_INTAKE_BUILD) -o tb_rrs_intake $(RRS_INTAKE_SOURCES) \
	  > $(RRS_INTAKE_BUILD)/build.log 2>&1 || { cat $(RRS_INTAKE_BUILD)/build.log; exit 1; }
	$(RRS_INTAKE_BUILD)/tb_rrs_intake > $(RRS_INTAKE_BUILD)/run.log 2>&1; status=$$?; \
	  cat $(RRS_INTAKE_BUILD)/run.log; \
	  test $$status -eq 0 && grep -q '^PASS rrs-intake$$' $(RRS_INTAKE_BUILD)/run.log
