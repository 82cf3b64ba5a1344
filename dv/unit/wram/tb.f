+define+IGP_SRAM_MACRO
-f rtl/common/common.f
dv/unit/wram/RM_IHPSG13_1P_256x64_c2_bm_bist.sv
dv/unit/wram/tb_igp_wram_macro.sv
