rtl/common/igp_cg_cell.sv
rtl/common/igp_cg.sv
dv/unit/pair/tb_igp_dec_pair.sv
