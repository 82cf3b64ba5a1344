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

# RO mode, with words driven straight into the engine
TESTS += enroll_ro
enroll_ro_TOP   := tb_igp_enroll_ro
enroll_ro_FLIST := rtl/common/common.f rtl/enroll/enroll.f dv/unit/enroll/tb_ro.f
enroll_ro_GEN   := $(PYTHON) dv/unit/enroll/gen_vectors.py --ro --out $(BUILD)/enroll_ro --seed 3
enroll_ro_ARGS  := +igp_ram_random
enroll_ro_SEED  := 3
