rtl/rrs/soft/ryg_rrs_soft_buf.sv
