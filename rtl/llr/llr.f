rtl/llr/ryg_log2_rom.sv
rtl/llr/ryg_log2_corr_rom.sv
rtl/llr/ryg_log2.sv
rtl/llr/ryg_llr_valley.sv
