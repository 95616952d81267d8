rtl/rrs/cmd/ryg_rrs_cmd.sv
