# Igil-PUF build

BUILD  ?= build
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang

.DEFAULT_GOAL := all

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
include syn/share_check.mk

TESTS :=
PYTESTS :=
-include $(sort $(wildcard dv/unit/*/test.mk))
-include dv/top/test.mk
-include dv/idle/test.mk
-include dv/model/test.mk
include formal/formal.mk

LINT_LISTS := $(sort $(wildcard rtl/*.f rtl/*/*.f))

VLT_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
             --x-assign unique --x-initial unique -O2 -j 4

include dv/coverage/coverage.mk

.PHONY: all lint test elab clean test-list
all: lint test elab

test-list:
	@echo $(TESTS)

# Lint every shipped file list with Verilator and slang
lint:
	@$(PYTHON) dv/scripts/lint.py --verilator $(VERILATOR) --slang $(SLANG) --build $(BUILD)/lint

# Structural check of the full design
elab:
	@mkdir -p $(BUILD)/elab
	@echo "elab: reading rtl/igp.f"
	@$(call ELAB_RUN,igp_top,rtl/igp.f) > $(BUILD)/elab/elab.log 2>&1; rc=$$?; \
	  $(PYTHON) $(ELAB_CHECK) $(BUILD)/elab/elab.log || rc=1; \
	  if [ $$rc -eq 0 ]; then echo "elab: passed"; else echo "elab: FAILED"; fi; exit $$rc

# Self-checking tests, each in the simulator and in Verilator
JOBS ?= 4
VSHARES = $(sort $(foreach t,$(TESTS),$($(t)_VSHARE)))

# Start the longest runs first, so that the last ones to start are short
TEST_FIRST := top_ro_agree top_ro_health regs top_agree pair idle top_ro top_wipe puf_ro_small wram_macro
TEST_ORDER  = $(foreach t,$(TEST_FIRST),$(filter $(t),$(TESTS))) $(filter-out $(TEST_FIRST),$(TESTS))

# One graph for the whole run: each test's two simulator runs wait only for its own
# inputs and, in Verilator, for its shared build, so builds overlap the runs
ifdef TEST_GRAPH
$(foreach t,$(TESTS),$(eval sim-$(t) vlt-$(t): gen-$(t)))
$(foreach t,$(TESTS),$(if $($(t)_VSHARE),$(eval vlt-$(t): vshare-$($(t)_VSHARE))))
endif

test:
	@rm -rf $(BUILD)/results; mkdir -p $(BUILD)/results
	@rm -f $(foreach t,$(TESTS),$(BUILD)/$(t)/coverage.dat)
	@$(MAKE) --no-print-directory -k -j$(JOBS) TEST_GRAPH=1 VSHARE_BUILT=1 \
	  $(foreach t,$(TEST_ORDER),vlt-$(t) sim-$(t)) $(addprefix py-,$(PYTESTS)) ; true
	@$(PYTHON) dv/scripts/summary.py $(BUILD)/results $(addprefix py-,$(PYTESTS)) $(foreach t,$(TESTS),sim-$(t) vlt-$(t))

# Python checks: PYTESTS += NAME with NAME_CMD
py-%:
	@mkdir -p $(BUILD)/$* $(BUILD)/results
	@echo "py-$*: $($*_CMD)"
	@$($*_CMD) > $(BUILD)/$*/py.log 2>&1; rc=$$?; tail -n 15 $(BUILD)/$*/py.log; \
	  echo $$rc > $(CURDIR)/$(BUILD)/results/py-$*; \
	  if [ $$rc -eq 0 ]; then echo "py-$*: PASS"; else echo "py-$*: FAIL"; fi; exit $$rc

run-%:
	@$(MAKE) --no-print-directory gen-$*
	@$(if $(and $($*_VSHARE),$(if $(VSHARE_BUILT),,1)),$(MAKE) --no-print-directory vshare-$($*_VSHARE) ;,)\
	  $(MAKE) --no-print-directory sim-$* ; $(MAKE) --no-print-directory vlt-$*

