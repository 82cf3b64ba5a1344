# Decoder pair: fault-free decodes against the model, then single-bit flips of every register
PAIR_FLIST := rtl/pair/pair.f dv/unit/pair/tb.f
PAIR_SYNTH_REPORT ?=

# Words, flip targets and the include path of the flip list
define pair_gen
$(PYTHON) dv/unit/pair/gen_words.py --out $(BUILD)/$(1) $(2) && \
$(PYTHON) dv/unit/pair/list_flops.py --top igp_dec_pair --flist rtl/pair/pair.f --out $(BUILD)/$(1) \
  $(if $(PAIR_SYNTH_REPORT),--synth-report $(PAIR_SYNTH_REPORT)) && \
echo "+incdir+$(CURDIR)/$(BUILD)/$(1)" >> $(BUILD)/$(1)/files.f
endef

TESTS += pair
pair_TOP   := tb_igp_dec_pair
pair_FLIST := $(PAIR_FLIST)
pair_GEN   := $(call pair_gen,pair,--seed 1 --words 6 --special 1)
pair_ARGS  := +words=words.hex +runs=2000 +doubles=300
pair_SEED  := 1

# Every bit in its still-used cycles, Verilator only, not in CI
pair_campaign_TOP   := tb_igp_dec_pair
pair_campaign_FLIST := $(PAIR_FLIST)
pair_campaign_GEN   := $(call pair_gen,pair_campaign,--seed 2 --words 20 --special 3)
pair_campaign_ARGS  := +words=words.hex +runs=20000 +every_bit +doubles=400
pair_campaign_SEED  := 2

.PHONY: pair-campaign
pair-campaign:
	@$(MAKE) --no-print-directory gen-pair_campaign
	@$(MAKE) --no-print-directory vlt-pair_campaign
