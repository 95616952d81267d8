# =============================================================================
# proof.mk
# seq handshake proof and its simulation runs
# =============================================================================

FORMAL_PROOFS            += seq_handshake
FORMAL_RTL_seq_handshake := rtl/ryg_pkg.sv rtl/seq/ryg_offset_encode.sv \
                            rtl/seq/ryg_feature_table.sv rtl/seq/ryg_cmd_seq.sv

FORMAL_SIM_RUNS                += seq_handshake
FORMAL_SIM_PROOF_seq_handshake := seq_handshake
