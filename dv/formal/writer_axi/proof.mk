# =============================================================================
# proof.mk
# result writer proof and its simulation run
# =============================================================================

FORMAL_PROOFS         += writer_axi
FORMAL_RTL_writer_axi := rtl/ryg_pkg.sv rtl/common/ryg_fifo.sv rtl/writer/ryg_writer_cursor.sv \
                         rtl/writer/ryg_writer_job.sv rtl/writer/ryg_writer_arbiter.sv \
                         rtl/writer/ryg_writer_axi.sv

FORMAL_SIM_RUNS             += writer_axi
FORMAL_SIM_PROOF_writer_axi := writer_axi
