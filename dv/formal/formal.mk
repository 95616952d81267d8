# =============================================================================
# formal.mk
# Formal proofs and their simulation runs
# =============================================================================

SBY       ?= sby
VERILATOR ?= verilator

FORMAL_DIR       := dv/formal
FORMAL_BUILD     := $(BUILD)/formal
FORMAL_SIM_BUILD := $(BUILD)/formal-sim

# Each proof folder holds a proof.mk that adds its proof, the RTL under it in
# compile order, and its simulation runs with their testbench parameters
FORMAL_PROOFS   :=
FORMAL_SIM_RUNS :=
include $(sort $(wildcard $(FORMAL_DIR)/*/proof.mk))
$(if $(FORMAL_PROOFS),,$(error formal: no proof.mk found under $(FORMAL_DIR)))

FORMAL_TARGETS := $(addprefix formal-proof-,$(FORMAL_PROOFS))
FORMAL_SIM_TARGETS := $(addprefix formal-sim-,$(FORMAL_SIM_RUNS))
FORMAL_SIM_SEED    := 1

# The C++ is built without optimization because the build, not the run, takes the time
FORMAL_SIM_CXX_OPT := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

.PHONY: formal formal-sim $(FORMAL_TARGETS) $(FORMAL_SIM_TARGETS)

# -----------------------------------------------------------------------------
# Proofs
# -----------------------------------------------------------------------------
# sby returns non-zero for a failed, undecided, timed out or broken proof.
formal: $(FORMAL_TARGETS)

$(FORMAL_TARGETS): formal-proof-%:
	@mkdir -p $(FORMAL_BUILD)
	cd $(FORMAL_DIR)/$* && $(SBY) -f -j 2 --prefix $(abspath $(FORMAL_BUILD))/$* $*.sby \
	  > $(abspath $(FORMAL_BUILD))/$*.log 2>&1 \
	  || { grep -E 'DONE|summary' $(abspath $(FORMAL_BUILD))/$*.log; exit 1; }
	@grep -E 'DONE' $(FORMAL_BUILD)/$*.log

# -----------------------------------------------------------------------------
# Concurrent assertions in simulation
# -----------------------------------------------------------------------------
formal-sim: $(FORMAL_SIM_TARGETS)

$(FORMAL_SIM_TARGETS): formal-sim-%:
	@mkdir -p $(FORMAL_SIM_BUILD)/$*
	$(VERILATOR) --binary --timing --assert --quiet -j 2 \
	  -MAKEFLAGS "$(FORMAL_SIM_CXX_OPT) --quiet" \
	  --top-module ryg_$(FORMAL_SIM_PROOF_$*)_formal_tb $(FORMAL_SIM_PARAMS_$*) \
	  --Mdir $(FORMAL_SIM_BUILD)/$* -o Vtb \
	  $(FORMAL_RTL_$(FORMAL_SIM_PROOF_$*)) \
	  $(addprefix $(FORMAL_DIR)/$(FORMAL_SIM_PROOF_$*)/ryg_$(FORMAL_SIM_PROOF_$*)_formal,\
	    .sv _sva.sv _tb.sv) \
	  > $(FORMAL_SIM_BUILD)/$*/build.log 2>&1 || { cat $(FORMAL_SIM_BUILD)/$*/build.log; exit 1; }
	$(FORMAL_SIM_BUILD)/$*/Vtb +verilator+seed+$(FORMAL_SIM_SEED) +verilator+rand+reset+2 \
	  > $(FORMAL_SIM_BUILD)/$*/run.log 2>&1; status=$$?; cat $(FORMAL_SIM_BUILD)/$*/run.log; \
	  test $$status -eq 0 && grep -q '^PASS ' $(FORMAL_SIM_BUILD)/$*/run.log
