# =============================================================================
# fifo.sby
# FIFO order and occupancy proof at several sizes
# =============================================================================

[tasks]
w4_d1
w4_d2
w4_d3
w4_d4
w8_d8
w8_d16

[options]
mode prove
timeout 240
depth 8

[engines]
smtbmc yices

[script]
w4_d1: read_slang -D FORMAL -G Width=4 -G Depth=1 ryg_fifo.sv ryg_fifo_formal.sv --top ryg_fifo_formal
w4_d2: read_slang -D FORMAL -G Width=4 -G Depth=2 ryg_fifo.sv ryg_fifo_formal.sv --top ryg_fifo_formal
w4_d3: read_slang -D FORMAL -G Width=4 -G Depth=3 ryg_fifo.sv ryg_fifo_formal.sv --top ryg_fifo_formal
w4_d4: read_slang -D FORMAL -G Width=4 -G Depth=4 ryg_fifo.sv ryg_fifo_formal.sv --top ryg_fifo_formal
w8_d8: read_slang -D FORMAL -G Width=8 -G Depth=8 ryg_fifo.sv ryg_fifo_formal.sv --top ryg_fifo_formal
w8_d16: read_slang -D FORMAL -G Width=8 -G Depth=16 ryg_fifo.sv ryg_fifo_formal.sv --top ryg_fifo_formal
prep -top ryg_fifo_formal

[files]
../../../rtl/common/ryg_fifo.sv
ryg_fifo_formal.sv
