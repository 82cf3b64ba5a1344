TESTS += keystream
keystream_TOP   := tb_igp_keystream
keystream_FLIST := rtl/keystream/keystream.f dv/unit/keystream/tb.f
keystream_GEN   := $(PYTHON) dv/unit/keystream/gen_vectors.py --out $(BUILD)/keystream --seed 1
keystream_ARGS  := +vectors=.
keystream_SEED  := 1
