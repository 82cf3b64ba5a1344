rtl/pkg/igp_pkg.sv
dv/unit/wram/RM_IHPSG13_1P_256x64_c2_bm_bist.sv
dv/gate/tb_igp_reset_x.sv
