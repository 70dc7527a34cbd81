# =============================================================================
# xinit.mk : top-level runs from random initial state
# =============================================================================

# Every variable and unreset flop starts from a seeded random value, so a run
# fails when control state or a checker depends on the value before reset.
# The binary builds like the plain large one. Smoke and random together take
# about 3 minutes of wall time a seed.
XINIT_FLAGS  = --x-assign unique --x-initial unique
XINIT_BUILDS = large
XINIT_SEEDS  = s1 s2
XINIT_CASES  = smoke random

XINIT_SEED_s1 = 1
XINIT_SEED_s2 = 2

XINIT_TESTS = $(foreach b,$(XINIT_BUILDS),$(foreach s,$(XINIT_SEEDS),top_$(b)_xinit_$(s)))

TOP_TESTS     += $(XINIT_TESTS)
TEST_BINARIES += $(foreach b,$(XINIT_BUILDS),$(BUILD)/xinit_$(b)/Veu_tb)

.PHONY: $(addprefix test-,$(XINIT_TESTS))

# -----------------------------------------------------------------------------
# One testbench binary a build
# -----------------------------------------------------------------------------
define xinit_build_rule
$$(BUILD)/xinit_$(1)/Veu_tb: $$(TOP_TB_DEPS)
	mkdir -p $$(BUILD)/xinit_$(1)
	$$(VERILATOR) $$(VFLAGS) $$(XINIT_FLAGS) --top-module eu_tb -Mdir $$(BUILD)/xinit_$(1) -o Veu_tb \
	  $$(TOP_DEFINES_$(1)) -f rtl/eu_$(1).f -f rtl/eu_checkers.f -f dv/model/files.f \
	  $$(TOP_TB_INC) $$(TOP_TB_FILES)
endef

$(foreach b,$(XINIT_BUILDS),$(eval $(call xinit_build_rule,$(b))))

# -----------------------------------------------------------------------------
# Runs, the test seed doubles as the initial-state seed
# -----------------------------------------------------------------------------
define xinit_run_rule
test-top_$(1)_xinit_$(2): $$(BUILD)/xinit_$(1)/Veu_tb
	$$(foreach t,$$(XINIT_CASES),$$(BUILD)/xinit_$(1)/Veu_tb +TEST=$$(t) +SEED=$$(XINIT_SEED_$(2)) \
	  +verilator+rand+reset+2 +verilator+seed+$$(XINIT_SEED_$(2)) &&) true
endef

$(foreach b,$(XINIT_BUILDS),$(foreach s,$(XINIT_SEEDS),$(eval $(call xinit_run_rule,$(b),$(s)))))
