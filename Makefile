# =============================================================================
# Makefile : lint, test, elab and sign-off targets
# =============================================================================

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
PYTHON    ?= python3
BUILD     ?= build
JOBS      ?= $(shell nproc)

VFLAGS = --binary --timing --assert -Wall -Wno-fatal -j 2 \
         -Wno-UNUSEDPARAM -Wno-DECLFILENAME
LINT_FLAGS = --lint-only -Wall -Wno-UNUSEDPARAM

BUILDS     = large small
UNIT_TESTS =
TOP_TESTS  =

.PHONY: all lint test elab model code-check clean

all: lint test elab

# -----------------------------------------------------------------------------
# Generated code table
# -----------------------------------------------------------------------------
code-check:
	$(PYTHON) scripts/gen_code.py --check rtl/pkg/eu_code_pkg.sv

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	$(VERILATOR) $(LINT_FLAGS) -f rtl/eu_$*.f --top-module eu_top_$*
	$(SLANG) -f rtl/eu_$*.f --top eu_top_$* -Weverything \
	  -Wno-unused-param -Wno-padding -Wno-implicit-conv

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
-include $(wildcard dv/unit/*/unit.mk)
-include dv/top.mk
-include model/model.mk

test: code-check $(addprefix test-,$(UNIT_TESTS)) $(addprefix test-,$(TOP_TESTS))

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/$*.log -p "read_slang -f rtl/eu_$*.f --top eu_top_$*; \
	  hierarchy -top eu_top_$*; proc; flatten; opt_clean; check -assert -noinit; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr"

clean:
	rm -rf $(BUILD)
