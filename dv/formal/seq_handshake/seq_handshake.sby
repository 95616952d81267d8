# =============================================================================
# seq_handshake.sby
# Sequencer PHY handshake proof
# =============================================================================

[options]
mode prove
depth 3
timeout 240

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL ryg_pkg.sv ryg_offset_encode.sv ryg_feature_table.sv ryg_cmd_seq.sv ryg_seq_handshake_formal.sv --top ryg_seq_handshake_formal
prep -top ryg_seq_handshake_formal

[files]
../../../rtl/ryg_pkg.sv
../../../rtl/seq/ryg_offset_encode.sv
../../../rtl/seq/ryg_feature_table.sv
../../../rtl/seq/ryg_cmd_seq.sv
ryg_seq_handshake_formal.sv
