TESTS += gmd
gmd_TOP   := tb_igp_gmd
gmd_FLIST := rtl/gmd/gmd.f dv/unit/gmd/tb.f
gmd_GEN   := $(PYTHON) dv/unit/gmd/gen_vectors.py --out $(BUILD)/gmd --size full --seed 1
gmd_ARGS  := +vectors=vectors.hex
gmd_SEED  := 1

TESTS += gmd_small
gmd_small_TOP   := tb_igp_gmd_small
gmd_small_FLIST := rtl/gmd/gmd.f dv/unit/gmd/tb_small.f
gmd_small_GEN   := $(PYTHON) dv/unit/gmd/gen_vectors.py --out $(BUILD)/gmd_small --size small --seed 2
gmd_small_ARGS  := +vectors=vectors.hex
gmd_small_SEED  := 2

TESTS += gmd_four
gmd_four_TOP   := tb_igp_gmd_four
gmd_four_FLIST := rtl/gmd/gmd.f dv/unit/gmd/tb_four.f
gmd_four_GEN   := $(PYTHON) dv/unit/gmd/gen_vectors.py --out $(BUILD)/gmd_four --size four --seed 3
gmd_four_ARGS  := +vectors=vectors.hex
gmd_four_SEED  := 3
