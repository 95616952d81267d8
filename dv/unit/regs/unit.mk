# =============================================================================
# unit.mk
# Unit test of the registers and job queue
# =============================================================================

REGS_UNIT_BUILD := $(BUILD)/unit-regs
REGS_UNIT_SEED  := 1
REGS_UNIT_LOG   := $(REGS_UNIT_BUILD)/run.log

REGS_UNIT_SOURCES := \
  rtl/ryg_pkg.sv \
  rtl/common/ryg_fifo.sv \
  $(shell cat rtl/regs/regs.f) \
  rtl/chk/ryg_fifo_chk.sv \
  rtl/chk/ryg_apb_regs_chk.sv \
  rtl/chk/ryg_job_queue_chk.sv \
  dv/unit/regs/tb_regs.sv

.PHONY: test-regs

# The C++ is built without optimization because the build, not the run, takes the time
REGS_UNIT_CXX_OPT := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

test-regs:
	mkdir -p $(REGS_UNIT_BUILD)
	$(VERILATOR) --binary --timing --assert -Wno-fatal --quiet --top-module tb_regs -j 2 \
	  -MAKEFLAGS "$(REGS_UNIT_CXX_OPT) --quiet" --Mdir $(REGS_UNIT_BUILD) -o Vtb_regs \
	  $(REGS_UNIT_SOURCES) > /dev/null
	$(REGS_UNIT_BUILD)/Vtb_regs +verilator+seed+$(REGS_UNIT_SEED) +verilator+rand+reset+2 \
	  > $(REGS_UNIT_LOG) 2>&1; status=$$?; cat $(REGS_UNIT_LOG); \
	  test $$status -eq 0 && grep -q '^PASS regs$$' $(REGS_UNIT_LOG)
