rtl/sweep/ryg_sweep_desc_check.sv
rtl/sweep/ryg_sweep_bisect.sv
rtl/sweep/ryg_sweep_request.sv
rtl/sweep/ryg_sweep_page_track.sv
rtl/sweep/ryg_sweep_ctrl.sv
