rtl/chk/ryg_ram_1p_chk.sv
rtl/rrs/chk/ryg_rrs_regs_chk.sv
rtl/rrs/chk/ryg_rrs_intake_chk.sv
rtl/rrs/chk/ryg_rrs_sched_chk.sv
rtl/rrs/chk/ryg_rrs_sched_deliv_chk.sv
rtl/rrs/chk/ryg_rrs_levels_chk.sv
rtl/rrs/chk/ryg_rrs_cmd_chk.sv
rtl/rrs/chk/ryg_rrs_data_chk.sv
rtl/rrs/chk/ryg_rrs_soft_buf_chk.sv
rtl/rrs/chk/ryg_rrs_top_chk.sv
