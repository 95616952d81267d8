# =============================================================================
# unit.mk
# Result writer unit testbench
# =============================================================================

WRITER_SOURCES := rtl/ryg_pkg.sv rtl/common/ryg_fifo.sv -f rtl/writer/writer.f \
                  rtl/chk/ryg_fifo_chk.sv rtl/chk/ryg_result_writer_chk.sv \
                  dv/unit/writer/tb_writer.sv

.PHONY: test-writer

test-writer:
	mkdir -p $(BUILD)/unit-writer
	$(VERILATOR) --binary --timing --assert -Wno-fatal -j 2 --top-module tb_writer \
	  $(if $(UNIT_CXX_OPT),-MAKEFLAGS "$(UNIT_CXX_OPT)") \
	  -Mdir $(BUILD)/unit-writer $(WRITER_SOURCES)
	$(BUILD)/unit-writer/Vtb_writer > $(BUILD)/unit-writer/run.log 2>&1; \
	  status=$$?; cat $(BUILD)/unit-writer/run.log; test $$status -eq 0
	grep -q '^PASS writer' $(BUILD)/unit-writer/run.log
