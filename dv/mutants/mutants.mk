# =============================================================================
# mutants.mk : deliberate test bugs against their tests
# =============================================================================

MUTANT_JOBS  ?= $(shell echo $$(( $$(nproc) > 1 ? $$(nproc) / 2 : 1 )))
MUTANT_FLAGS ?=

.PHONY: mutants

mutants:
	$(PYTHON) dv/mutants/run.py --build $(BUILD) --jobs $(MUTANT_JOBS) $(MUTANT_FLAGS)
