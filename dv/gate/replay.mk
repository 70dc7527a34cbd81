# =============================================================================
# replay.mk : case file and replay bench of the small build top
# =============================================================================

IVERILOG ?= iverilog
VVP      ?= vvp

# -----------------------------------------------------------------------------
# Case file from the class testbench at RTL
# -----------------------------------------------------------------------------
REPLAY_TEST  ?= gate_ladder
REPLAY_SEED  ?= 1
REPLAY_DIR    = $(BUILD)/replay
REPLAY_CASE  ?= $(REPLAY_DIR)/$(REPLAY_TEST).case

# -----------------------------------------------------------------------------
# Bench, for Verilator on the RTL and Icarus on a netlist
# -----------------------------------------------------------------------------
# The package goes ahead of the cell models and the netlist, the bench after
# them. Plusargs: +CASE=<file>, +IDLE (the idle steps, no case file), +XCHECK,
# +JOBS=<n> and +CYCLES=<n>.
REPLAY_TOP        = tb_gate_replay
REPLAY_PKG        = rtl/pkg/eu_pkg.sv
REPLAY_BENCH      = dv/gate/tb_gate_replay.sv
REPLAY_PORTS      = dv/gate/eu_gate_ports.svh
REPLAY_IV_FLAGS   = -g2012 -s $(REPLAY_TOP) -DEU_SMALL -I dv/gate
REPLAY_VL_DEFINES = +define+EU_SMALL +incdir+dv/gate
REPLAY_X_JOBS    ?= 1
REPLAY_PLUSARGS   = +CASE=$(abspath $(REPLAY_CASE))
REPLAY_X_PLUSARGS = $(REPLAY_PLUSARGS) +XCHECK +JOBS=$(REPLAY_X_JOBS)

# The run is a few thousand cycles, so the bench C++ is compiled without
# optimization to shorten a build of the whole RTL
REPLAY_CFLAGS ?= -CFLAGS -O0

REPLAY_RTL_DIR = $(REPLAY_DIR)/rtl
REPLAY_RTL_BIN = $(REPLAY_RTL_DIR)/V$(REPLAY_TOP)
REPLAY_DEPS    = $(REPLAY_BENCH) $(REPLAY_PORTS) $(wildcard rtl/*.f rtl/*/*.f rtl/*/*.sv rtl/*/*.svh)

# A log passes only with its final count line and no failure
replay_passed = grep -q "^[1-9][0-9]* passed, 0 failed$$" $(1)

.PHONY: replay-case replay-rtl replay-rtl-corrupt replay-rtl-dropped replay-icarus

# -----------------------------------------------------------------------------
# Rules
# -----------------------------------------------------------------------------
replay-case: $(REPLAY_CASE)

$(REPLAY_CASE): $(BUILD)/top_small/Veu_tb
	mkdir -p $(dir $@)
	$(BUILD)/top_small/Veu_tb +TEST=$(REPLAY_TEST) +SEED=$(REPLAY_SEED) +CASE=$@.part \
	  +verilator+coverage+file+$(abspath $(REPLAY_DIR))/case.dat > $(REPLAY_DIR)/case.log 2>&1 || \
	  { tail -n 20 $(REPLAY_DIR)/case.log; exit 1; }
	@$(call replay_passed,$(REPLAY_DIR)/case.log)
	mv $@.part $@

$(REPLAY_RTL_BIN): $(REPLAY_DEPS)
	mkdir -p $(REPLAY_RTL_DIR)
	$(VERILATOR) $(VFLAGS) $(REPLAY_CFLAGS) --build-jobs $(TOP_BUILD_JOBS) --top-module $(REPLAY_TOP) \
	  -Mdir $(REPLAY_RTL_DIR) -o V$(REPLAY_TOP) $(REPLAY_VL_DEFINES) -f rtl/eu_small.f \
	  -f rtl/eu_checkers.f $(REPLAY_BENCH)

replay-rtl: $(REPLAY_RTL_BIN) $(REPLAY_CASE)
	@status=0; $(REPLAY_RTL_BIN) $(REPLAY_PLUSARGS) > $(REPLAY_DIR)/rtl.log 2>&1 || status=$$?; \
	cat $(REPLAY_DIR)/rtl.log; test $$status -eq 0 && $(call replay_passed,$(REPLAY_DIR)/rtl.log)
	@status=0; $(REPLAY_RTL_BIN) $(REPLAY_X_PLUSARGS) > $(REPLAY_DIR)/rtl_x.log 2>&1 || status=$$?; \
	cat $(REPLAY_DIR)/rtl_x.log; test $$status -eq 0 && $(call replay_passed,$(REPLAY_DIR)/rtl_x.log)
	@status=0; $(REPLAY_RTL_BIN) +IDLE > $(REPLAY_DIR)/rtl_idle.log 2>&1 || status=$$?; \
	cat $(REPLAY_DIR)/rtl_idle.log; test $$status -eq 0 && $(call replay_passed,$(REPLAY_DIR)/rtl_idle.log)

# Deliberate tests of the bench. Each copy of the case file carries one change
# that the run must stop on: the last hex digit of beat 9 of the first 65-beat
# completion (beat), the iteration count of the first min-sum completion plus
# one (status), and the last read entry left out (read).
REPLAY_CORRUPT_beat   = BEGIN { beat = -1 } \
  /^completion / { beat = (!done && $$3 == 65) ? 0 : -1; print; next } \
  beat == 9 { i = index("0123456789abcdef", substr($$0, length($$0), 1)) - 1; \
    $$0 = substr($$0, 1, length($$0) - 1) substr("0123456789abcdef", (i % 2 ? i - 1 : i + 1) + 1, 1); \
    done = 1 } \
  beat >= 0 { beat++ } { print }
