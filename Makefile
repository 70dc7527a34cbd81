# =============================================================================
# Makefile : lint, test, elab and sign-off targets
# =============================================================================

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
PYTHON    ?= python3
BUILD     ?= build
JOBS      ?= $(shell nproc)

# Verilator emits the sequential logic of a bench as functions of thousands
# of lines (up to 35,000 in a top build), which g++ compiles in time out of
# proportion to their size and which run slower than the same code in small
# functions, so every bench splits them at 500 statements.
VFLAGS = --binary --timing --assert -Wall -Wno-fatal -j 2 \
         -Wno-UNUSEDPARAM -Wno-DECLFILENAME --output-split-cfuncs 500 $(LAYOUT_DEFS) $(LAYOUT_INCS)
LINT_FLAGS = --lint-only -Wall -Wno-UNUSEDPARAM

# Wall time of a command, in seconds to a tenth, into a file, and the CPU
# time of its processes into the same name with .cpu. The shell's own times
# builtin gives the CPU time, because in a pipe it would count only its
# subshell. The command's exit status is kept.
timed = start=$$(date +%s%N); $(2); rc=$$?; \
        tenths=$$(( ($$(date +%s%N) - start) / 100000000 )); \
        echo "$$((tenths / 10)).$$((tenths % 10))" > $(1); \
        times > $(1).times; awk 'NR == 2 {split($$1, u, /[ms]/); split($$2, k, /[ms]/); \
          printf "%.1f\n", u[1] * 60 + u[2] + k[1] * 60 + k[2]}' $(1).times > $(basename $(1)).cpu; \
        rm -f $(1).times; (exit $$rc)

# -----------------------------------------------------------------------------
# Coverage
# -----------------------------------------------------------------------------
# Every bench of make test is built with line, branch and cover-property
# coverage, and every run writes its own data file named after its test, so
# make coverage reads the results of make test and runs nothing again.
COVERAGE   ?= 1
COV_DIR     = $(abspath $(BUILD))/coverage
COV_VFLAGS  = $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user)
cov_file    = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(COV_DIR)/$(1).dat)

# A bench stops with an error when it cannot write its data file, so the
# folder is made for every make run, also in the mutant copies
ifeq ($(COVERAGE),1)
$(shell mkdir -p $(COV_DIR))
endif

# -----------------------------------------------------------------------------
# Compiler cache
# -----------------------------------------------------------------------------
# Every bench compiles through ccache, with the cache in the build folder, so
# a mutant copy rebuilds only the objects its fault changes. The mutant runner
# points its copies at this cache. Verilator's precompiled headers need the
# sloppiness settings.
CCACHE       ?= $(shell command -v ccache)
EU_CCACHE_DIR ?= $(abspath $(BUILD))/ccache
ifneq ($(CCACHE),)
export OBJCACHE          = $(CCACHE)
export CCACHE_DIR        = $(EU_CCACHE_DIR)
export CCACHE_SLOPPINESS = pch_defines,time_macros,include_file_mtime,include_file_ctime
export CCACHE_NOHASHDIR  = true
export CCACHE_MAXSIZE    = 20G
endif

# -----------------------------------------------------------------------------
# Unoptimized unit benches
# -----------------------------------------------------------------------------
# Most unit tests spend nearly all of their CPU time in g++ at -Os and run for
# about a second, so the benches of UNIT_O0 compile without optimization,
# which also shortens their mutant copies. The benches of bf_array, ms_unit
# and model_selftest run for tens of seconds and keep -Os. So do those of
# ingress_smoke, out_smoke and llr_smoke, because some of their mutants run to
# the cycle watchdog, which takes several times longer without optimization.
UNIT_O0     = enc_smoke lib_ram_asap7 lib_syn regs_large patrol_unit seq_kinds
unit_vflags = $(if $(filter $(1),$(UNIT_O0)),-CFLAGS -O0)

# Package constants are shared by every unit and no unit uses all of them,
# so unused package parameters are not reported. Width casts are kept where a
# width follows a parameter even when one build makes them no-ops.
SLANG_FLAGS = -Wextra -Wno-unused-package-parameter -Wno-useless-cast

BUILDS     = large small
UNIT_TESTS =
TOP_TESTS  =

.PHONY: all lint lint-unit test coverage elab model code-check synth timing pnr clock-latency clean

all: lint test elab

