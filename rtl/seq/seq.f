rtl/seq/ryg_offset_encode.sv
rtl/seq/ryg_feature_table.sv
rtl/seq/ryg_cmd_seq.sv
