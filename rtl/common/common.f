rtl/common/ryg_reset_sync.sv
rtl/common/ryg_fifo.sv
rtl/common/ryg_ram_1p.sv