# -----------------------------------------------------------------------------
# Generated code tables
# -----------------------------------------------------------------------------
# Only the full-size tables are committed. A layout size has its code and
# edge tables generated into LAYOUT_DIR, which every tool takes as an include
# folder. Each file is written under a temporary name and moved into place,
# so a stopped run leaves no partial table behind.
LAYOUT_SIZES = 128 64 32 16 8
LAYOUT_DIR   = $(abspath $(BUILD))/layout
layout_tables = $(foreach z,$(1),$(LAYOUT_DIR)/eu_code_z$(z).svh $(LAYOUT_DIR)/eu_edge_z$(z).svh)

$(LAYOUT_DIR)/eu_code_z%.svh: scripts/gen_code.py
	@mkdir -p $(LAYOUT_DIR)
	$(PYTHON) scripts/gen_code.py --z $* --out $@.tmp > /dev/null && mv $@.tmp $@

$(LAYOUT_DIR)/eu_edge_z%.svh: scripts/gen_edges.py $(LAYOUT_DIR)/eu_code_z%.svh
	@mkdir -p $(LAYOUT_DIR)
	$(PYTHON) scripts/gen_edges.py --z $* --code $(LAYOUT_DIR)/eu_code_z$*.svh --out $@.tmp && mv $@.tmp $@

.PHONY: layout-tables
layout-tables: $(call layout_tables,$(LAYOUT_Z))

code-check: $(call layout_tables,$(LAYOUT_SIZES))
	$(PYTHON) scripts/gen_code.py --check rtl/pkg/eu_code_pkg.sv
	$(PYTHON) scripts/gen_edges.py --check rtl/lib/eu_edge_pkg.sv
	$(PYTHON) scripts/gen_base_table.py --check doc/spec.rst
	@set -e; for z in $(LAYOUT_SIZES); do \
	  echo "Z = $$z"; \
	  $(PYTHON) scripts/gen_code.py --z $$z --check $(LAYOUT_DIR)/eu_code_z$$z.svh; \
	  $(PYTHON) scripts/gen_edges.py --z $$z --code $(LAYOUT_DIR)/eu_code_z$$z.svh \
	    --check $(LAYOUT_DIR)/eu_edge_z$$z.svh; \
	done

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	$(VERILATOR) $(LINT_FLAGS) -f rtl/eu_$*.f --top-module eu_top_$*
	$(SLANG) -f rtl/eu_$*.f --top eu_top_$* $(SLANG_FLAGS)

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
-include $(wildcard dv/unit/*/unit.mk)
-include dv/top.mk
-include dv/accuracy/accuracy.mk
-include dv/xinit.mk
-include dv/mutants/mutants.mk
-include dv/formal/formal.mk
-include dv/gate/gate.mk
TEST_BINARIES += $(if $(TOP_TESTS),$(foreach b,$(BUILDS),$(BUILD)/top_$(b)/Veu_tb))
-include model/model.mk

# Every test runs, its log and exit status go to $(BUILD)/results, and the
# summary fails on any test that is not listed in KNOWN_FAIL.
# Tests of the known-issues list (doc/verification.rst, section 5)
KNOWN_FAIL ?=
ALL_TESTS   = $(UNIT_TESTS) $(TOP_TESTS)
RESULTS     = $(BUILD)/results

# A binary shared by several tests is a prerequisite of each of their results,
# so it is built once, and the unit tests run while the top builds compile.
# make starts a goal only once every ready goal ahead of it has started, so
# the order puts the top-level runs of the longest cases first, by the CPU
# time of the longer of the two builds (macro-model runs among them), so that
# no long run is left for the end. The longest unit tests and then the other
# unit tests of the mutant table lead the unit tests, because each mutant
# waits for the result of its test.
TEST_BINARIES ?=
LONG_CASES     = backpressure soft_rate soft_timing rebuild_deadline_reuse bypass_latency \
                 deadline_bound macro_soft xinit_s1 xinit_s2 soft rebuild_even patrol_preempt \
                 reset_every_rung macro_rebuild_odd rebuild_second_fail rebuild_reset rebuild_odd \
                 die_isolation random_s1 random_s2 deadline rebuild_guard patrol_count \
                 sensing_error upfront_soft
LONG_TESTS     = $(foreach c,$(LONG_CASES),$(filter top_large_$(c) top_small_$(c),$(TOP_TESTS)))
UNIT_LONG      = ms_unit model_selftest bf_array ingress_smoke out_smoke regs_large
UNIT_FIRST     = $(foreach t,$(UNIT_LONG),$(filter $(t),$(UNIT_TESTS)))
TEST_ORDER     = $(LONG_TESTS) $(filter-out $(LONG_TESTS),$(TOP_TESTS)) \
                 $(UNIT_FIRST) $(filter-out $(UNIT_FIRST),$(filter $(MUTANT_TESTS),$(UNIT_TESTS))) \
                 $(filter-out $(UNIT_FIRST) $(MUTANT_TESTS),$(UNIT_TESTS))

result-accuracy_check: $(ACC_BENCH)

# A second make test or make clean in the same folder would remove the
# results of the first, so both hold the folder's lock file and refuse to
# start while another make holds it
TEST_LOCK = $(BUILD)/test.lock
locked    = mkdir -p $(BUILD) && flock -n -E 75 $(TEST_LOCK) $(1) || { rc=$$?; \
            [ $$rc -ne 75 ] || echo "$(TEST_LOCK) is held by another make in this folder" >&2; exit $$rc; }

.PHONY: locked-test
test:
	@$(call locked,$(MAKE) --no-print-directory locked-test)

locked-test: code-check
	rm -rf $(RESULTS) $(COV_DIR) && mkdir -p $(RESULTS) $(COV_DIR) && touch $(RESULTS)/times.txt.start
	@echo "$(JOBS) jobs, $(TOP_AT_ONCE) top builds verilating at once ($(MEM_TOTAL_MB) MB of memory)"
	$(MAKE) --no-print-directory -k -j$(JOBS) TEST_RUN=1 $(filter $(BUILD)/top_%,$(TEST_BINARIES)) \
	  $(filter-out $(BUILD)/top_%,$(TEST_BINARIES)) $(addprefix result-,$(TEST_ORDER))
	@pass=0; fail=0; known=0; \
	for t in $(ALL_TESTS); do \
	  if [ "$$(cat $(RESULTS)/$$t.status 2>/dev/null)" = "0" ]; then \
	    pass=$$((pass + 1)); echo "PASS  $$t"; \
	  elif echo " $(KNOWN_FAIL) " | grep -q " $$t "; then \
	    known=$$((known + 1)); echo "KNOWN $$t (listed known issue, see $(RESULTS)/$$t.log)"; \
	  else \
	    fail=$$((fail + 1)); echo "FAIL  $$t (see $(RESULTS)/$$t.log)"; tail -n 20 $(RESULTS)/$$t.log; \
	  fi; \
	done; \
	echo "$$known listed known issues failed"; \
	echo "Slowest tests and top builds, wall and CPU time:"; \
	for t in $(ALL_TESTS); do \
	  [ -f $(RESULTS)/$$t.time ] && echo "$$(cat $(RESULTS)/$$t.time) $$(cat $(RESULTS)/$$t.cpu 2>/dev/null || echo -) $$t"; \
	done > $(RESULTS)/times.txt; \
	for f in $(BUILD)/*/build.time; do \
	  [ -f $$f ] && [ $$f -nt $(RESULTS)/times.txt.start ] && \
	    echo "$$(cat $$f) $$(cat $${f%.time}.cpu 2>/dev/null || echo -) build of $$(basename $$(dirname $$f))"; \
	done >> $(RESULTS)/times.txt; \
	sort -rn $(RESULTS)/times.txt | head -n 15 | while read -r secs cpu name; do \
	  printf '  %8s s  %8s s  %s\n' "$$secs" "$$cpu" "$$name"; \
	done; \
	awk '$$2 != "-" {cpu += $$2} END {printf "CPU time of the tests and top builds: %.0f s\n", cpu}' \
	  $(RESULTS)/times.txt; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] && [ $$((pass + known)) -gt 0 ]

