rtl/rrs/regs/ryg_rrs_llr_scale.sv
rtl/rrs/regs/ryg_rrs_regs.sv