# One test: gen-T writes its file list and inputs, sim-T and vlt-T run it
gen-%:
	@mkdir -p $(BUILD)/$*
	@$(PYTHON) dv/scripts/flatten_f.py $(CURDIR) $($*_FLIST) > $(BUILD)/$*/files.f
	@$(call VLT_COVER_LIST,$*)
	$(if $($*_GEN),$($*_GEN),@true)

sim-%:
	@mkdir -p $(BUILD)/$* $(BUILD)/results
	@echo "sim-$*: running $($*_TOP) in $(SIM_NAME)"
	@cd $(BUILD)/$* && $(call SIM_RUN,files.f,$($*_TOP),$(or $($*_SEED),1),$($*_ARGS)) > sim.log 2>&1; \
	  rc=$$?; tail -n 15 sim.log; echo $$rc > $(CURDIR)/$(BUILD)/results/sim-$*; \
	  if [ $$rc -eq 0 ]; then echo "sim-$*: PASS"; else echo "sim-$*: FAIL"; fi; exit $$rc

# The shared Verilator build of one test, if it has one
vbuild-%:
	@$(if $($*_VSHARE),$(MAKE) --no-print-directory vshare-$($*_VSHARE),true)

# One Verilator build shared by the tests that name it in NAME_VSHARE
vshare-%:
	@mkdir -p $(BUILD)/vshare/$*
	@echo "vshare-$*: building $(VSHARE_$*_TOP) in Verilator"
	@$(PYTHON) dv/scripts/flatten_f.py $(CURDIR) $(VSHARE_$*_FLIST) > $(BUILD)/vshare/$*/files.f
	@cd $(BUILD)/vshare/$* && flock build.lock $(VERILATOR) $(VLT_FLAGS) $(VSHARE_$*_VFLAGS) -f files.f \
	  --top-module $(VSHARE_$*_TOP) -Mdir vlt -o sim > vlt_build.log 2>&1 || \
	  (tail -n 30 vlt_build.log; echo "vshare-$*: FAIL (build)"; exit 1)

vlt-%:
	@mkdir -p $(BUILD)/$*/vlt $(BUILD)/results
	@$(if $($*_VSHARE),test -x $(BUILD)/vshare/$($*_VSHARE)/vlt/sim || \
	  (echo "vlt-$*: FAIL (shared build $($*_VSHARE) missing)"; echo 1 > $(CURDIR)/$(BUILD)/results/vlt-$*; exit 1),\
	  echo "vlt-$*: building $($*_TOP) in Verilator"; cd $(BUILD)/$* && \
	  $(VERILATOR) $(VLT_FLAGS) $($*_VFLAGS) \
	  -f files.f $(call VLT_COVER_ARGS,$*) --top-module $($*_TOP) -Mdir vlt -o sim > vlt_build.log 2>&1 || (tail -n 30 vlt_build.log; \
	  echo 1 > $(CURDIR)/$(BUILD)/results/vlt-$*; echo "vlt-$*: FAIL (build)"; exit 1))
	@cd $(BUILD)/$* && $(if $($*_VSHARE),$(CURDIR)/$(BUILD)/vshare/$($*_VSHARE)/vlt/sim,./vlt/sim) \
	  +verilator+seed+$(or $($*_SEED),1) +verilator+rand+reset+2 $($*_ARGS) > vlt.log 2>&1; \
	  rc=$$?; tail -n 15 vlt.log; echo $$rc > $(CURDIR)/$(BUILD)/results/vlt-$*; \
	  if [ $$rc -eq 0 ]; then echo "vlt-$*: PASS"; else echo "vlt-$*: FAIL"; fi; exit $$rc

clean:
	rm -rf $(BUILD)

# Deliberate test bugs: each enabled row of dv/mutants/table.csv must be caught by its test
.PHONY: mutants mutants-all
mutants:
	@$(PYTHON) dv/mutants/run.py --python $(PYTHON) --build $(BUILD)/mutants --jobs $(JOBS)

mutants-all:
	@$(PYTHON) dv/mutants/run.py --python $(PYTHON) --build $(BUILD)/mutants --jobs $(JOBS) --all
