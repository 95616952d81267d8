# =============================================================================
# unit.mk
# Reference map fetch unit test
# =============================================================================

FETCH_UNIT_DIR     := $(BUILD)/unit-fetch
FETCH_UNIT_SOURCES := rtl/ryg_pkg.sv rtl/common/ryg_fifo.sv rtl/common/ryg_ram_1p.sv \
                      $(shell cat rtl/fetch/fetch.f) rtl/chk/ryg_fifo_chk.sv \
                      rtl/chk/ryg_ref_fetch_chk.sv dv/unit/fetch/tb_fetch.sv

.PHONY: test-fetch

test-fetch:
	@mkdir -p $(FETCH_UNIT_DIR)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -j 2 --top-module tb_fetch \
	  $(if $(UNIT_CXX_OPT),-MAKEFLAGS "$(UNIT_CXX_OPT)") \
	  --Mdir $(FETCH_UNIT_DIR) -o tb_fetch $(FETCH_UNIT_SOURCES) >$(FETCH_UNIT_DIR)/build.log 2>&1 \
	  || { cat $(FETCH_UNIT_DIR)/build.log; exit 1; }
	$(FETCH_UNIT_DIR)/tb_fetch >$(FETCH_UNIT_DIR)/run.log 2>&1; status=$$?; tail -n 5 $(FETCH_UNIT_DIR)/run.log; \
	  test $$status -eq 0 && grep -q '^PASS fetch$$' $(FETCH_UNIT_DIR)/run.log
