# SRAM macros behind the RAM wrappers, read by every flow configuration and by the timing script
SRAMS := RM_IHPSG13_1P_512x64_c2_bm_bist RM_IHPSG13_1P_512x16_c2_bm_bist \
         RM_IHPSG13_1P_256x64_c2_bm_bist RM_IHPSG13_1P_256x16_c2_bm_bist \
         RM_IHPSG13_1P_64x64_c2_bm_bist RM_IHPSG13_2P_1024x32_c2_bm_bist \
         RM_IHPSG13_2P_64x22_c2 RM_IHPSG13_2P_64x32_c2
export CB_SRAMS := $(SRAMS)
