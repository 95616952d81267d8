# =============================================================================
# proof.mk
# job queue proof and its simulation runs
# =============================================================================

FORMAL_PROOFS        += job_queue
FORMAL_RTL_job_queue := rtl/ryg_pkg.sv rtl/common/ryg_fifo.sv rtl/regs/ryg_job_queue.sv

FORMAL_SIM_RUNS            += job_queue
FORMAL_SIM_PROOF_job_queue := job_queue