# The unit tests run at a lower priority than the top-level builds and runs,
# which hold the critical path of make test. The wall time is written ahead of
# the status, because the mutant runner reads both once the status appears.
UNIT_NICE ?= nice -n 5
$(addprefix result-,$(UNIT_TESTS)): RESULT_NICE = $(UNIT_NICE)

result-%:
	@mkdir -p $(RESULTS)
	@$(call timed,$(RESULTS)/$*.time,$(RESULT_NICE) $(MAKE) --no-print-directory test-$* \
	  > $(RESULTS)/$*.log 2>&1); echo $$? > $(RESULTS)/$*.status

# Merged coverage of the make test runs, with the limits and cover points
coverage:
	$(PYTHON) dv/coverage/summary.py --data $(COV_DIR) --results $(RESULTS) \
	  --tests "$(ALL_TESTS)" --known "$(KNOWN_FAIL)"

# -----------------------------------------------------------------------------
# One unit at a layout size
# -----------------------------------------------------------------------------
# LAYOUT_Z=<n> builds at circulant size n with the layout code table of that
# size, for make lint-unit, synth, timing, pnr and gate and for the unit
# benches. The default is the full code. The flow takes its include folder
# from VERILOG_INCLUDE_DIRS, which syn/config.mk leaves to the caller.
LAYOUT_Z     ?=
LAYOUT_DEFS   = $(if $(LAYOUT_Z),+define+EU_LAYOUT_Z=$(LAYOUT_Z))
LAYOUT_INCS   = $(if $(LAYOUT_Z),+incdir+$(LAYOUT_DIR))
LAYOUT_DEPS   = $(call layout_tables,$(LAYOUT_Z))
LAYOUT_FLOW   = $(if $(LAYOUT_Z),VERILOG_INCLUDE_DIRS=$(LAYOUT_DIR))
UNIT_OUT      = $(UNIT)$(if $(LAYOUT_Z),_z$(LAYOUT_Z))

