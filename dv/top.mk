# =============================================================================
# top.mk : top-level testbench builds and tests
# =============================================================================

TOP_TB_INC   = +incdir+dv/env +incdir+dv/tests
TOP_TB_FILES = dv/tb/eu_tb_if.sv dv/tb/eu_tb_plane_chk.sv dv/env/eu_env_pkg.sv dv/tests/eu_tests_pkg.sv \
               dv/tb/eu_tb.sv
TOP_TB_DEPS  = $(wildcard dv/tb/*.sv dv/env/*.sv dv/env/*.svh dv/tests/*.sv dv/tests/*.svh \
                 dv/model/*.sv dv/model/*.svh dv/model/files.f rtl/*.f rtl/*/*.f rtl/*/*.sv)

TOP_DEFINES_large =
TOP_DEFINES_small = +define+EU_SMALL

# -----------------------------------------------------------------------------
# Build slots
# -----------------------------------------------------------------------------
# A top build verilates in one process of about 1.1 GB, then compiles its
# C++ in TOP_OUTPUT_GROUPS parts. Verilator otherwise makes as many parts as
# build jobs, and the largest of four held 49 MB of C++ that took most of a
# build on one core. Files larger than a part stay on their own. The objects
# compile longest first (dv/top_order.sh), so that no long compile is left
# for the end of a build. From an empty cache a build takes 617 s (top_small)
# to 882 s (macro_large) of CPU, verilation included.
# In make test the compile goes through the jobserver of make test, so the
# top builds and the unit tests share its -j. Outside make test it takes TOP_BUILD_JOBS.
# TOP_AT_ONCE verilations run side by side, as many as the cores and the
# memory allow once TOP_SPARE_MB is kept for the compiles and runs beside them.
TOP_OUTPUT_GROUPS ?= 24
TOP_VERILATE_MB   ?= 1500
TOP_SPARE_MB      ?= 8000
MEM_TOTAL_MB      := $(shell awk '/^MemTotal:/ {print int($$2 / 1024)}' /proc/meminfo)
ifndef TOP_AT_ONCE
TOP_AT_ONCE       := $(shell n=$$(( ($(MEM_TOTAL_MB) - $(TOP_SPARE_MB)) / $(TOP_VERILATE_MB) )); \
                       c=$$(( $$(nproc) / 2 )); [ $$c -lt $$n ] && n=$$c; \
                       [ $$n -gt 4 ] && n=4; [ $$n -lt 1 ] && n=1; echo $$n)
endif
TOP_BUILD_JOBS    ?= $(shell echo $$(( $$(nproc) > 2 ? $$(nproc) / 2 : 2 )))
TOP_VFLAGS         = $(filter-out --binary,$(VFLAGS)) --cc --exe --main $(COV_VFLAGS) \
                     --output-groups $(TOP_OUTPUT_GROUPS)
TOP_MAKE_JOBS      = $(if $(filter 1,$(TEST_RUN)),,-j$(TOP_BUILD_JOBS))

# -----------------------------------------------------------------------------
# Test list
# -----------------------------------------------------------------------------
# Run times below are CPU seconds of make result-<test> on the large and small
# builds with most cores busy. Long runs: bypass_latency (32 jobs in recovery)
# 68 s and 83 s, die_isolation 55 s and 45 s, random_s1 53 s and 33 s,
# random_s2 50 s and 29 s, deadline 49 s and 19 s, throughput 29 s and 14 s,
# table_full 19 s and 6 s. Every other test of this list outside the soft-read
# tests takes under 25 s.
TOP_CASES = smoke encoder decode zero_syndrome all_zero parity_errors erased protocol \
            retry deadline deadline_blocked dram_error record_race bypass_latency table_full \
            die_isolation reset throughput random_s1 random_s2 \
            soft upfront_soft sensing_error soft_timing soft_rate
# Soft-read tests: soft 67 s and 37 s, sensing_error 33 s and 21 s, soft_timing
# 111 s and 53 s, soft_rate 163 s and 35 s, upfront_soft 32 s and 16 s. Record
# cache sweeps: record_p2_hold 31 s and 11 s, record_port_order 23 s and 9 s
TOP_CASES += record_wb_wait record_flush_merge record_refetch_err record_p1_hold \
             record_p2_hold record_port_order record_flush_walk record_guard record_wb_error
# Record writes within the reset sweep of the record cache, then up-front
# soft reads of their blocks
TOP_CASES += upfront_sweep
# Backpressure: 181 s and 72 s
TOP_CASES += backpressure
# Rebuild tests: rebuild_odd 56 s and 33 s, rebuild_even 65 s and 44 s,
# rebuild_second_fail 58 s and 23 s, rebuild_erased1 30 s and 21 s,
# rebuild_erased2 30 s and 21 s, rebuild_deadline_reuse 91 s and 33 s,
# rebuild_reset 57 s and 19 s
TOP_CASES += rebuild_odd rebuild_even rebuild_second_fail rebuild_erased1 rebuild_erased2 \
             rebuild_deadline_reuse rebuild_reset
# Reset with a job in every rung, then traffic through every rung: 64 s and 32 s
TOP_CASES += reset_every_rung
# Patrol passes and the deadline bound: patrol_preempt 65 s and 25 s, patrol_count
# 36 s and 14 s, patrol_skip 12 s and 4 s, patrol_threshold 8 s and 4 s,
# deadline_bound 81 s and 27 s
TOP_CASES += patrol_preempt patrol_count patrol_skip patrol_threshold deadline_bound
# Guard events of decoded and rebuilt codewords and a rebuild from a stale stripe:
# rebuild_guard 40 s and 24 s, rebuild_stale_parity 26 s and 19 s
TOP_CASES += rebuild_guard rebuild_stale_parity
# Bimodal throughput: 31 s and 14 s
TOP_CASES += throughput_bimodal
# Clean reads of dies whose reads with sensings find the soft slots held for
# eu_ms: 42 s and 21 s
TOP_CASES += soft_room
# A clean read behind a sensed up-front read while the soft slots wait for eu_ms:
# 28 s and 9 s
TOP_CASES += upfront_room
# Decoder register writes during an eu_bf decode, one phase for each group:
# 11 s and 5 s
TOP_CASES += bf_config_start

# Small build only: rebuild_odd_s2 25 s, patrol_preempt_s2 22 s,
# rebuild_member_sensings 10 s, rebuild_member_ms 13 s, rebuild_group_write 21 s,
# patrol_stop 12 s, patrol_lost 4 s
TOP_SMALL_CASES = rebuild_odd_s2 patrol_preempt_s2
TOP_SMALL_CASES += rebuild_member_sensings rebuild_member_ms rebuild_group_write \
                   patrol_stop patrol_lost
# A decoded result that reaches the gate after the deadline completion of its job,
# 4 s
TOP_SMALL_CASES += note_lost
# Register setup and one job on each decode path, the test of the gate-level
# netlist run (dv/gate/gate.mk), 3,839 cycles, wall time 51 s from a bench
# compiled at -O0
TOP_SMALL_CASES += gate_ladder

TOP_TEST_random_s1 = random
TOP_SEED_random_s1 = 1
TOP_TEST_random_s2 = random
TOP_SEED_random_s2 = 2
TOP_TEST_rebuild_odd_s2 = rebuild_odd
TOP_SEED_rebuild_odd_s2 = 2
TOP_TEST_patrol_preempt_s2 = patrol_preempt
TOP_SEED_patrol_preempt_s2 = 2

top_test = $(or $(TOP_TEST_$(1)),$(1))
top_seed = $(or $(TOP_SEED_$(1)),1)

TOP_TESTS += $(foreach b,$(BUILDS),$(addprefix top_$(b)_,$(TOP_CASES)))
TOP_TESTS += $(addprefix top_small_,$(TOP_SMALL_CASES))

.PHONY: $(foreach b,$(BUILDS),$(addprefix test-top_$(b)_,$(TOP_CASES))) \
        $(addprefix test-top_small_,$(TOP_SMALL_CASES))

# -----------------------------------------------------------------------------
# One testbench binary a build
# -----------------------------------------------------------------------------
# top_build_rule folder, build, extra flags. build.time holds the verilation
# and the compile together.
define top_build_rule
$$(BUILD)/$(1)/Veu_tb.mk: $$(TOP_TB_DEPS)
	mkdir -p $$(BUILD)/$(1)
	$$(call timed,$$(BUILD)/$(1)/verilate.time,$$(VERILATOR) $$(TOP_VFLAGS) $(3) --top-module eu_tb \
	  -Mdir $$(BUILD)/$(1) -o Veu_tb $$(TOP_DEFINES_$(2)) -f rtl/eu_$(2).f -f rtl/eu_checkers.f \
	  -f dv/model/files.f $$(TOP_TB_INC) $$(TOP_TB_FILES))

$$(BUILD)/$(1)/Veu_tb: $$(BUILD)/$(1)/Veu_tb.mk
	$$(call timed,$$(BUILD)/$(1)/compile.time,$$(MAKE) --no-print-directory $$(TOP_MAKE_JOBS) \
	  -C $$(BUILD)/$(1) -f Veu_tb.mk $$$$(sh dv/top_order.sh $$(BUILD)/$(1) Veu_tb) Veu_tb)
	@for part in time cpu; do \
	  cat $$(BUILD)/$(1)/verilate.$$$$part $$(BUILD)/$(1)/compile.$$$$part | \
	    awk '{sum += $$$$1} END {printf "%.1f\n", sum}' > $$(BUILD)/$(1)/build.$$$$part; \
	done
endef

$(foreach b,$(BUILDS),$(eval $(call top_build_rule,top_$(b),$(b))))

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
define top_run_rule
test-top_$(1)_$(2): $$(BUILD)/top_$(1)/Veu_tb
	$$(BUILD)/top_$(1)/Veu_tb +TEST=$$(call top_test,$(2)) +SEED=$$(call top_seed,$(2)) \
	  $$(call cov_file,top_$(1)_$(2))
endef

$(foreach b,$(BUILDS),$(foreach t,$(TOP_CASES),$(eval $(call top_run_rule,$(b),$(t)))))
$(foreach t,$(TOP_SMALL_CASES),$(eval $(call top_run_rule,small,$(t))))
$(foreach b,$(BUILDS),$(foreach t,$(TOP_CASES),$(eval result-top_$(b)_$(t): $(BUILD)/top_$(b)/Veu_tb)))
$(foreach t,$(TOP_SMALL_CASES),$(eval result-top_small_$(t): $(BUILD)/top_small/Veu_tb))

# -----------------------------------------------------------------------------
# Seed sweep (outside CI)
# -----------------------------------------------------------------------------
# make test-seeds runs every top-level test on each of SWEEP_SEEDS, on both
# builds or on the small build alone as in make test, SWEEP_JOBS at a time
# on the binaries of make test. Every test draws its data, plans and timing
# from its seed, so the sweep takes them all. SWEEP_ONLY limits it to the
# tests that match its patterns (rebuild_% for example), and SWEEP_SKIP
# leaves out those that match its own. Run names end in _s<seed>.
SWEEP_SEEDS    ?= 2 3 4 5
SWEEP_JOBS     ?= 2
SWEEP_ONLY     ?=
SWEEP_SKIP     ?=
SWEEP_DIR       = $(BUILD)/seeds
SWEEP_ON_LARGE  = rebuild_member_sensings rebuild_member_ms rebuild_group_write patrol_stop \
                  patrol_lost

# Test names of a case list, each once, in the order of the list
top_tests   = $(call first_each,$(foreach c,$(1),$(call top_test,$(c))))
first_each  = $(if $(1),$(firstword $(1)) $(call first_each,$(filter-out $(firstword $(1)),$(1))))

SWEEP_BOTH  = $(call top_tests,$(TOP_CASES) $(SWEEP_ON_LARGE))
SWEEP_SMALL = $(filter-out $(SWEEP_BOTH),$(call top_tests,$(TOP_SMALL_CASES)))
sweep_runs  = $(foreach t,$(SWEEP_PICK),$(foreach b,$(if $(filter $(t),$(SWEEP_BOTH)),$(BUILDS),small), \
                top_$(b)_$(t)_s$(1)))

# Seed by seed, so that a sweep stopped early leaves whole seeds, and the
# longest tests of a seed first, by the order of make test
SWEEP_LONG  = $(filter $(SWEEP_BOTH) $(SWEEP_SMALL),$(call top_tests,$(LONG_CASES)))
SWEEP_ORDER = $(SWEEP_LONG) $(filter-out $(SWEEP_LONG),$(SWEEP_BOTH) $(SWEEP_SMALL))
SWEEP_PICK  = $(filter-out $(SWEEP_SKIP),$(if $(SWEEP_ONLY),$(filter $(SWEEP_ONLY),$(SWEEP_ORDER)),$(SWEEP_ORDER)))
SWEEP_RUNS  = $(foreach s,$(SWEEP_SEEDS),$(call sweep_runs,$(s)))

.PHONY: test-seeds locked-test-seeds $(addprefix seed-,$(SWEEP_RUNS))

test-seeds:
	@$(call locked,$(MAKE) --no-print-directory locked-test-seeds)

locked-test-seeds:
	@mkdir -p $(SWEEP_DIR) && cd $(SWEEP_DIR) && for run in $(SWEEP_RUNS); do \
	  rm -f $$run.log $$run.status $$run.time $$run.cpu $$run.dat; \
	done
	$(MAKE) --no-print-directory $(foreach b,$(BUILDS),$(BUILD)/top_$(b)/Veu_tb)
	$(MAKE) --no-print-directory -k -j$(SWEEP_JOBS) $(addprefix seed-,$(SWEEP_RUNS))
	@pass=0; fail=0; \
	for run in $(SWEEP_RUNS); do \
	  if [ "$$(cat $(SWEEP_DIR)/$$run.status 2>/dev/null)" = "0" ]; then \
	    pass=$$((pass + 1)); echo "PASS  $$run"; \
	  elif [ -f $(SWEEP_DIR)/$$run.status ]; then \
	    fail=$$((fail + 1)); echo "FAIL  $$run (see $(SWEEP_DIR)/$$run.log)"; tail -n 20 $(SWEEP_DIR)/$$run.log; \
	  else \
	    fail=$$((fail + 1)); echo "FAIL  $$run (did not run)"; \
	  fi; \
	done; \
	for run in $(SWEEP_RUNS); do cat $(SWEEP_DIR)/$$run.cpu 2>/dev/null; done | \
	  awk '{cpu += $$1} END {printf "CPU time of the runs: %.0f s\n", cpu}'; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] && [ $$pass -gt 0 ]

# One run: build, test, seed
define sweep_run_rule
seed-top_$(1)_$(2)_s$(3): $$(BUILD)/top_$(1)/Veu_tb
	@mkdir -p $$(SWEEP_DIR)
	@$$(call timed,$$(SWEEP_DIR)/top_$(1)_$(2)_s$(3).time,$$(BUILD)/top_$(1)/Veu_tb +TEST=$(2) \
	  +SEED=$(3) +verilator+coverage+file+$$(abspath $$(SWEEP_DIR))/top_$(1)_$(2)_s$(3).dat \
	  > $$(SWEEP_DIR)/top_$(1)_$(2)_s$(3).log 2>&1); echo $$$$? > $$(SWEEP_DIR)/top_$(1)_$(2)_s$(3).status
endef

$(foreach s,$(SWEEP_SEEDS),$(foreach b,$(BUILDS),$(foreach t,$(SWEEP_BOTH), \
  $(eval $(call sweep_run_rule,$(b),$(t),$(s))))))
$(foreach s,$(SWEEP_SEEDS),$(foreach t,$(SWEEP_SMALL),$(eval $(call sweep_run_rule,small,$(t),$(s)))))
