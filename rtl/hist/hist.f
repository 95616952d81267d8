rtl/hist/ryg_hist_ram.sv
