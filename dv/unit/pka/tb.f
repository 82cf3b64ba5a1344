+incdir+dv/unit/pka
dv/unit/pka/tb_igp_pka.sv
dv/sva/igp_pka_sva.sv
