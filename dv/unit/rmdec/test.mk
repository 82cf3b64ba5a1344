# RM soft decoder at RM(1,6), both levels
TESTS += rmdec
rmdec_TOP   := tb_igp_rm_dec
rmdec_FLIST := rtl/rmdec/rmdec.f dv/unit/rmdec/tb.f
rmdec_GEN   := $(PYTHON) dv/unit/rmdec/gen_vectors.py --m 6 --seed 1 --out $(BUILD)/rmdec
rmdec_ARGS  := +vectors=vectors.hex
rmdec_SEED  := 1

# The same unit at RM(1,4), one cycle per stage
TESTS += rmdec_small
rmdec_small_TOP   := tb_igp_rm_dec
rmdec_small_FLIST := dv/unit/rmdec/small.f rtl/rmdec/rmdec.f dv/unit/rmdec/tb.f
rmdec_small_GEN   := $(PYTHON) dv/unit/rmdec/gen_vectors.py --m 4 --seed 2 --out $(BUILD)/rmdec_small
rmdec_small_ARGS  := +vectors=vectors.hex
rmdec_small_SEED  := 2
