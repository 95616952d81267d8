rtl/rrs/regs/ryg_rrs_regs.sv
