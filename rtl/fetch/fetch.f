rtl/fetch/ryg_ref_fetch.sv
