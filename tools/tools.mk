# =============================================================================
# tools.mk
# Commands of the team's synthesis and simulation tools
# =============================================================================

GATESYN      ?= gatesyn
SIM_VERILATE ?= poppy verilate

.PHONY: elab test-top-sim

# -----------------------------------------------------------------------------
# Elaboration check: no latch, loop, undriven or multiply driven net
# -----------------------------------------------------------------------------
elab:
	$(GATESYN) lint --top $(TOP) --rules chip --no-latches -f $(RTL_F)

# -----------------------------------------------------------------------------
# Top-level tests built by the team simulator's Verilator front end
# -----------------------------------------------------------------------------
test-top-sim:
	$(MAKE) test-top VERILATE="$(SIM_VERILATE)" TOP_BUILD=$(BUILD)/top-sim
