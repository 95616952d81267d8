rtl/regs/ryg_apb_regs.sv
rtl/regs/ryg_job_queue.sv
