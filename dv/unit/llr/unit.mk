# =============================================================================
# unit.mk
# Log2 converter and LLR unit testbench
# =============================================================================

LLR_SOURCES := rtl/ryg_pkg.sv rtl/llr/ryg_log2_rom.sv rtl/llr/ryg_log2_corr_rom.sv \
               rtl/llr/ryg_log2.sv rtl/llr/ryg_llr_valley.sv rtl/chk/ryg_llr_valley_chk.sv \
               dv/unit/llr/tb_llr.sv

.PHONY: test-llr

test-llr:
	mkdir -p $(BUILD)/unit-llr
	$(VERILATOR) --binary --timing --assert -Wno-fatal -j 2 --top-module tb_llr \
	  $(if $(UNIT_CXX_OPT),-MAKEFLAGS "$(UNIT_CXX_OPT)") \
	  -Mdir $(BUILD)/unit-llr $(LLR_SOURCES)
	$(BUILD)/unit-llr/Vtb_llr +cases_dir=dv/tests/cases
