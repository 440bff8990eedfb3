# Single-port SRAM macros of the kit that the RAM wrapper can pick

HSL_SRAM_MACROS := \
  RM_IHPSG13_1P_256x8_c3_bm_bist \
  RM_IHPSG13_1P_256x16_c2_bm_bist \
  RM_IHPSG13_1P_256x32_c2_bm_bist \
  RM_IHPSG13_1P_256x48_c2_bm_bist \
  RM_IHPSG13_1P_256x64_c2_bm_bist \
  RM_IHPSG13_1P_512x8_c3_bm_bist \
  RM_IHPSG13_1P_512x16_c2_bm_bist \
  RM_IHPSG13_1P_512x32_c2_bm_bist \
  RM_IHPSG13_1P_512x64_c2_bm_bist \
  RM_IHPSG13_1P_1024x8_c2_bm_bist \
  RM_IHPSG13_1P_1024x16_c2_bm_bist \
  RM_IHPSG13_1P_1024x32_c2_bm_bist \
  RM_IHPSG13_1P_1024x64_c2_bm_bist \
  RM_IHPSG13_1P_2048x64_c2_bm_bist \
  RM_IHPSG13_1P_4096x8_c3_bm_bist \
  RM_IHPSG13_1P_4096x16_c3_bm_bist
