# =============================================================================
# hist_ram.sby
# Histogram set ownership and progress proof
# =============================================================================

[options]
mode prove
timeout 240

[engines]
abc pdr

[script]
read_slang -D FORMAL ryg_pkg.sv ryg_ram_1p.sv ryg_hist_ram.sv ryg_hist_ram_formal.sv --top ryg_hist_ram_formal
proc
# Bank read data become free values, so the proof holds whatever the RAM holds
cutpoint t:$memrd_v2
prep -top ryg_hist_ram_formal

[files]
../../../rtl/ryg_pkg.sv
../../../rtl/common/ryg_ram_1p.sv
../../../rtl/hist/ryg_hist_ram.sv
ryg_hist_ram_formal.sv
