rtl/chk/ryg_cover_chk.sv
rtl/chk/ryg_cover_regs_chk.sv
rtl/chk/ryg_cover_queue_chk.sv
rtl/chk/ryg_cover_sweep_chk.sv
rtl/chk/ryg_cover_seq_chk.sv
rtl/chk/ryg_cover_delta_chk.sv
rtl/chk/ryg_cover_hist_chk.sv
rtl/chk/ryg_cover_llr_chk.sv
rtl/chk/ryg_cover_fetch_chk.sv
rtl/chk/ryg_cover_writer_chk.sv
