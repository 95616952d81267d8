# =============================================================================
# apb_regs.sby
# Register file ready, error and command proof
# =============================================================================

[options]
mode prove
depth 3
timeout 240

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL ryg_pkg.sv ryg_fifo.sv ryg_job_queue.sv ryg_apb_regs.sv ryg_apb_regs_formal.sv --top ryg_apb_regs_formal
prep -top ryg_apb_regs_formal

[files]
../../../rtl/ryg_pkg.sv
../../../rtl/common/ryg_fifo.sv
../../../rtl/regs/ryg_job_queue.sv
../../../rtl/regs/ryg_apb_regs.sv
ryg_apb_regs_formal.sv
