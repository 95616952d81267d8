# =============================================================================
# unit.mk
# Unit test of the read data path with the soft buffers
# =============================================================================

RRS_DATA_BUILD   := $(BUILD)/unit-rrs-data
RRS_DATA_SOURCES := rtl/ryg_pkg.sv rtl/rrs/ryg_rrs_pkg.sv rtl/common/ryg_ram_1p.sv \
                    $(shell cat rtl/rrs/data/data.f rtl/rrs/soft/soft.f) \
                    rtl/rrs/chk/ryg_rrs_data_chk.sv rtl/rrs/chk/ryg_rrs_soft_buf_chk.sv \
                    dv/rrs/unit/data/tb_rrs_data.sv

.PHONY: test-rrs-data

test-rrs-data:
	mkdir -p $(RRS_DATA_BUILD)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -j 2 --top-module tb_rrs_data \
	  $(if $(UNIT_CXX_OPT),-MAKEFLAGS "$(UNIT_CXX_OPT)") \
	  --Mdir $(RRS_DATA_BUILD) -o tb_rrs_data $(RRS_DATA_SOURCES) \
	  > $(RRS_DATA_BUILD)/build.log 2>&1 || { cat $(RRS_DATA_BUILD)/build.log; exit 1; }
	$(RRS_DATA_BUILD)/tb_rrs_data > $(RRS_DATA_BUILD)/run.log 2>&1; status=$$?; \
	  cat $(RRS_DATA_BUILD)/run.log; \
	  test $$status -eq 0 && grep -q '^PASS rrs-data$$' $(RRS_DATA_BUILD)/run.log
