# =============================================================================
# proof.mk
# apb regs proof and its simulation runs
# =============================================================================

FORMAL_PROOFS       += apb_regs
FORMAL_RTL_apb_regs := rtl/ryg_pkg.sv rtl/common/ryg_fifo.sv rtl/regs/ryg_job_queue.sv \
                       rtl/regs/ryg_apb_regs.sv

FORMAL_SIM_RUNS           += apb_regs
FORMAL_SIM_PROOF_apb_regs := apb_regs
