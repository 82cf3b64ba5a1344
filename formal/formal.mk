# Formal proofs: every formal/*/*.sby, each in its own folder under $(BUILD)/formal

FORMAL_TIMEOUT ?= 180
FORMAL_ONLY ?=

.PHONY: formal
formal:
	@$(PYTHON) formal/run.py --build $(BUILD)/formal --jobs $(JOBS) --timeout $(FORMAL_TIMEOUT) \
	  $(if $(FORMAL_ONLY),--only $(FORMAL_ONLY))
