dv/models/rsc_sram_model_pkg.sv
dv/models/rsc_sram_1p_model.sv
dv/models/RM_IHPSG13_1P_1024x16_c2_bm_bist.sv
dv/models/RM_IHPSG13_1P_1024x64_c2_bm_bist.sv
dv/models/RM_IHPSG13_1P_1024x8_c2_bm_bist.sv
dv/models/RM_IHPSG13_1P_2048x64_c2_bm_bist.sv
dv/models/RM_IHPSG13_1P_256x48_c2_bm_bist.sv
dv/models/RM_IHPSG13_1P_256x64_c2_bm_bist.sv
dv/models/RM_IHPSG13_1P_4096x16_c3_bm_bist.sv
dv/models/RM_IHPSG13_1P_4096x8_c3_bm_bist.sv
dv/models/RM_IHPSG13_1P_512x64_c2_bm_bist.sv
dv/models/RM_IHPSG13_1P_64x64_c2_bm_bist.sv
dv/models/rsc_sram_2p_model.sv
dv/models/RM_IHPSG13_2P_1024x16_c2_bm_bist.sv
