TESTS += enroll
enroll_TOP   := tb_igp_enroll
enroll_FLIST := rtl/common/common.f rtl/puf/puf.f rtl/enroll/enroll.f dv/unit/enroll/tb.f
enroll_GEN   := $(PYTHON) dv/unit/enroll/gen_vectors.py --out $(BUILD)/enroll --seed 1
enroll_ARGS  := +igp_ram_random
enroll_SEED  := 1

# The same run with anti-aging off
TESTS += enroll_age_off
enroll_age_off_TOP   := tb_igp_enroll
enroll_age_off_FLIST := $(enroll_FLIST)
enroll_age_off_GEN   := $(PYTHON) dv/unit/enroll/gen_vectors.py --out $(BUILD)/enroll_age_off --seed 1
enroll_age_off_ARGS  := +igp_ram_random +igp_age_off
enroll_age_off_SEED  := 1
