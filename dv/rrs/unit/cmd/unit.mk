# =============================================================================
# unit.mk
# Unit test of the sequencer's command walker
# =============================================================================

RRS_CMD_BUILD   := $(BUILD)/unit-rrs-cmd
RRS_CMD_SEED    ?= 7
RRS_CMD_SOURCES := rtl/ryg_pkg.sv rtl/rrs/ryg_rrs_pkg.sv rtl/common/ryg_fifo.sv \
                   rtl/seq/ryg_offset_encode.sv $(shell cat rtl/rrs/cmd/cmd.f) \
                   rtl/rrs/chk/ryg_rrs_cmd_chk.sv dv/rrs/unit/cmd/tb_rrs_cmd.sv

.PHONY: test-rrs-cmd

test-rrs-cmd:
	mkdir -p $(RRS_CMD_BUILD)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -j 2 --x-assign unique --x-initial unique \
	  --top-module tb_rrs_cmd \
	  $(if $(UNIT_CXX_OPT),-MAKEFLAGS "$(UNIT_CXX_OPT)") \
	  --Mdir $(RRS_CMD_BUILD) -o tb_rrs_cmd $(RRS_CMD_SOURCES) > $(RRS_CMD_BUILD)/build.log 2>&1 \
	  || { cat $(RRS_CMD_BUILD)/build.log; exit 1; }
	$(RRS_CMD_BUILD)/tb_rrs_cmd +verilator+seed+$(RRS_CMD_SEED) +verilator+rand+reset+2 \
	  > $(RRS_CMD_BUILD)/run.log 2>&1; status=$$?; \
	  cat $(RRS_CMD_BUILD)/run.log; \
	  test $$status -eq 0 && grep -q '^PASS rrs-cmd$$' $(RRS_CMD_BUILD)/run.log
