# =============================================================================
# proof.mk
# hist ram proof and its simulation runs
# =============================================================================

FORMAL_PROOFS       += hist_ram
FORMAL_RTL_hist_ram := rtl/ryg_pkg.sv rtl/common/ryg_ram_1p.sv rtl/hist/ryg_hist_ram.sv

FORMAL_SIM_RUNS           += hist_ram
FORMAL_SIM_PROOF_hist_ram := hist_ram
