+define+IGP_SRAM_MACRO
+define+IGP_SG13G2
-f rtl/igp.f
rtl/common/igp_cg_cell_sg13g2.sv
