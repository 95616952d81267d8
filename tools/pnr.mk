# =============================================================================
# pnr.mk
# Unit by unit layout with the stock flow
# =============================================================================

LAYPNR     ?= $(shell command -v laypnr)
PNR_DIR    ?= $(BUILD)/pnr
PNR_CONFIG := syn/layout/config.mk
PNR_SDC    := syn/layout/ryg_rls.sdc
PNR_CHECK  := syn/layout/check_layout.py
PNR_CORES  ?= 4

PNR_UNITS := regs queue seq sweep hist fetch llr writer \
             delta_intake delta_context delta_state delta_class \
             delta_cell delta_count delta_window delta_output delta

PNR_TOP_regs   := ryg_apb_regs
PNR_TOP_queue  := ryg_job_queue
PNR_TOP_seq    := ryg_cmd_seq
PNR_TOP_sweep  := ryg_sweep_ctrl
PNR_TOP_hist   := ryg_hist_ram
PNR_TOP_fetch  := ryg_ref_fetch
PNR_TOP_llr    := ryg_llr_valley
PNR_TOP_writer := ryg_result_writer

# The delta engine has no size parameter. It is laid out by its own units,
# for the timing of each, and once whole, for the glue between them.
PNR_TOP_delta_intake  := ryg_delta_intake
PNR_TOP_delta_context := ryg_delta_context
PNR_TOP_delta_state   := ryg_delta_state_fetch
PNR_TOP_delta_class   := ryg_delta_class_fetch
PNR_TOP_delta_cell    := ryg_delta_cell
PNR_TOP_delta_count   := ryg_delta_count
PNR_TOP_delta_window  := ryg_delta_window
PNR_TOP_delta_output  := ryg_delta_output
PNR_TOP_delta         := ryg_delta_engine

pnr_results = $(abspath $(PNR_DIR)/$(1))/results/ihp-sg13g2/$(PNR_TOP_$(1))/base
pnr_units   = $(foreach unit,$(1),$(unit)=$(PNR_TOP_$(unit)))

.PHONY: pnr $(addprefix pnr-,$(PNR_UNITS)) $(addprefix pnr-flow-,$(PNR_UNITS))

pnr: $(addprefix pnr-flow-,$(PNR_UNITS))
	$(PYTHON) $(PNR_CHECK) $(abspath $(PNR_DIR)) $(call pnr_units,$(PNR_UNITS))

$(addprefix pnr-,$(PNR_UNITS)): pnr-%: pnr-flow-%
	$(PYTHON) $(PNR_CHECK) $(abspath $(PNR_DIR)) $(call pnr_units,$*)

# -----------------------------------------------------------------------------
# Synthesis of the unit, then the stock flow from its netlist
# -----------------------------------------------------------------------------
# The netlist and constraints are put where the flow's own synthesis would
# leave them, and -o keeps the flow from building them again. The flow runs
# its stages with -j1, because its makefile does not order them for parallel
# jobs; units can still run side by side under make -j.
$(addprefix pnr-flow-,$(PNR_UNITS)): pnr-flow-%:
	@test -n "$(PDK_ROOT)" || { echo "pnr: PDK_ROOT is not set" >&2; exit 2; }
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set" >&2; exit 2; }
	@test -x "$(LAYPNR)" || { echo "pnr: laypnr is not installed" >&2; exit 2; }
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*/synth $(call pnr_results,$*)
	$(GATESYN) tools/pnr_synth.tcl top $(PNR_TOP_$*) filelist $(RTL_F) \
	  extra "$(SYNTH_EXTRA)" define "$(SYNTH_DEFINES)" reset rst_n sdc $(PNR_SDC) \
	  out $(PNR_DIR)/$*/synth threads $(PNR_CORES) > $(PNR_DIR)/$*/synth/synth.log 2>&1 \
	  || { tail -20 $(PNR_DIR)/$*/synth/synth.log; echo "pnr: synthesis of $* failed" >&2; exit 1; }
	@! grep -E "\[($(SYNTH_STOP_CODES))\]" $(PNR_DIR)/$*/synth/synth.log \
	  || { echo "pnr: the synthesis log of $* holds the warnings above" >&2; exit 1; }
	cp $(PNR_DIR)/$*/synth/$(PNR_TOP_$*).v $(call pnr_results,$*)/1_2_yosys.v
	cp $(PNR_SDC) $(call pnr_results,$*)/1_2_yosys.sdc
	$(MAKE) -j1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
	  WORK_HOME=$(abspath $(PNR_DIR)/$*) FLOW_VARIANT=base PNR_UNIT=$* \
	  PNR_TOP=$(PNR_TOP_$*) PNR_NETLIST=$(abspath $(PNR_DIR)/$*/synth/$(PNR_TOP_$*).v) \
	  OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) \
	  -o $(call pnr_results,$*)/1_2_yosys.v -o $(call pnr_results,$*)/1_2_yosys.sdc \
	  finish > $(PNR_DIR)/$*/flow.log 2>&1 \
	  || { tail -30 $(PNR_DIR)/$*/flow.log; echo "pnr: the flow failed on $*" >&2; exit 1; }
