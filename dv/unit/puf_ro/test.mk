TESTS += puf_ro
puf_ro_TOP   := tb_igp_puf_ro
puf_ro_FLIST := dv/unit/puf_ro/tb.f
puf_ro_SEED  := 1

TESTS += puf_ro_small
puf_ro_small_TOP   := tb_igp_puf_ro_small
puf_ro_small_FLIST := dv/unit/puf_ro/tb_small.f
puf_ro_small_SEED  := 2
