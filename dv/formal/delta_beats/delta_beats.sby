# =============================================================================
# delta_beats.sby
# Delta engine beat accounting proof
# =============================================================================

[tasks]
accounting
rate

[options]
accounting: mode prove
accounting: depth 4
rate: mode bmc
rate: depth 15
timeout 240

[engines]
accounting: smtbmc bitwuzla
rate: abc bmc3

[script]
accounting: read_slang -D FORMAL -D BEAT_ROOM_ASSUMED -G DataBits=2 ryg_pkg.sv ryg_fifo.sv ryg_ram_1p.sv ryg_delta_pkg.sv ryg_delta_intake.sv ryg_delta_context.sv ryg_delta_state_fetch.sv ryg_delta_class_fetch.sv ryg_delta_cell_logic.sv ryg_delta_cell.sv ryg_popcount64.sv ryg_delta_count.sv ryg_delta_beats_formal.sv --top ryg_delta_beats_formal
rate: read_slang -D FORMAL -G DataBits=2 ryg_pkg.sv ryg_fifo.sv ryg_ram_1p.sv ryg_delta_pkg.sv ryg_delta_intake.sv ryg_delta_context.sv ryg_delta_state_fetch.sv ryg_delta_class_fetch.sv ryg_delta_cell_logic.sv ryg_delta_cell.sv ryg_popcount64.sv ryg_delta_count.sv ryg_delta_beats_formal.sv --top ryg_delta_beats_formal
proc
# Page-state reads become free values, so the proof holds whatever the RAM holds
cutpoint t:$memrd_v2 r:MEMID=*u_state_ram* %i
prep -top ryg_delta_beats_formal
# Split the wide words so that the bits the beat path never reads drop out
memory_map
opt -full
splitcells
opt_clean

[files]
../../../rtl/ryg_pkg.sv
../../../rtl/common/ryg_fifo.sv
../../../rtl/common/ryg_ram_1p.sv
../../../rtl/delta/ryg_delta_pkg.sv
../../../rtl/delta/ryg_delta_intake.sv
../../../rtl/delta/ryg_delta_context.sv
../../../rtl/delta/ryg_delta_state_fetch.sv
../../../rtl/delta/ryg_delta_class_fetch.sv
../../../rtl/delta/ryg_delta_cell_logic.sv
../../../rtl/delta/ryg_delta_cell.sv
../../../rtl/delta/ryg_popcount64.sv
../../../rtl/delta/ryg_delta_count.sv
ryg_delta_beats_formal.sv
