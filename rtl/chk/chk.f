rtl/chk/ryg_fifo_chk.sv
rtl/chk/ryg_ram_1p_chk.sv
rtl/chk/ryg_apb_regs_chk.sv
rtl/chk/ryg_job_queue_chk.sv
rtl/chk/ryg_cmd_seq_chk.sv
rtl/chk/ryg_sweep_ctrl_chk.sv
rtl/chk/ryg_delta_engine_chk.sv
rtl/chk/ryg_hist_ram_chk.sv
rtl/chk/ryg_ref_fetch_chk.sv
rtl/chk/ryg_llr_valley_chk.sv
rtl/chk/ryg_result_writer_chk.sv
rtl/chk/ryg_rls_top_chk.sv
