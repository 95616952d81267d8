# =============================================================================
# unit.mk
# Delta engine unit testbenches
# =============================================================================

DELTA_UNIT_DIR := dv/unit/delta
DELTA_BUILD    := $(BUILD)/unit-delta
DELTA_RTL      := rtl/ryg_pkg.sv \
                  rtl/common/ryg_fifo.sv \
                  rtl/common/ryg_ram_1p.sv \
                  -f rtl/delta/delta.f \
                  rtl/chk/ryg_fifo_chk.sv \
                  rtl/chk/ryg_delta_engine_chk.sv
DELTA_SOURCES  := $(DELTA_RTL) \
                  $(DELTA_UNIT_DIR)/tb_delta_pkg.sv \
                  $(DELTA_UNIT_DIR)/tb_delta.sv
DELTA_CREDIT_BUILD := $(BUILD)/unit-delta-credit

.PHONY: test-delta
test-delta:
	mkdir -p $(DELTA_BUILD) $(DELTA_CREDIT_BUILD)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -j 2 --top-module tb_delta \
	  $(if $(UNIT_CXX_OPT),-MAKEFLAGS "$(UNIT_CXX_OPT)") \
	  -Mdir $(DELTA_BUILD) -o Vtb_delta $(DELTA_SOURCES) > $(DELTA_BUILD)/build.log 2>&1 || \
	  { cat $(DELTA_BUILD)/build.log; exit 1; }
	$(VERILATOR) --binary --timing --assert -Wno-fatal -j 2 --top-module tb_delta_credit \
	  $(if $(UNIT_CXX_OPT),-MAKEFLAGS "$(UNIT_CXX_OPT)") \
	  -Mdir $(DELTA_CREDIT_BUILD) -o Vtb_delta_credit $(DELTA_RTL) \
	  $(DELTA_UNIT_DIR)/tb_delta_credit.sv > $(DELTA_CREDIT_BUILD)/build.log 2>&1 || \
	  { cat $(DELTA_CREDIT_BUILD)/build.log; exit 1; }
	$(DELTA_BUILD)/Vtb_delta > $(DELTA_BUILD)/run.log 2>&1; status=$$?; \
	  cat $(DELTA_BUILD)/run.log; \
	  test $$status -eq 0 && grep -q '^PASS delta$$' $(DELTA_BUILD)/run.log
	$(DELTA_CREDIT_BUILD)/Vtb_delta_credit > $(DELTA_CREDIT_BUILD)/run.log 2>&1; status=$$?; \
	  cat $(DELTA_CREDIT_BUILD)/run.log; \
	  test $$status -eq 0 && grep -q '^PASS delta_credit$$' $(DELTA_CREDIT_BUILD)/run.log
