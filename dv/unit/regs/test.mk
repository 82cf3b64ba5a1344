TESTS += regs
regs_TOP   := tb_igp_regs
regs_FLIST := rtl/regs/regs.f rtl/alert/alert.f dv/unit/regs/tb.f
regs_SEED  := 1

PYTESTS += regmap
regmap_CMD := $(PYTHON) dv/unit/regs/check_header.py

# Build without C++ optimization: the long straight-line test sequence dominates the build,
# and the run is short either way
regs_VFLAGS := -MAKEFLAGS OPT_FAST=-O0
