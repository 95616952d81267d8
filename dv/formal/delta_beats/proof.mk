# =============================================================================
# proof.mk
# delta beats proof and its simulation runs
# =============================================================================

FORMAL_PROOFS          += delta_beats
FORMAL_RTL_delta_beats := rtl/ryg_pkg.sv rtl/common/ryg_fifo.sv rtl/common/ryg_ram_1p.sv \
                          rtl/delta/ryg_delta_pkg.sv rtl/delta/ryg_popcount64.sv \
                          rtl/delta/ryg_delta_intake.sv rtl/delta/ryg_delta_context.sv \
                          rtl/delta/ryg_delta_state_fetch.sv rtl/delta/ryg_delta_class_fetch.sv \
                          rtl/delta/ryg_delta_cell_logic.sv rtl/delta/ryg_delta_cell.sv \
                          rtl/delta/ryg_delta_count.sv

FORMAL_SIM_RUNS              += delta_beats
FORMAL_SIM_PROOF_delta_beats := delta_beats
