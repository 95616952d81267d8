# =============================================================================
# unit.mk
# Sweep controller unit test
# =============================================================================

SWEEP_TB_DIR   := dv/unit/sweep
SWEEP_BUILD    := $(BUILD)/unit-sweep
SWEEP_SOURCES  := rtl/ryg_pkg.sv rtl/common/ryg_fifo.sv $(shell cat rtl/sweep/sweep.f) \
                  rtl/chk/ryg_fifo_chk.sv rtl/chk/ryg_sweep_ctrl_chk.sv \
                  $(SWEEP_TB_DIR)/tb_sweep.sv
SWEEP_INCLUDES := $(SWEEP_TB_DIR)/tb_sweep_tests.svh

.PHONY: test-sweep

test-sweep: $(SWEEP_BUILD)/Vtb_sweep
	$(SWEEP_BUILD)/Vtb_sweep +verilator+seed+1 > $(SWEEP_BUILD)/run.log 2>&1; \
	  status=$$?; cat $(SWEEP_BUILD)/run.log; \
	  test $$status -eq 0 && grep -qx "PASS sweep" $(SWEEP_BUILD)/run.log

$(SWEEP_BUILD)/Vtb_sweep: $(SWEEP_SOURCES) $(SWEEP_INCLUDES) rtl/sweep/sweep.f
	mkdir -p $(SWEEP_BUILD)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -j 2 --top-module tb_sweep \
	  $(if $(UNIT_CXX_OPT),-MAKEFLAGS "$(UNIT_CXX_OPT)") \
	  -I$(SWEEP_TB_DIR) --Mdir $(SWEEP_BUILD) -o Vtb_sweep $(SWEEP_SOURCES)
