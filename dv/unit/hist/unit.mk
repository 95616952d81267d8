# =============================================================================
# unit.mk
# Histogram RAM unit test
# =============================================================================

HIST_UNIT_DIR     := $(BUILD)/unit-hist
HIST_UNIT_SOURCES := rtl/ryg_pkg.sv rtl/common/ryg_ram_1p.sv $(shell cat rtl/hist/hist.f) \
                     rtl/chk/ryg_hist_ram_chk.sv dv/unit/hist/tb_hist.sv

.PHONY: test-hist

test-hist:
	@mkdir -p $(HIST_UNIT_DIR)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -j 2 --top-module tb_hist \
	  $(if $(UNIT_CXX_OPT),-MAKEFLAGS "$(UNIT_CXX_OPT)") \
	  --Mdir $(HIST_UNIT_DIR) -o tb_hist $(HIST_UNIT_SOURCES) >$(HIST_UNIT_DIR)/build.log 2>&1 \
	  || { cat $(HIST_UNIT_DIR)/build.log; exit 1; }
	$(HIST_UNIT_DIR)/tb_hist >$(HIST_UNIT_DIR)/run.log 2>&1; status=$$?; tail -n 5 $(HIST_UNIT_DIR)/run.log; \
	  test $$status -eq 0 && grep -q '^PASS hist$$' $(HIST_UNIT_DIR)/run.log
