# =============================================================================
# gate.mk
# Gate-level runs of the synthesized netlist
# =============================================================================

SYNTH_NETLIST := $(SYNTH_DIR)/$(TOP).v
GATE_BUILD    := $(BUILD)/gate
GATE_TB       := $(GATE_BUILD)/ryg_rls_gate_tb
GATE_TESTS    := dv/tests/top_tests_gate.txt
GATE_MODELS   := dv/gate/sram_models.f
RESET_X_BUILD := $(BUILD)/reset-x
RESET_X_TB    := dv/gate/ryg_reset_x_tb.sv
CELL_MODELS    = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GATE_SOURCES   = $(CELL_MODELS)/sg13g2_udp.v $(CELL_MODELS)/sg13g2_stdcell.v \
                 $(shell cat $(GATE_MODELS)) $(SYNTH_NETLIST)

.PHONY: test-gate test-reset-x gate-models-check

# -----------------------------------------------------------------------------
# Netlist, synthesized again when the RTL is newer
# -----------------------------------------------------------------------------
$(SYNTH_NETLIST): $(RTL_SOURCES) $(wildcard rtl/*.f rtl/*/*.f) $(SYNTH_SDC) tools/synth.tcl
	$(MAKE) synth

gate-models-check:
	@test -n "$(PDK_ROOT)" || { echo "gate: PDK_ROOT is not set" >&2; exit 2; }
	@test -r $(CELL_MODELS)/sg13g2_stdcell.v || { echo "gate: no cell models in $(CELL_MODELS)" >&2; exit 2; }

# -----------------------------------------------------------------------------
# Top-level tests on the netlist, with the C++ harness and reference model
# -----------------------------------------------------------------------------
# Cells run with zero delay, because the specify blocks are not read by this
# front end. The SRAM macros run from the behavioural models in dv/gate.
$(GATE_TB): $(SYNTH_NETLIST) $(GATE_MODELS) $(shell cat $(GATE_MODELS)) $(TB_SOURCES) \
            $(TB_MODEL) $(TB_HEADERS) | gate-models-check
	@mkdir -p $(GATE_BUILD)
	$(SIM_VERILATE) --cc --exe --build -j 2 -Wno-fatal -O2 --timescale 1ns/1ps \
	  --top-module $(TOP) $(GATE_SOURCES) --Mdir $(GATE_BUILD) -o ryg_rls_gate_tb \
	  -CFLAGS "$(TB_CFLAGS)" $(abspath $(TB_SOURCES) $(TB_MODEL)) \
	  > $(GATE_BUILD)/build.log 2>&1 || { tail -40 $(GATE_BUILD)/build.log; exit 1; }

test-gate: $(GATE_TB)
	$(PYTHON) $(TB_DIR)/run_top_tests.py $(GATE_TB) $(GATE_TESTS) $(TOP_KNOWN) \
	  $(GATE_BUILD)/logs --jobs 1

# -----------------------------------------------------------------------------
# Reset from unknown state in four states
# -----------------------------------------------------------------------------
# Every flop and the rst_n input start as x. The testbench fails the run
# with $error, which makes the simulator exit with 1.
test-reset-x: $(SYNTH_NETLIST) | gate-models-check
	@mkdir -p $(RESET_X_BUILD)
	$(POPPY) sim -nospecify --timescale 1ns/1ps --top ryg_reset_x_tb --seed 1 \
	  rtl/ryg_pkg.sv $(GATE_SOURCES) $(RESET_X_TB) \
	  > $(RESET_X_BUILD)/run.log 2>&1; status=$$?; \
	  grep -E '^(reset_x|PASS|ERROR|FATAL)' $(RESET_X_BUILD)/run.log | tail -n 20; \
	  if [ $$status -ne 0 ]; then echo "test-reset-x: exited with $$status" >&2; exit 1; fi; \
	  grep -q '^PASS ryg_reset_x_tb' $(RESET_X_BUILD)/run.log \
	    || { echo "test-reset-x: no PASS line" >&2; exit 1; }
