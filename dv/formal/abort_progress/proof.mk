# =============================================================================
# proof.mk
# abort to idle proof and its simulation run
# =============================================================================

FORMAL_PROOFS             += abort_progress
FORMAL_RTL_abort_progress := rtl/ryg_pkg.sv rtl/common/ryg_fifo.sv \
                             rtl/sweep/ryg_sweep_desc_check.sv rtl/sweep/ryg_sweep_request.sv \
                             rtl/sweep/ryg_sweep_bisect.sv rtl/sweep/ryg_sweep_page_track.sv \
                             rtl/sweep/ryg_sweep_ctrl.sv

FORMAL_SIM_RUNS                 += abort_progress
FORMAL_SIM_PROOF_abort_progress := abort_progress
