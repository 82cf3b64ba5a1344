+incdir+dv/gate
+incdir+dv/top
rtl/pkg/igp_pkg.sv
rtl/keccak/igp_keccak_pkg.sv
dv/top/igp_apb_if.sv
dv/top/igp_ahb_if.sv
dv/top/igp_puf_if.sv
dv/top/igp_ro_if.sv
dv/top/igp_ent_if.sv
dv/top/igp_sl_if.sv
dv/top/igp_ctl_if.sv
dv/top/igp_fault_if.sv
dv/top/igp_tb_pkg.sv
dv/top/tb_igp_top.sv
dv/unit/wram/RM_IHPSG13_1P_256x64_c2_bm_bist.sv
