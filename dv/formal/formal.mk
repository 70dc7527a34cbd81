# =============================================================================
# formal.mk : SymbiYosys proofs
# =============================================================================

SBY ?= sby

FORMAL_SBY     = $(sort $(wildcard dv/formal/*/*.sby))
FORMAL_PROOFS  = $(basename $(notdir $(FORMAL_SBY)))
FORMAL_DIR     = $(abspath $(BUILD)/formal)
FORMAL_TIMEOUT ?= 180

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

# Every proof runs, then the summary fails on any proof that did not pass,
# including one that errored, timed out or has no assertion.
formal:
	rm -rf $(FORMAL_DIR) && mkdir -p $(FORMAL_DIR)
	$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix formal-,$(FORMAL_PROOFS))
	$(PYTHON) dv/formal/summary.py $(FORMAL_DIR) $(FORMAL_SBY)

# sby resolves its file list from the folder it runs in
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(FORMAL_DIR)
	-cd $(dir $(filter %/$*.sby,$(FORMAL_SBY))) && \
	  TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(FORMAL_DIR)/$* $*.sby \
	  > $(FORMAL_DIR)/$*.log 2>&1