$(addprefix test-,$(UNIT_TESTS)) lint-unit synth timing pnr gate gate-x gate-2s: $(LAYOUT_DEPS)

lint-unit:
	$(VERILATOR) $(LINT_FLAGS) $(LAYOUT_DEFS) $(LAYOUT_INCS) dv/lint/unit_top.vlt -f rtl/eu_large.f --top-module $(UNIT)
	$(SLANG) $(LAYOUT_DEFS) $(LAYOUT_INCS) -f rtl/eu_large.f --top $(UNIT) --allow-toplevel-iface-ports $(SLANG_FLAGS)
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/$(UNIT_OUT).log -p "read_slang $(LAYOUT_DEFS) $(LAYOUT_INCS) \
	  -f rtl/eu_large.f --top $(UNIT) --allow-toplevel-iface-ports; \
	  hierarchy -top $(UNIT); proc; flatten; opt_clean; check -assert -noinit; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr"

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/$*.log -p "read_slang -f rtl/eu_$*.f --top eu_top_$*; \
	  hierarchy -top eu_top_$*; proc; flatten; opt_clean; check -assert -noinit; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr"

# -----------------------------------------------------------------------------
# Synthesis, timing and layout of one unit (outside CI)
# -----------------------------------------------------------------------------
UNIT ?= eu_bf

# Without a UNIT, or with a build top as the UNIT, make synth times the
# assembled top from out-of-context unit netlists, which it reuses from
# $(BUILD)/syn/units while their sources and settings are unchanged.
# SYNTH_LOCK is a lock file held around each unit synthesis, SYNTH_LOCK_LARGE
# the one held for the units in SYNTH_LARGE_UNITS. Units in SYNTH_SKIP are
# never synthesized here, and EU_NETLIST_<unit>=<netlist> takes a netlist
# made elsewhere once its sources are found equal.
BUILD_TOPS         = eu_top_large eu_top_small
SYNTH_TOPS         = $(if $(filter file,$(origin UNIT)),$(BUILD_TOPS),$(filter $(BUILD_TOPS),$(UNIT)))
SYNTH_LOCK        ?=
SYNTH_LOCK_LARGE  ?=
SYNTH_LARGE_UNITS ?= eu_ms
SYNTH_SKIP        ?=

synth:
ifneq ($(SYNTH_TOPS),)
	@status=0; \
	for top in $(SYNTH_TOPS); do \
	  EU_LOCK="$(SYNTH_LOCK)" EU_BIG_LOCK="$(SYNTH_LOCK_LARGE)" EU_BIG_UNITS="$(SYNTH_LARGE_UNITS)" \
	  EU_NO_SYNTH="$(SYNTH_SKIP)" EU_UNITS_DIR=$(abspath $(BUILD))/syn/units \
	  $(PYTHON) syn/top.py $${top#eu_top_} $(BUILD)/syn/top_$${top#eu_top_} || status=1; \
	done; \
	exit $$status
else
	$(LAYOUT_FLOW) sh syn/run.sh $(UNIT) $(BUILD)/syn/$(UNIT_OUT)
endif

# Buffered register-to-register timing of the synthesis netlist, or of NETLIST
timing:
	$(LAYOUT_FLOW) sh syn/timing.sh $(UNIT) $(BUILD)/timing/$(UNIT_OUT) \
	  $(or $(NETLIST),$(BUILD)/syn/$(UNIT_OUT)/results/asap7/$(UNIT)/base/1_2_yosys.v)

# Layout of one unit, with a summary that fails on any miss (outside CI)
pnr:
	$(LAYOUT_FLOW) sh syn/pnr.sh $(UNIT) $(BUILD)/pnr/$(UNIT_OUT)

# Clock latency table of the passed layouts in PNR_DIR, which the assembled-top
# hold run reads
PNR_DIR ?= $(BUILD)/pnr
clock-latency:
	$(PYTHON) syn/latency.py $(PNR_DIR) > syn/clock_latency.txt.tmp
	mv syn/clock_latency.txt.tmp syn/clock_latency.txt

clean:
	@$(call locked,rm -rf $(BUILD))
