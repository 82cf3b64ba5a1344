+incdir+dv/unit/pka
dv/unit/pka/tb_igp_pka.sv
