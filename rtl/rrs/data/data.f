rtl/rrs/data/ryg_rrs_data.sv
