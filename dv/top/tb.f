+incdir+dv/top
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
dv/sva/igp_pka_sva.sv
dv/sva/igp_attest_sva.sv
