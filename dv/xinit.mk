# =============================================================================
# xinit.mk : macro-model top builds run from random initial state
# =============================================================================

# Each build has a second binary on the ASAP7 macro models of the RAM
# wrappers, whose read data is random outside the cycle after a read. The
# same binary starts every variable and unreset flop from a seeded random
# value, so a run fails when control state or a checker depends on the value
# before reset, or when a reader takes RAM data outside its read cycle.
XINIT_FLAGS  = --x-assign unique --x-initial unique +define+EU_ASAP7_MACROS -f rtl/lib/asap7.f
XINIT_BUILDS = large small

XINIT_SEED_s1 = 1
XINIT_SEED_s2 = 2

# Smoke and random together, one run a seed, then single tests on seed 1
XINIT_SEEDS_large = s1 s2
XINIT_SEEDS_small = s1
XINIT_CASES       = smoke random
MACRO_CASES       = rebuild_odd soft

XINIT_TESTS = $(foreach b,$(XINIT_BUILDS),$(foreach s,$(XINIT_SEEDS_$(b)),top_$(b)_xinit_$(s)) \
                $(addprefix top_$(b)_macro_,$(MACRO_CASES)))

TOP_TESTS     += $(XINIT_TESTS)
TEST_BINARIES += $(foreach b,$(XINIT_BUILDS),$(BUILD)/macro_$(b)/Veu_tb)

.PHONY: $(addprefix test-,$(XINIT_TESTS))

# -----------------------------------------------------------------------------
# One testbench binary a build
# -----------------------------------------------------------------------------
$(foreach b,$(XINIT_BUILDS),$(eval $(call top_build_rule,macro_$(b),$(b),$$(XINIT_FLAGS))))

# In make test a build past the first TOP_AT_ONCE verilates once the build
# that many places ahead of it in TOP_BUILD_ORDER has verilated, which keeps
# the verilations in memory within TOP_AT_ONCE
TOP_BUILD_ORDER = $(foreach b,large small,top_$(b)) $(foreach b,$(XINIT_BUILDS),macro_$(b))
top_verilated   = $(BUILD)/$(word $(1),$(TOP_BUILD_ORDER))/Veu_tb.mk
top_wait        = $(eval $(call top_verilated,$(1)): | $(call top_verilated,$(2)))
ifeq ($(TEST_RUN),1)
ifeq ($(TOP_AT_ONCE),1)
$(call top_wait,2,1)
$(call top_wait,3,2)
$(call top_wait,4,3)
else ifeq ($(TOP_AT_ONCE),2)
$(call top_wait,3,1)
$(call top_wait,4,2)
else ifeq ($(TOP_AT_ONCE),3)
$(call top_wait,4,1)
endif
endif

# -----------------------------------------------------------------------------
# Runs, the test seed doubles as the initial-state seed
# -----------------------------------------------------------------------------
xinit_args = +SEED=$(1) +verilator+rand+reset+2 +verilator+seed+$(1)

define xinit_run_rule
test-top_$(1)_xinit_$(2): $$(BUILD)/macro_$(1)/Veu_tb
	$$(foreach t,$$(XINIT_CASES),$$(BUILD)/macro_$(1)/Veu_tb +TEST=$$(t) \
	  $$(call xinit_args,$$(XINIT_SEED_$(2))) $$(call cov_file,top_$(1)_xinit_$(2).$$(t)) &&) true
endef

define macro_run_rule
test-top_$(1)_macro_$(2): $$(BUILD)/macro_$(1)/Veu_tb
	$$(BUILD)/macro_$(1)/Veu_tb +TEST=$(2) $$(call xinit_args,1) $$(call cov_file,top_$(1)_macro_$(2))
endef

$(foreach b,$(XINIT_BUILDS),$(foreach s,$(XINIT_SEEDS_$(b)),$(eval $(call xinit_run_rule,$(b),$(s)))))
$(foreach b,$(XINIT_BUILDS),$(foreach t,$(MACRO_CASES),$(eval $(call macro_run_rule,$(b),$(t)))))
$(foreach t,$(XINIT_TESTS),$(eval result-$(t): $(BUILD)/macro_$(word 2,$(subst _, ,$(t)))/Veu_tb))
