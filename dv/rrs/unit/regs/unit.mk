# =============================================================================
# unit.mk
# Unit test of the sequencer registers
# =============================================================================

RRS_REGS_UNIT_BUILD := $(BUILD)/unit-rrs-regs
RRS_REGS_UNIT_SEED  := 1
RRS_REGS_UNIT_LOG   := $(RRS_REGS_UNIT_BUILD)/run.log

RRS_REGS_UNIT_SOURCES := \
  rtl/ryg_pkg.sv \
  rtl/rrs/ryg_rrs_pkg.sv \
  $(shell cat rtl/rrs/regs/regs.f) \
  rtl/rrs/chk/ryg_rrs_regs_chk.sv \
  dv/rrs/unit/regs/tb_rrs_regs.sv

.PHONY: test-rrs-regs

# The C++ is built without optimization because the build, not the run, takes the time
RRS_REGS_UNIT_CXX_OPT := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

test-rrs-regs:
	mkdir -p $(RRS_REGS_UNIT_BUILD)
	$(VERILATOR) --binary --timing --assert -Wno-fatal --quiet --top-module tb_rrs_regs -j 2 \
	  -MAKEFLAGS "$(RRS_REGS_UNIT_CXX_OPT) --quiet" --Mdir $(RRS_REGS_UNIT_BUILD) \
	  -o Vtb_rrs_regs $(RRS_REGS_UNIT_SOURCES) > /dev/null
	$(RRS_REGS_UNIT_BUILD)/Vtb_rrs_regs +verilator+seed+$(RRS_REGS_UNIT_SEED) \
	  +verilator+rand+reset+2 > $(RRS_REGS_UNIT_LOG) 2>&1; status=$$?; cat $(RRS_REGS_UNIT_LOG); \
	  test $$status -eq 0 && grep -q '^PASS rrs-regs$$' $(RRS_REGS_UNIT_LOG)
