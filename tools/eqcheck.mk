# =============================================================================
# eqcheck.mk
# Equivalence of each routed netlist with its RTL
# =============================================================================

EQCHECK      ?= eqcheck
EQ_BUILD     := $(BUILD)/eqcheck
EQ_PNR_DIR   ?= $(PNR_DIR)
EQ_UNITS     ?= $(PNR_UNITS)
EQ_BUDGET    ?= 1200
EQ_THREADS   ?= 2
EQ_TARGETS   := $(addprefix equiv-,$(EQ_UNITS))
EQ_MACROS    := RM_IHPSG13_1P_1024x64_c2_bm_bist RM_IHPSG13_1P_512x64_c2_bm_bist \
                RM_IHPSG13_1P_256x64_c2_bm_bist
EQ_LIB_DIR    = $(PDK_ROOT)/ihp-sg13g2/libs.ref
EQ_LIBS       = $(EQ_LIB_DIR)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
                $(foreach macro,$(EQ_MACROS),\
                  $(EQ_LIB_DIR)/sg13g2_sram/lib/$(macro)_slow_1p08V_125C.lib)

eq_netlist = $(EQ_PNR_DIR)/$(1)/results/ihp-sg13g2/$(PNR_TOP_$(1))/base/6_final.v
eq_stages  = $(EQ_PNR_DIR)/$(1)/synth/stages
eq_quoted  = $(subst ' ','$(eq_comma) ',$(foreach item,$(1),'$(item)'))
eq_comma  := ,

.PHONY: equiv $(EQ_TARGETS) $(addprefix equiv-stages-,$(EQ_UNITS))

# -----------------------------------------------------------------------------
# Every routed unit
# -----------------------------------------------------------------------------
equiv: $(EQ_TARGETS)
	@test -n "$(EQ_UNITS)" || { echo "equiv: no units listed" >&2; exit 1; }
	@echo "equiv: $(words $(EQ_UNITS)) routed netlists equal to their RTL"

# -----------------------------------------------------------------------------
# One unit: reference from the RTL, then the proof
# -----------------------------------------------------------------------------
# The checker refuses inputs in its working folder and paths through symbolic
# links, so it runs in the real folder of the unit, with its inputs one below.
# Macros are black boxes, compared at their pins. The inner stages of the
# unit's synthesis guide the search. Exit 0 alone is a pass, because 2 means
# no answer.
$(EQ_TARGETS): equiv-%:
	@test -n "$(PDK_ROOT)" || { echo "equiv: PDK_ROOT is not set" >&2; exit 2; }
	@test -n "$(PNR_TOP_$*)" || { echo "equiv: no top module for unit $*" >&2; exit 2; }
	@rm -rf $(EQ_BUILD)/$*
	@test -r $(call eq_netlist,$*) \
	  || { echo "equiv: no routed netlist $(call eq_netlist,$*)" >&2; exit 1; }
	@mkdir -p $(EQ_BUILD)/$*/in
	cp $(call eq_netlist,$*) $(EQ_BUILD)/$*/in/net.v
	@if [ -d $(call eq_stages,$*) ]; then cp -r $(call eq_stages,$*) $(EQ_BUILD)/$*/in/stages; \
	  else $(MAKE) --no-print-directory equiv-stages-$*; fi
	$(GATESYN) ref --top $(PNR_TOP_$*) $(addprefix --lib ,$(EQ_LIBS)) \
	  $(addprefix -D ,$(SYNTH_DEFINES)) -o $(EQ_BUILD)/$*/in/ref.v \
	  --findings $(EQ_BUILD)/$*/in/findings.txt -f $(RTL_F) $(SYNTH_EXTRA) \
	  > $(EQ_BUILD)/$*/ref.log 2>&1 || { cat $(EQ_BUILD)/$*/ref.log; exit 1; }
	@printf '%s\n' \
	  "input_paths:" \
	  "  - ['in/ref.v', 'in/ref.v.boxes']" \
	  "  - ['in/net.v', 'in/ref.v.boxes']" \
	  "verilog_design1_top: '$(PNR_TOP_$*)'" \
	  "verilog_design2_top: '$(PNR_TOP_$*)'" \
	  "liberty_files: [$(call eq_quoted,$(EQ_LIBS))]" \
	  "mode: replace" \
	  "golden_x: free" \
	  "coarse_cells: true" \
	  "clock: ['clk']" \
	  "threads: $(EQ_THREADS)" \
	  "budget_wall_s: $(EQ_BUDGET)" \
	  "report_json: 'report.json'" \
	  "log_file: 'eqcheck.log'" > $(EQ_BUILD)/$*/job.yaml
	@if [ -d $(EQ_BUILD)/$*/in/stages ]; then echo "hints: ['in/stages']" >> $(EQ_BUILD)/$*/job.yaml; fi
	( cd $$(realpath $(EQ_BUILD)/$*) && $(EQCHECK) --config job.yaml > run.log 2>&1 ); \
	  status=$$?; grep -E 'Verdict' $(EQ_BUILD)/$*/run.log; \
	  if [ $$status -ne 0 ]; then echo "equiv: $* ended with $$status" >&2; exit 1; fi

# Stages of a unit whose layout run kept none: its synthesis again, used only
# where the netlist comes out the same as the one that layout started from
$(addprefix equiv-stages-,$(EQ_UNITS)): equiv-stages-%:
	@mkdir -p $(EQ_BUILD)/$*/synth
	@$(GATESYN) tools/eq_stages.tcl stages $(EQ_BUILD)/$*/synth/stages top $(PNR_TOP_$*) \
	  filelist $(RTL_F) extra "$(SYNTH_EXTRA)" define "$(SYNTH_DEFINES)" reset rst_n \
	  sdc $(PNR_SDC) out $(EQ_BUILD)/$*/synth threads $(PNR_CORES) \
	  > $(EQ_BUILD)/$*/synth/synth.log 2>&1 || { tail -20 $(EQ_BUILD)/$*/synth/synth.log; exit 1; }
	@if cmp -s $(EQ_BUILD)/$*/synth/$(PNR_TOP_$*).v $(EQ_PNR_DIR)/$*/synth/$(PNR_TOP_$*).v; then \
	  mv $(EQ_BUILD)/$*/synth/stages $(EQ_BUILD)/$*/in/stages; \
	  else echo "equiv: synthesis of $* differs from the layout's, the proof runs without hints"; \
	  fi
