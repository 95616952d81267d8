# =============================================================================
# tools.mk
# Commands of the team's synthesis and simulation tools
# =============================================================================

GATESYN      ?= gatesyn
POPPY        ?= poppy
SIM_VERILATE ?= $(POPPY) verilate

.PHONY: elab test-top-sim synth synth-rrs

# -----------------------------------------------------------------------------
# Elaboration check: no latch, loop, undriven or multiply driven net
# -----------------------------------------------------------------------------
elab:
	$(GATESYN) lint --top $(TOP) --rules chip --no-latches -f $(RTL_F)
	$(GATESYN) lint --top $(RRS_TOP) --rules chip --no-latches -f $(RRS_RTL_F)

# -----------------------------------------------------------------------------
# Top-level tests built by the team simulator's Verilator front end
# -----------------------------------------------------------------------------
# The full list runs outside continuous integration. The CI list holds runs of
# every test group of the full list, under the same comment headings, and the
# target stops where a group is missing or a run is not in the full list.
SIM_TOP_BUILD := $(BUILD)/top-sim
SIM_TOP_CI    := dv/tests/top_tests_sim.txt
SIM_TOP_JOBS  ?= 2

# Headings of a list: the last comment line above each block of runs
SIM_HEADINGS := awk '/^[[:space:]]*\#/ { last = $$0; next } \
                     /^[[:space:]]*$$/ { last = ""; next } \
                     last != "" { print last; last = "" }'
# Runs of a list as name and seed
SIM_RUNS := awk '!/^[[:space:]]*(\#|$$)/ { print $$1, $$2 }'

.PHONY: test-top-sim-ci test-top-sim-groups

test-top-sim:
	$(MAKE) test-top VERILATE="$(SIM_VERILATE)" TOP_BUILD=$(SIM_TOP_BUILD) TOP_JOBS=$(SIM_TOP_JOBS)

test-top-sim-ci: test-top-sim-groups
	$(MAKE) test-top VERILATE="$(SIM_VERILATE)" TOP_BUILD=$(SIM_TOP_BUILD) \
	  TOP_TESTS=$(SIM_TOP_CI) TOP_JOBS=$(SIM_TOP_JOBS)

test-top-sim-groups:
	@test -r $(SIM_TOP_CI) || { echo "test-top-sim-ci: $(SIM_TOP_CI) is missing" >&2; exit 1; }
	@mkdir -p $(SIM_TOP_BUILD)
	@$(SIM_HEADINGS) $(TOP_TESTS) | sort -u > $(SIM_TOP_BUILD)/groups_full.txt
	@$(SIM_HEADINGS) $(SIM_TOP_CI) | sort -u > $(SIM_TOP_BUILD)/groups_ci.txt
	@$(SIM_RUNS) $(TOP_TESTS) | sort -u > $(SIM_TOP_BUILD)/runs_full.txt
	@$(SIM_RUNS) $(SIM_TOP_CI) | sort -u > $(SIM_TOP_BUILD)/runs_ci.txt
	@! comm -23 $(SIM_TOP_BUILD)/groups_full.txt $(SIM_TOP_BUILD)/groups_ci.txt | grep . \
	  || { echo "test-top-sim-ci: the groups above have no run in $(SIM_TOP_CI)" >&2; exit 1; }
	@! comm -23 $(SIM_TOP_BUILD)/runs_ci.txt $(SIM_TOP_BUILD)/runs_full.txt | grep . \
	  || { echo "test-top-sim-ci: the runs above are not in $(TOP_TESTS)" >&2; exit 1; }

# -----------------------------------------------------------------------------
# Full-size synthesis with the SRAM macros, timed at the slow corner
# -----------------------------------------------------------------------------
SYNTH_DIR     ?= $(BUILD)/synth
SYNTH_SDC     ?= syn/$(TOP).sdc
SYNTH_THREADS ?= 4
SYNTH_EFFORT  ?= medium
SYNTH_DERATE  ?= 1.05
SYNTH_DEFINES := RYG_SRAM_MACROS
SYNTH_EXTRA   := rtl/common/ryg_sram_macro.sv

# Warnings that stop the target: constraints that were not run or reach no
# clock, latches, several assigns, undriven signals, loops and open inputs
SYNTH_STOP_CODES := SDC-002|SDC-003|SDC-006|SV-226|SV-227|SV-249|WIR-001|WIR-003|WIR-004

# Setup slack of the layout estimate, from note FLOW-040 (negative if missed)
SYNTH_SLACK_SED := -e 's/.*\[FLOW-040\].* is met with \([0-9.]*\) ns to spare.*/\1/p' \
                   -e 's/.*\[FLOW-040\].* is missed by \([0-9.]*\) ns.*/-\1/p'

# Set to stop also on a negative setup slack with ideal clocks and fan-out
# wires, a target of the sequencer and a reference figure of the RLS
SYNTH_IDEAL_TARGET ?=

synth:
	@test -n "$(PDK_ROOT)" || { echo "synth: PDK_ROOT is not set" >&2; exit 2; }
	@mkdir -p $(SYNTH_DIR)
	@$(GATESYN) tools/synth.tcl top $(TOP) filelist $(RTL_F) extra "$(SYNTH_EXTRA)" \
	  define "$(SYNTH_DEFINES)" reset rst_n sdc $(SYNTH_SDC) out $(SYNTH_DIR) \
	  threads $(SYNTH_THREADS) effort $(SYNTH_EFFORT) derate $(SYNTH_DERATE) \
	  > $(SYNTH_DIR)/synth.log 2>&1; status=$$?; cat $(SYNTH_DIR)/synth.log; \
	  if [ $$status -ne 0 ]; then echo "synth: failed, status $$status" >&2; exit 1; fi
	@! grep -E "\[($(SYNTH_STOP_CODES))\]" $(SYNTH_DIR)/synth.log \
	  || { echo "synth: the log holds the warnings above" >&2; exit 1; }
	@slack=$$(sed -n $(SYNTH_SLACK_SED) $(SYNTH_DIR)/synth.log); \
	  line=$$(printf "%-36s %s" "Setup slack, layout estimate (ns)" "$$slack"); \
	  echo "$$line"; echo "$$line" >> $(SYNTH_DIR)/summary.txt; \
	  case "$$slack" in \
	    "") echo "synth: no setup slack in the log" >&2; exit 1 ;; \
	    -*) echo "synth: negative setup slack at the slow corner" >&2; exit 1 ;; \
	  esac
	@test -z "$(SYNTH_IDEAL_TARGET)" || { \
	  slack=$$(sed -n 's/^Setup slack, fan-out wires (ns) *//p' $(SYNTH_DIR)/summary.txt); \
	  case "$$slack" in \
	    "") echo "synth: no fan-out wire setup slack in the summary" >&2; exit 1 ;; \
	    -*) echo "synth: negative setup slack with ideal clocks and fan-out wires" >&2; exit 1 ;; \
	  esac; }

# The sequencer, synthesized and timed the same way in a folder of its own
synth-rrs:
	$(MAKE) synth TOP=$(RRS_TOP) RTL_F=$(RRS_RTL_F) SYNTH_DIR=$(BUILD)/synth-rrs \
	  SYNTH_IDEAL_TARGET=1

# -----------------------------------------------------------------------------
# Layout, gate-level and equivalence fragments
# -----------------------------------------------------------------------------
# The layout fragment comes first, because the equivalence targets are made
# from its list of units
include $(wildcard tools/pnr.mk)
include $(filter-out tools/tools.mk tools/pnr.mk,$(sort $(wildcard tools/*.mk)))
