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

# Short check in make test
ACC_CHECK_SIGMA     = 0.465
ACC_CHECK_CODEWORDS = 12

UNIT_TESTS    += accuracy_check
TEST_BINARIES += $(ACC_BENCH)

.PHONY: accuracy test-accuracy_check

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
	  --sigma $(ACC_SIGMA) --codewords $(ACC_CODEWORDS) --shards $(ACC_SHARDS) --jobs $(ACC_JOBS) \
	  $(ACC_SETTINGS)

# -----------------------------------------------------------------------------
# Model against the NumPy port
# -----------------------------------------------------------------------------
test-accuracy_check: $(ACC_BENCH)
	$(PYTHON) scripts/accuracy.py check --bench $(ACC_BENCH) --out $(BUILD)/accuracy/check \
	  --sigma $(ACC_CHECK_SIGMA) --codewords $(ACC_CHECK_CODEWORDS) $(ACC_SETTINGS)
