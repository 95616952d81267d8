# =============================================================================
# formal_sim.mk
# Formal simulation runs under the team simulator
# =============================================================================

FORMAL_TEAM_BUILD   := $(BUILD)/formal-sim-team
FORMAL_TEAM_TARGETS := $(addprefix formal-sim-team-,$(FORMAL_SIM_RUNS))
FORMAL_TEAM_SEED    ?= $(FORMAL_SIM_SEED)

.PHONY: formal-sim-team $(FORMAL_TEAM_TARGETS)

# -----------------------------------------------------------------------------
# Every run that the proof folders list, in four states
# -----------------------------------------------------------------------------
# Verilator's -G parameters carry over unchanged, because Poppy takes the same
# option. The run passes only with exit 0 and the testbench's PASS line.
formal-sim-team: $(FORMAL_TEAM_TARGETS)
	@test -n "$(FORMAL_SIM_RUNS)" || { echo "formal-sim-team: no runs listed" >&2; exit 1; }
	@echo "formal-sim-team: $(words $(FORMAL_SIM_RUNS)) runs passed"

$(FORMAL_TEAM_TARGETS): formal-sim-team-%:
	@test -n "$(FORMAL_SIM_PROOF_$*)" || { echo "formal-sim-team: $* names no proof" >&2; exit 1; }
	@mkdir -p $(FORMAL_TEAM_BUILD)/$*
	@printf '%s\n' $(FORMAL_RTL_$(FORMAL_SIM_PROOF_$*)) \
	  $(addprefix $(FORMAL_DIR)/$(FORMAL_SIM_PROOF_$*)/ryg_$(FORMAL_SIM_PROOF_$*)_formal,\
	    .sv _sva.sv _tb.sv) > $(FORMAL_TEAM_BUILD)/$*/files.f
	@echo "formal-sim-team: $*"
	@$(POPPY) sim -f $(FORMAL_TEAM_BUILD)/$*/files.f --top ryg_$(FORMAL_SIM_PROOF_$*)_formal_tb \
	  $(FORMAL_SIM_PARAMS_$*) --seed $(FORMAL_TEAM_SEED) --build-threads 2 \
	  > $(FORMAL_TEAM_BUILD)/$*/run.log 2>&1; status=$$?; \
	  tail -n 20 $(FORMAL_TEAM_BUILD)/$*/run.log; \
	  if [ $$status -ne 0 ]; then echo "formal-sim-team: $* exited with $$status" >&2; exit 1; fi; \
	  grep -q '^PASS ' $(FORMAL_TEAM_BUILD)/$*/run.log \
	    || { echo "formal-sim-team: $* printed no PASS line" >&2; exit 1; }
