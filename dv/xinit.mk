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
MACRO_CASES       = rebuild_odd soft bf_config_start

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

# -----------------------------------------------------------------------------
# Every top-level case on the macro builds (outside CI)
# -----------------------------------------------------------------------------
# make test-macro-all runs every case of TOP_CASES on both macro builds and
# the cases of TOP_SMALL_CASES on macro_small, each from random initial state
# with its test seed as the initial-state seed. Each run leaves its command,
# log, status and time in MACRO_ALL_DIR, and the summary fails on any run
# that failed or did not run. The order puts the small build and the cases
# that make test does not run on the macro builds first. MACRO_ALL_BUILDS=small
# runs one build alone and keeps the results of the other in the folder.
MACRO_ALL_JOBS   ?= 2
MACRO_ALL_BUILDS ?= small large
MACRO_ALL_DIR     = $(BUILD)/macro_all
MACRO_ALL_DONE    = smoke random_s1 random_s2 rebuild_odd soft bf_config_start

macro_all_cases = $(TOP_CASES) $(if $(filter small,$(1)),$(TOP_SMALL_CASES))
macro_all_runs  = $(addprefix top_$(1)_macro_,$(2))

MACRO_ALL_RUNS ?= $(foreach b,$(MACRO_ALL_BUILDS),$(call macro_all_runs,$(b), \
                    $(filter-out $(MACRO_ALL_DONE),$(call macro_all_cases,$(b))))) \
                  $(foreach b,$(MACRO_ALL_BUILDS),$(call macro_all_runs,$(b), \
                    $(filter $(MACRO_ALL_DONE),$(call macro_all_cases,$(b)))))

macro_all_build = $(word 2,$(subst _, ,$(1)))
macro_all_case  = $(patsubst top_$(call macro_all_build,$(1))_macro_%,%,$(1))
macro_all_cov   = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(abspath $(MACRO_ALL_DIR))/$(1).dat)

.PHONY: test-macro-all macro-all-runs $(addprefix macro-all-,$(MACRO_ALL_RUNS))

test-macro-all: $(foreach b,$(MACRO_ALL_BUILDS),$(BUILD)/macro_$(b)/Veu_tb)
	@$(call locked,$(MAKE) --no-print-directory macro-all-runs)

macro-all-runs:
	@mkdir -p $(MACRO_ALL_DIR)
	@cd $(MACRO_ALL_DIR) && for run in $(MACRO_ALL_RUNS); do \
	  rm -f $$run.log $$run.status $$run.time $$run.cpu $$run.dat; \
	done
	@-$(MAKE) --no-print-directory -k -j$(MACRO_ALL_JOBS) $(addprefix macro-all-,$(MACRO_ALL_RUNS))
	@pass=0; fail=0; \
	for r in $(MACRO_ALL_RUNS); do \
	  if [ "$$(cat $(MACRO_ALL_DIR)/$$r.status 2>/dev/null)" = "0" ] && \
	     grep -q '^[1-9][0-9]* passed, 0 failed$$' $(MACRO_ALL_DIR)/$$r.log; then \
	    pass=$$((pass + 1)); echo "PASS  $$r"; \
	  else \
	    fail=$$((fail + 1)); echo "FAIL  $$r (see $(MACRO_ALL_DIR)/$$r.log)"; \
	    tail -n 20 $(MACRO_ALL_DIR)/$$r.log 2>/dev/null; \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] && [ $$pass -gt 0 ]

# The command goes into the first line of the log, so a failing run can be
# repeated on its own from the log
define macro_all_rule
macro-all-$(1):
	@mkdir -p $$(MACRO_ALL_DIR)
	@command="$$(BUILD)/macro_$(2)/Veu_tb +TEST=$$(call top_test,$(3)) \
	  $$(call xinit_args,$$(call top_seed,$(3))) $$(call macro_all_cov,$(1))"; \
	echo "$$$$command" > $$(MACRO_ALL_DIR)/$(1).log; \
	$$(call timed,$$(MACRO_ALL_DIR)/$(1).time,$$$$command >> $$(MACRO_ALL_DIR)/$(1).log 2>&1); \
	echo $$$$? > $$(MACRO_ALL_DIR)/$(1).status; \
	echo "$(1) status $$$$(cat $$(MACRO_ALL_DIR)/$(1).status), $$$$(cat $$(MACRO_ALL_DIR)/$(1).time) s"
endef

$(foreach r,$(MACRO_ALL_RUNS),$(eval $(call macro_all_rule,$(r),$(call macro_all_build,$(r)),$(call macro_all_case,$(r)))))
