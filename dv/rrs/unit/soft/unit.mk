# =============================================================================
# unit.mk
# Unit test of the soft buffers
# =============================================================================

RRS_SOFT_BUILD   := $(BUILD)/unit-rrs-soft
RRS_SOFT_SOURCES := rtl/ryg_pkg.sv rtl/rrs/ryg_rrs_pkg.sv rtl/common/ryg_ram_1p.sv \
                    $(shell cat rtl/rrs/soft/soft.f) rtl/rrs/chk/ryg_rrs_soft_buf_chk.sv \
                    dv/rrs/unit/soft/tb_rrs_soft_buf.sv

.PHONY: test-rrs-soft

test-rrs-soft:
	mkdir -p $(RRS_SOFT_BUILD)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -j 2 --top-module tb_rrs_soft_buf \
	  $(if $(UNIT_CXX_OPT),-MAKEFLAGS "$(UNIT_CXX_OPT)") \
	  --Mdir $(RRS_SOFT_BUILD) -o tb_rrs_soft_buf $(RRS_SOFT_SOURCES) \
	  > $(RRS_SOFT_BUILD)/build.log 2>&1 || { cat $(RRS_SOFT_BUILD)/build.log; exit 1; }
	$(RRS_SOFT_BUILD)/tb_rrs_soft_buf > $(RRS_SOFT_BUILD)/run.log 2>&1; status=$$?; \
	  cat $(RRS_SOFT_BUILD)/run.log; \
	  test $$status -eq 0 && grep -q '^PASS rrs-soft$$' $(RRS_SOFT_BUILD)/run.log
