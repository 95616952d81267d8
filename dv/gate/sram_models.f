dv/gate/ryg_sram_model.sv
dv/gate/RM_IHPSG13_1P_1024x64_c2_bm_bist.sv
dv/gate/RM_IHPSG13_1P_512x64_c2_bm_bist.sv
dv/gate/RM_IHPSG13_1P_256x64_c2_bm_bist.sv
