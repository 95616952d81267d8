rtl/rrs/levels/ryg_rrs_levels.sv
