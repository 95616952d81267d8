# =============================================================================
# proof.mk
# fifo proof and its simulation runs
# =============================================================================

FORMAL_PROOFS   += fifo
FORMAL_RTL_fifo := rtl/common/ryg_fifo.sv

FORMAL_SIM_RUNS += fifo_w4_d1 fifo_w4_d3 fifo_w4_d4 fifo_w8_d16

FORMAL_SIM_PROOF_fifo_w4_d1  := fifo
FORMAL_SIM_PROOF_fifo_w4_d3  := fifo
FORMAL_SIM_PROOF_fifo_w4_d4  := fifo
FORMAL_SIM_PROOF_fifo_w8_d16 := fifo

FORMAL_SIM_PARAMS_fifo_w4_d1  := -GWidth=4 -GDepth=1
FORMAL_SIM_PARAMS_fifo_w4_d3  := -GWidth=4 -GDepth=3
FORMAL_SIM_PARAMS_fifo_w4_d4  := -GWidth=4 -GDepth=4
FORMAL_SIM_PARAMS_fifo_w8_d16 := -GWidth=8 -GDepth=16
