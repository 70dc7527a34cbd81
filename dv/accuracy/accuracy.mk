# =============================================================================
# accuracy.mk : min-sum accuracy against floating belief propagation
# =============================================================================

ACC_FILES  = -f rtl/pkg/files.f -f dv/model/files.f
ACC_BENCH  = $(BUILD)/accuracy/Vtb_accuracy
ACC_DEPS   = dv/accuracy/tb_accuracy.sv $(wildcard dv/model/*.sv dv/model/*.svh rtl/pkg/*.sv)

# Operating points, read spacing, table magnitudes (strong, weak) and offset
ACC_SIGMA     ?= 0.476 0.478
ACC_DELTA     ?= 0.3
ACC_TABLE     ?= 15 4
ACC_OFFSET    ?= 0
ACC_CODEWORDS ?= 2000
ACC_SHARDS    ?= 2
ACC_JOBS      ?= 3
ACC_SETTINGS   = --delta $(ACC_DELTA) --table $(ACC_TABLE) --offset $(ACC_OFFSET)

# Seeds of the codewords and reads: one for each point of ACC_SIGMA, and one
# for screening. A seed that has measured a rule is never reused for another.
# 101 and 102 measured the row order, 103 and 104 measure the most-shared
# layer order.
ACC_SEEDS       ?= 103 104
ACC_SCREEN_SEED  = 500
ACC_SCREEN_RULE  = linear 39 wide 1 second 2
ACC_SCREEN      ?= --strong 15 --weak 4 --offsets 0

# Short check in make test
ACC_CHECK_SIGMA     = 0.465
ACC_CHECK_CODEWORDS = 12
ACC_CHECK_SEED      = 1

UNIT_TESTS    += accuracy_check
TEST_BINARIES += $(ACC_BENCH)

.PHONY: accuracy accuracy-screen test-accuracy_check

# A layout table has no girth guarantee, so no accuracy figure is taken from it
$(ACC_BENCH): $(ACC_DEPS)
	$(if $(LAYOUT_Z),$(error LAYOUT_Z builds give no accuracy figure))
	mkdir -p $(BUILD)/accuracy
	$(VERILATOR) $(VFLAGS) --top-module tb_accuracy -Mdir $(BUILD)/accuracy -o Vtb_accuracy \
	  $(ACC_FILES) dv/accuracy/tb_accuracy.sv

# -----------------------------------------------------------------------------
# Full run (outside CI)
# -----------------------------------------------------------------------------
accuracy: $(ACC_BENCH)
	$(PYTHON) scripts/accuracy.py run --bench $(ACC_BENCH) --out $(BUILD)/accuracy/run \
	  --sigma $(ACC_SIGMA) --seeds $(ACC_SEEDS) --screen-seed $(ACC_SCREEN_SEED) \
	  --codewords $(ACC_CODEWORDS) --shards $(ACC_SHARDS) --jobs $(ACC_JOBS) $(ACC_SETTINGS)

# -----------------------------------------------------------------------------
# Screening in the NumPy port, on codewords no measurement uses
# -----------------------------------------------------------------------------
accuracy-screen:
	$(PYTHON) scripts/accuracy.py search --sigma $(ACC_SIGMA) --seed $(ACC_SCREEN_SEED) \
	  --codewords $(ACC_CODEWORDS) --jobs $(ACC_JOBS) --delta $(ACC_DELTA) \
	  --rule $(ACC_SCREEN_RULE) $(ACC_SCREEN)

# -----------------------------------------------------------------------------
# Model against the NumPy port
# -----------------------------------------------------------------------------
test-accuracy_check: $(ACC_BENCH)
	$(PYTHON) scripts/accuracy.py check --bench $(ACC_BENCH) --out $(BUILD)/accuracy/check \
	  --sigma $(ACC_CHECK_SIGMA) --seed $(ACC_CHECK_SEED) --codewords $(ACC_CHECK_CODEWORDS) \
	  $(ACC_SETTINGS)