REPLAY_CORRUPT_status = /^completion / && $$5 == 2 && !done { $$7 = $$7 + 1; done = 1 } { print }
REPLAY_CORRUPT_read   = /^read / { skip = ++reads == last } /^(completion|wait|apb|request)/ { skip = 0 } !skip
REPLAY_EXPECT_beat    = ^FAIL cycle [0-9]*: tid [0-9a-f]* beat 9 equals the model
REPLAY_EXPECT_status  = ^FAIL cycle [0-9]*: tid [0-9a-f]* outcome .*, expected
REPLAY_EXPECT_read    = ^FAIL cycle [0-9]*: descriptor .* in the case file

define replay_corrupt
	awk -v last=$$(grep -c "^read " $(REPLAY_CASE)) '$(REPLAY_CORRUPT_$(1))' $(REPLAY_CASE) \
	  > $(REPLAY_DIR)/corrupt_$(1).case
	@! cmp -s $(REPLAY_CASE) $(REPLAY_DIR)/corrupt_$(1).case || { echo "$(1): case file unchanged" >&2; exit 1; }
	@status=0; $(REPLAY_RTL_BIN) +CASE=$(abspath $(REPLAY_DIR))/corrupt_$(1).case \
	  > $(REPLAY_DIR)/corrupt_$(1).log 2>&1 || status=$$?; grep "^FAIL" $(REPLAY_DIR)/corrupt_$(1).log; \
	test $$status -ne 0 || { echo "$(1): the bench passed a changed case file" >&2; exit 1; }
	@grep -q "$(REPLAY_EXPECT_$(1))" $(REPLAY_DIR)/corrupt_$(1).log
	@grep -q "^[0-9]* passed, 1 failed$$" $(REPLAY_DIR)/corrupt_$(1).log
endef

replay-rtl-corrupt: $(REPLAY_RTL_BIN) $(REPLAY_CASE)
	$(call replay_corrupt,beat)
	$(call replay_corrupt,status)
	$(call replay_corrupt,read)

# Deliberate test of the expectation counts. A copy of the bench leaves out
# the compare of beat 9 of the first completion, and the run must end on the
# count of host beats.
REPLAY_DROP_DIR    = $(REPLAY_DIR)/dropped
REPLAY_DROP_SED    = s/^    check_expected(KIND_HOST_BEAT, /    if (j != 0 || index != 9) check_expected(KIND_HOST_BEAT, /
REPLAY_DROP_EXPECT = ^FAIL cycle [0-9]*: host beats: [0-9]* compared of the [0-9]* replayed$$

replay-rtl-dropped: $(REPLAY_CASE) $(REPLAY_DEPS)
	mkdir -p $(REPLAY_DROP_DIR)
	sed '$(REPLAY_DROP_SED)' $(REPLAY_BENCH) > $(REPLAY_DROP_DIR)/tb_gate_replay.sv
	@! cmp -s $(REPLAY_BENCH) $(REPLAY_DROP_DIR)/tb_gate_replay.sv || { echo "dropped: bench unchanged" >&2; exit 1; }
	$(VERILATOR) $(VFLAGS) $(REPLAY_CFLAGS) --build-jobs $(TOP_BUILD_JOBS) --top-module $(REPLAY_TOP) \
	  -Mdir $(REPLAY_DROP_DIR)/obj -o V$(REPLAY_TOP) $(REPLAY_VL_DEFINES) -f rtl/eu_small.f \
	  -f rtl/eu_checkers.f $(REPLAY_DROP_DIR)/tb_gate_replay.sv
	@status=0; $(REPLAY_DROP_DIR)/obj/V$(REPLAY_TOP) $(REPLAY_PLUSARGS) > $(REPLAY_DROP_DIR)/run.log 2>&1 || \
	  status=$$?; grep "^FAIL" $(REPLAY_DROP_DIR)/run.log; \
	test $$status -ne 0 || { echo "dropped: the bench passed with a compare left out" >&2; exit 1; }
	@grep -q "$(REPLAY_DROP_EXPECT)" $(REPLAY_DROP_DIR)/run.log
	@grep -q "^[0-9]* passed, 1 failed$$" $(REPLAY_DROP_DIR)/run.log

# The bench alone in Icarus, against a stand-in of the top's ports with every
# output tied low, to find what Icarus does not take
replay-icarus:
	mkdir -p $(REPLAY_DIR)
	awk '/^\);/ { print; for (i = 1; i <= n; i++) print "  assign " outs[i] " = '"'"'0;"; \
	  print "endmodule"; exit } { print } /^ *output/ { name = $$NF; sub(/,$$/, "", name); \
	  outs[++n] = name }' rtl/top/eu_top_small.sv > $(REPLAY_DIR)/eu_top_small_ports.sv
	$(IVERILOG) $(REPLAY_IV_FLAGS) -o $(REPLAY_DIR)/ports.vvp $(REPLAY_PKG) \
	  $(REPLAY_DIR)/eu_top_small_ports.sv $(REPLAY_BENCH)
