TESTS += keccak
keccak_TOP   := tb_igp_keccak
keccak_FLIST := rtl/keccak/keccak.f rtl/keystream/keystream.f rtl/vault/vault.f dv/unit/keccak/tb.f
keccak_GEN   := $(PYTHON) dv/unit/keccak/gen_vectors.py --out $(BUILD)/keccak --seed 1
keccak_ARGS  := +ops=ops.hex +lanes=lanes.hex
keccak_SEED  := 1

# First-order leakage: fixed against random secrets, every flip-flop bit in every cycle
KECCAK_LEAK_FLIST := rtl/keccak/keccak.f rtl/keystream/keystream.f dv/unit/keccak/leak.f

# Flop list and the include path of its vector
define keccak_leak_gen
$(PYTHON) dv/unit/keccak/list_leak_flops.py --out $(BUILD)/$(1) && \
echo "+incdir+$(CURDIR)/$(BUILD)/$(1)" >> $(BUILD)/$(1)/files.f
endef

TESTS += keccak_leak
keccak_leak_TOP   := tb_igp_keccak_leak
keccak_leak_FLIST := $(KECCAK_LEAK_FLIST)
keccak_leak_GEN   := $(call keccak_leak_gen,keccak_leak)
keccak_leak_ARGS  := +runs=1000
keccak_leak_SEED  := 1

# Ten thousand runs in each group, Verilator only, not in CI
keccak_leak_campaign_TOP   := tb_igp_keccak_leak
keccak_leak_campaign_FLIST := $(KECCAK_LEAK_FLIST)
keccak_leak_campaign_GEN   := $(call keccak_leak_gen,keccak_leak_campaign)
keccak_leak_campaign_ARGS  := +runs=10000
keccak_leak_campaign_SEED  := 2

.PHONY: keccak-leak
keccak-leak:
	@$(MAKE) --no-print-directory gen-keccak_leak_campaign
	@$(MAKE) --no-print-directory vlt-keccak_leak_campaign
