# Release sign-off runs, outside CI

SIGNOFF_OUT = $(BUILD)/signoff
SIGNOFF_STEPS := synth synth-units pnr equiv gate gate-routed share-check
SIGNOFF_TITLE ?= Release runs
SIGNOFF_LOG ?= $(SIGNOFF_OUT)/runs.log
SIGNOFF_TOOLS := $(SYN_TOOL) $(PNR_TOOL) $(EQ_TOOL) $(SIM_TOOL)

.PHONY: signoff signoff-log

# Run every step in order, each to the end even when one before it failed, because
# layout makes its own netlist. The RTL revision is taken before and after the runs.
signoff:
	@rm -rf $(SIGNOFF_OUT); mkdir -p $(SIGNOFF_OUT)
	@$(PYTHON) tools/runs_log.py rtl > $(SIGNOFF_OUT)/rtl_start.txt
	@for tool in $(SIGNOFF_TOOLS); do \
	  case $$tool in $(PNR_TOOL)) $$tool -version;; *) $$tool --version;; esac 2>&1 | head -n 1; \
	done > $(SIGNOFF_OUT)/versions.txt
	@for step in $(SIGNOFF_STEPS); do \
	  echo "signoff: make $$step"; start=$$(date +%s); \
	  $(MAKE) --no-print-directory $$step > $(SIGNOFF_OUT)/$$step.out 2>&1; rc=$$?; \
	  echo "$$rc $$(( $$(date +%s) - start ))" > $(SIGNOFF_OUT)/$$step.rc; \
	  tail -n 2 $(SIGNOFF_OUT)/$$step.out | sed 's/^/  /'; \
	done
	@$(PYTHON) tools/runs_log.py rtl > $(SIGNOFF_OUT)/rtl_end.txt
	@$(MAKE) --no-print-directory signoff-log

# Gather the closing lines of the last sign-off runs into the runs log
signoff-log:
	@$(PYTHON) tools/runs_log.py log --title "$(SIGNOFF_TITLE)" --signoff $(SIGNOFF_OUT) \
	  --steps "$(SIGNOFF_STEPS)" --synth-log $(SYN_OUT)/igp_top/synth.log --pnr-synth-log $(PNR_SYN)/synth.log \
	  --route-logs $(PNR_LOGS) --out $(SIGNOFF_LOG)

# Synthesize the RTL of an earlier revision with the same units kept, in a work tree of
# its own, for the comparison of make synth-units. Only the report by module is used,
# so the run's own slack verdict does not count here. Its script cannot find a register
# path across a kept border, so that report is left out. A unit whose module the
# revision does not have yet is left out of the keep list and named.
SIGNOFF_BASE_REV ?=
SIGNOFF_BASE_TREE ?= $(abspath ../signoff-base)
SIGNOFF_BASE_OUT = $(abspath $(BUILD))/base

.PHONY: signoff-base

signoff-base:
	@test -n "$(SIGNOFF_BASE_REV)" || { echo "signoff-base: FAIL (give SIGNOFF_BASE_REV)"; exit 1; }
	@test ! -e $(SIGNOFF_BASE_TREE) || { echo "signoff-base: FAIL ($(SIGNOFF_BASE_TREE) exists)"; exit 1; }
	@rm -rf $(SIGNOFF_BASE_OUT); mkdir -p $(SIGNOFF_BASE_OUT)
	@for unit in $(SYN_UNITS); do \
	  module=$${unit#*=}; \
	  if git grep -q -E "^module $$module\b" $(SIGNOFF_BASE_REV) -- rtl; then echo $$unit >> $(SIGNOFF_BASE_OUT)/units.txt; \
	  else echo "signoff-base: $$module is not in revision $(SIGNOFF_BASE_REV), so $${unit%%=*} is not kept"; fi; \
	done
	@test -s $(SIGNOFF_BASE_OUT)/units.txt || { echo "signoff-base: FAIL (no unit of SYN_UNITS in $(SIGNOFF_BASE_REV))"; exit 1; }
	@git worktree add --detach $(SIGNOFF_BASE_TREE) $(SIGNOFF_BASE_REV) > /dev/null 2>&1 \
	  || { echo "signoff-base: FAIL (no work tree of $(SIGNOFF_BASE_REV))"; exit 1; }
	@echo "signoff-base: make synth on revision $(SIGNOFF_BASE_REV), output in $(SIGNOFF_BASE_OUT)/synth.out"
	@$(MAKE) --no-print-directory -C $(SIGNOFF_BASE_TREE) synth BUILD=$(SIGNOFF_BASE_OUT) SYN_REPORT_PATH= \
	  SYN_UNITS="$$(tr "\n" " " < $(SIGNOFF_BASE_OUT)/units.txt)" > $(SIGNOFF_BASE_OUT)/synth.out 2>&1; \
	  git worktree remove --force $(SIGNOFF_BASE_TREE)
	@grep -E "^synth: (cells|flip-flops|slow corner setup slack, layout|PASS|FAIL)" $(SIGNOFF_BASE_OUT)/synth.out
	@$(PYTHON) tools/unit_report.py --name signoff-base --report base=$(SIGNOFF_BASE_OUT)/syn/igp_top/slow \
	  --top igp_top $(addprefix --module ,$(filter-out $(SYN_UNIT_MODULES),$(SYN_UNITS_TABLE))) \
	  $$(sed 's/.*=/--module /' $(SIGNOFF_BASE_OUT)/units.txt) | tail -n 1
