# Line, branch and cover-point coverage in Verilator

COV_BUILD := $(BUILD)/cov
COV_MIN   := 90

# The idle test runs its own toggle-coverage build over an idle window and reaches
# no statement that the other tests miss, so it is left out to save a build.
COV_TESTS   = $(filter-out idle,$(TESTS))
COV_VSHARES = $(sort $(foreach t,$(COV_TESTS),$($(t)_VSHARE)))

# A bind that names a signal the design no longer has would get an implicit
# one-bit net and count the wrong cycles, so cover builds refuse implicit nets
VLT_COVER_FLAGS := --coverage-line --coverage-user -Wwarn-IMPLICIT -Werror-IMPLICIT

# Instrument every Verilator build of the sub-make and add the cover points
ifdef IGP_COVERAGE
VLT_FLAGS += $(VLT_COVER_FLAGS)
$(foreach t,$(TESTS),$(eval $(t)_FLIST += dv/coverage/cover.f))
$(foreach v,$(sort $(foreach t,$(TESTS),$($(t)_VSHARE))),$(eval VSHARE_$(v)_FLIST += dv/coverage/cover.f))
endif

# With TEST_COVERAGE=1, make test builds the Verilator models of the covered tests
# with the same points, and make coverage then reports the data of those runs. The
# simulator's file lists stay without the cover modules.
VLT_COVER_LIST = true
ifdef TEST_COVERAGE
ifndef IGP_COVERAGE
VLT_COVER_ARGS = $(if $(filter $(1),$(COV_TESTS)),$(VLT_COVER_FLAGS) -f cover_files.f)
VLT_COVER_LIST = $(if $(filter $(1),$(COV_TESTS)),\
  $(PYTHON) dv/scripts/flatten_f.py $(CURDIR) dv/coverage/cover.f > $(BUILD)/$(1)/cover_all.f && \
  grep -vxF -f $(BUILD)/$(1)/files.f $(BUILD)/$(1)/cover_all.f > $(BUILD)/$(1)/cover_files.f,true)
$(foreach v,$(COV_VSHARES),$(eval VSHARE_$(v)_FLIST += dv/coverage/cover.f))
$(foreach v,$(COV_VSHARES),$(eval VSHARE_$(v)_VFLAGS += $(VLT_COVER_FLAGS)))
endif
endif

# Start the longest runs first
COV_ORDER = $(filter top_agree,$(COV_TESTS)) $(filter-out top_agree,$(COV_TESTS))

.PHONY: coverage
ifdef TEST_COVERAGE
coverage:
	@rm -rf $(COV_BUILD)/annotate; mkdir -p $(COV_BUILD)
	@echo "coverage: reading the Verilator runs of make test in $(BUILD)"
	@$(PYTHON) dv/coverage/report.py --flist rtl/igp.f --exclusions dv/coverage/exclusions.txt \
	  --cover-dir rtl --cover-dir dv/coverage --min $(COV_MIN) --results $(BUILD)/results \
	  --merged $(COV_BUILD)/merged.dat --annotate $(COV_BUILD)/annotate \
	  $(foreach t,$(COV_TESTS),$(t)=$(BUILD)/$(t)/coverage.dat)
else
coverage:
	@rm -rf $(COV_BUILD)/results $(COV_BUILD)/annotate; mkdir -p $(COV_BUILD)/results
	@rm -f $(foreach t,$(COV_TESTS),$(COV_BUILD)/$(t)/coverage.dat)
	@echo "coverage: building and generating $(words $(COV_TESTS)) tests"
	@$(MAKE) --no-print-directory -k -j$(JOBS) BUILD=$(COV_BUILD) IGP_COVERAGE=1 \
	  $(addprefix vshare-,$(COV_VSHARES)) $(addprefix gen-,$(COV_ORDER)) 2>&1 | \
	  tee $(COV_BUILD)/prepare.log | grep --line-buffered -E '^vshare-|FAIL|Error' ; true
	@echo "coverage: running $(words $(COV_TESTS)) tests in Verilator"
	@$(MAKE) --no-print-directory -k -j$(JOBS) BUILD=$(COV_BUILD) IGP_COVERAGE=1 VSHARE_BUILT=1 \
	  $(addprefix vlt-,$(COV_ORDER)) 2>&1 | \
	  tee $(COV_BUILD)/runs.log | grep --line-buffered -E '^vlt-.*: (PASS|FAIL)' ; true
	@$(PYTHON) dv/coverage/report.py --flist rtl/igp.f --exclusions dv/coverage/exclusions.txt \
	  --cover-dir rtl --cover-dir dv/coverage --min $(COV_MIN) --results $(COV_BUILD)/results \
	  --merged $(COV_BUILD)/merged.dat --annotate $(COV_BUILD)/annotate \
	  $(foreach t,$(COV_TESTS),$(t)=$(COV_BUILD)/$(t)/coverage.dat)
endif
