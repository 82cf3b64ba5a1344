dv/unit/gmd/tb_igp_gmd.sv
dv/unit/gmd/tb_igp_gmd_four.sv
