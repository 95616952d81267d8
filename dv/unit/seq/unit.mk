# =============================================================================
# unit.mk
# Unit test of the command sequencer
# =============================================================================

SEQ_BUILD   := $(BUILD)/unit-seq
SEQ_SOURCES := rtl/ryg_pkg.sv $(shell cat rtl/seq/seq.f) rtl/chk/ryg_cmd_seq_chk.sv \
               dv/unit/seq/seq_ref_pkg.sv dv/unit/seq/tb_seq.sv

.PHONY: test-seq

test-seq:
	mkdir -p $(SEQ_BUILD)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -j 2 --top-module tb_seq \
	  $(if $(UNIT_CXX_OPT),-MAKEFLAGS "$(UNIT_CXX_OPT)") \
	  --Mdir $(SEQ_BUILD) -o tb_seq $(SEQ_SOURCES) > $(SEQ_BUILD)/build.log 2>&1 \
	  || { cat $(SEQ_BUILD)/build.log; exit 1; }
	$(SEQ_BUILD)/tb_seq > $(SEQ_BUILD)/run.log 2>&1; status=$$?; cat $(SEQ_BUILD)/run.log; \
	  test $$status -eq 0 && grep -q '^PASS seq$$' $(SEQ_BUILD)/run.log
