rtl/rrs/intake/ryg_rrs_intake.sv
