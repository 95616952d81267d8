# =============================================================================
# job_queue.sby
# Job queue order, reservation and refusal proof
# =============================================================================

[options]
mode prove
depth 3
timeout 240

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL ryg_pkg.sv ryg_fifo.sv ryg_job_queue.sv ryg_job_queue_formal.sv --top ryg_job_queue_formal
prep -top ryg_job_queue_formal

[files]
../../../rtl/ryg_pkg.sv
../../../rtl/common/ryg_fifo.sv
../../../rtl/regs/ryg_job_queue.sv
ryg_job_queue_formal.sv
