# =============================================================================
# mutants.mk : deliberate test bugs against their tests
# =============================================================================

MUTANT_JOBS       ?= $(shell echo $$(( $$(nproc) > 1 ? $$(nproc) / 2 : 1 )))
MUTANT_JOBS_AFTER ?= $(shell nproc)
MUTANT_FLAGS      ?=
MUTANT_TESTS       = $(sort $(shell awk -F'\t' '!/^\#/ && NF == 9 {print $$7}' dv/mutants/mutants.tsv))

.PHONY: mutants

# Beside make test, MUTANT_JOBS run at a time until it finishes and
# MUTANT_JOBS_AFTER from then on
mutants:
	$(PYTHON) dv/mutants/run.py --build $(BUILD) --jobs $(MUTANT_JOBS) \
	  --jobs-after-test $(MUTANT_JOBS_AFTER) $(if $(CCACHE),--cache $(EU_CCACHE_DIR)) $(MUTANT_FLAGS)
