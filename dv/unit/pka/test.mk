# Public-key engine: two MEASUREs, an ATTEST_KEY and an ATTEST_SIGN at full size, a
# zeroize and a clear in the first MUL, a deposit in one copy of d and of k, and a
# signature with s = 0, the last three repeating the trace of their clean command

# Cases of one suite, and the engine's data registers with their include path
define pka_gen
$(PYTHON) dv/unit/pka/gen_vectors.py --suite $(2) --seed $(3) --out $(BUILD)/$(1) && \
$(PYTHON) dv/unit/pka/list_pka_flops.py --out $(BUILD)/$(1) && \
echo "+incdir+$(CURDIR)/$(BUILD)/$(1)" >> $(BUILD)/$(1)/files.f
endef

TESTS += pka
pka_TOP   := tb_igp_pka
pka_FLIST := rtl/common/common.f rtl/pka/pka.f dv/unit/pka/tb.f
pka_GEN   := $(call pka_gen,pka,ci,1)
pka_ARGS  := +cases=cases.hex
pka_SEED  := 1

# The rest of the engine's test plan, about 125 million cycles, outside CI
pka_full_TOP   := tb_igp_pka
pka_full_FLIST := $(pka_FLIST)
pka_full_GEN   := $(call pka_gen,pka_full,full,2)
pka_full_ARGS  := +cases=cases.hex
pka_full_SEED  := 2

.PHONY: pka-full
pka-full: run-pka_full
