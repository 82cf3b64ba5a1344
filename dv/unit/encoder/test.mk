TESTS += encoder
encoder_TOP   := tb_igp_encoder
encoder_FLIST := rtl/encoder/encoder.f dv/unit/encoder/tb.f
encoder_GEN   := $(PYTHON) dv/unit/encoder/gen_vectors.py --out $(BUILD)/encoder --seed 1
encoder_SEED  := 1

# Fixed against random response in the rebuild lanes, Welch's t on the centred
# square of each lane register's toggle count
TESTS += encoder_leak
encoder_leak_TOP   := tb_igp_encoder_leak
encoder_leak_FLIST := rtl/encoder/encoder.f dv/unit/encoder/tb_leak.f
encoder_leak_GEN   := $(PYTHON) dv/unit/encoder/gen_leak.py --out $(BUILD)/encoder_leak --seed 1 --runs 300
encoder_leak_SEED  := 1
