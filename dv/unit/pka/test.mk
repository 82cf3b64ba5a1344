# Public-key engine: two MEASUREs, an ATTEST_KEY and an ATTEST_SIGN at full size, a
# deposit in one copy of d and of k, and a signature with s = 0, the last three
# repeating the trace of their clean command
TESTS += pka
pka_TOP   := tb_igp_pka
pka_FLIST := rtl/common/common.f rtl/pka/pka.f dv/unit/pka/tb.f
pka_GEN   := $(PYTHON) dv/unit/pka/gen_vectors.py --suite ci --out $(BUILD)/pka --seed 1
pka_ARGS  := +cases=cases.hex
pka_SEED  := 1

# The rest of the engine's test plan, about 125 million cycles, outside CI
pka_full_TOP   := tb_igp_pka
pka_full_FLIST := $(pka_FLIST)
pka_full_GEN   := $(PYTHON) dv/unit/pka/gen_vectors.py --suite full --out $(BUILD)/pka_full --seed 2
pka_full_ARGS  := +cases=cases.hex
pka_full_SEED  := 2

.PHONY: pka-full
pka-full: run-pka_full
