-f dv/unit/puf_ro/tb.f
dv/unit/puf_ro/tb_igp_puf_ro_small.sv
