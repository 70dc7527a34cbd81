# =============================================================================
# gate.mk : gate-level benches of units and build tops
# =============================================================================

IVERILOG ?= iverilog
VVP      ?= vvp

-include dv/gate/replay.mk

GATE_CELLS   = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_DIR     = $(BUILD)/gate/$(UNIT_OUT)
GATE_NETLIST = $(BUILD)/pnr/$(UNIT_OUT)/results/asap7/$(UNIT)/base/6_final.v
GATE_TOPS    = eu_top_small eu_top_large
GATE_UNITS  ?= all

# The large build has no case file, so its X run takes the idle steps
GATE_IDLE   ?= $(if $(filter eu_top_large,$(UNIT)),1)

# -----------------------------------------------------------------------------
# Icarus from unknown state, with the PDK models (UDP flops start unknown)
# -----------------------------------------------------------------------------
GATE_X_MODELS = $(wildcard $(GATE_CELLS)/asap7sc7p5t_*_RVT_*.v) $(GATE_CELLS)/empty.v
GATE_X_BENCH  = dv/gate/tb_gate_$(UNIT:eu_%=%).sv
GATE_X_SIZE   = $(if $(LAYOUT_Z),-DEU_LAYOUT_Z=$(LAYOUT_Z))

# -----------------------------------------------------------------------------
# Unit bench against the netlist, two-state from random initial values
# -----------------------------------------------------------------------------
# The flops of the PDK models are UDP tables, which this simulator does not
# take, so dv/gate/asap7_dff.v stands in for them.
GATE_2S_MODELS = $(wildcard $(GATE_CELLS)/asap7sc7p5t_*_RVT_TT_201020.v) dv/gate/asap7_dff.v
GATE_2S_FLAGS  = -Wno-lint -Wno-style -Wno-UNOPTFLAT --x-assign unique --x-initial unique
GATE_2S_SEED   = 1

GATE_2S_TOP_eu_patrol   = tb_patrol
GATE_2S_FILES_eu_patrol = -f rtl/pkg/files.f -f rtl/lib/files.f -f rtl/if/files.f \
                          dv/gate/eu_patrol_shell.sv dv/unit/patrol/tb_patrol.sv
GATE_2S_PARAMS_eu_patrol = -GNUM_CURSORS=8 -GNUM_DIES=64 -GSEED=1

.PHONY: gate gate-x gate-2s

ifeq ($(filter $(GATE_TOPS),$(UNIT)),)
gate: gate-x $(if $(GATE_2S_TOP_$(UNIT)),gate-2s)
else
gate: $(if $(filter all,$(GATE_UNITS)),$(if $(GATE_IDLE),,gate-top-data-build gate-top-data) \
        gate-top-x-build gate-top-x,gate-top-2s)
endif

gate-x:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set" >&2; exit 1; }
	@test -f $(GATE_X_BENCH) || { echo "no gate bench $(GATE_X_BENCH)" >&2; exit 1; }
	@test -f $(GATE_NETLIST) || { echo "no routed netlist $(GATE_NETLIST), run make pnr" >&2; exit 1; }
	mkdir -p $(GATE_DIR)
	$(IVERILOG) -g2012 -o $(GATE_DIR)/x.vvp -s tb_gate_$(UNIT:eu_%=%) $(GATE_X_SIZE) -I dv/gate rtl/pkg/eu_pkg.sv \
	  $(GATE_X_MODELS) $(GATE_MACROS) $(GATE_NETLIST) $(GATE_X_BENCH)
	$(VVP) -n $(GATE_DIR)/x.vvp | tee $(GATE_DIR)/x.log
	@grep -q "^[1-9][0-9]* passed, 0 failed$$" $(GATE_DIR)/x.log

# The netlist top is renamed, so the shell can take the unit's own name and
# interface ports
gate-2s:
	@test -f $(GATE_NETLIST) || { echo "no routed netlist $(GATE_NETLIST), run make pnr" >&2; exit 1; }
	mkdir -p $(GATE_DIR)
	sed -E 's/^module $(UNIT) ?\(/module $(UNIT)_netlist (/' $(GATE_NETLIST) > $(GATE_DIR)/netlist.v
	@grep -q "^module $(UNIT)_netlist (" $(GATE_DIR)/netlist.v
	$(VERILATOR) $(VFLAGS) $(GATE_2S_FLAGS) --top-module $(GATE_2S_TOP_$(UNIT)) \
	  -Mdir $(GATE_DIR)/obj $(GATE_2S_PARAMS_$(UNIT)) $(GATE_2S_MODELS) $(GATE_DIR)/netlist.v \
	  $(GATE_2S_FILES_$(UNIT))
	$(GATE_DIR)/obj/V$(GATE_2S_TOP_$(UNIT)) +verilator+rand+reset+2 \
	  +verilator+seed+$(GATE_2S_SEED) | tee $(GATE_DIR)/2s.log
	@grep -q "^[1-9][0-9]* passed, 0 failed$$" $(GATE_DIR)/2s.log

# -----------------------------------------------------------------------------
# Build top on the unit netlists of make synth
# -----------------------------------------------------------------------------
# GATE_SYN is the folder of make synth UNIT=eu_top_small (its top_small and
# units). GATE_UNITS is all for the whole netlist with its glue, which runs in
# Icarus, or a comma list of units taken at gate level inside the RTL top,
# which runs the class testbench in Verilator. Every heavy step runs under a
# virtual memory limit, so it stops on its own rather than pushing other jobs
# out of memory, and under a time limit.
GATE_SYN           ?= $(BUILD)/syn
GATE_TEST          ?= gate_ladder
GATE_MEMORY        ?= 9000000
GATE_ICARUS_MEMORY ?= 16000000
GATE_BUILD_LIMIT   ?= 3h
GATE_RUN_LIMIT     ?= 3h
GATE_SEED          ?= 1

# The C++ of a netlist bench is compiled without optimization, because at
# these sizes the compile takes far longer than the short run it serves
GATE_CFLAGS       ?= -CFLAGS -O0

GATE_TOP_BUILD  = $(UNIT:eu_top_%=%)
GATE_TOP_DIR    = $(BUILD)/gate/$(UNIT)/$(if $(filter all,$(GATE_UNITS)),netlist,$(subst $(comma),+,$(GATE_UNITS)))
GATE_MACROS     = $(wildcard rtl/lib/asap7/*.sv)
comma          := ,

# Peak memory and wall time of a step from its /usr/bin/time -v record
gate_figures = sed -n -e 's/^.*Maximum resident set size (kbytes): /$(1): peak kB /p' \
                 -e 's/^.*Elapsed (wall clock) time (h:mm:ss or m:ss): /$(1): wall /p' $(2)

# A command under the memory and time limits, timed, with its output in a log
# $(call gate_step,name,memory kB,limit,time file,log,command)
define gate_step
	@status=0; ( ulimit -v $(2); /usr/bin/time -v -o $(4) timeout $(3) $(6) ) > $(5) 2>&1 || status=$$?; \
	tail -n 20 $(5); $(call gate_figures,$(1),$(4)); \
	test $$status -eq 0 || { echo "$(1) failed, exit $$status" >&2; exit 1; }
endef

.PHONY: gate-top-data-build gate-top-data gate-top-x-build gate-top-x gate-top-2s

# -----------------------------------------------------------------------------
# Whole netlist in Icarus
# -----------------------------------------------------------------------------
# Both runs take the replay bench and its case file. The data run starts
# every flop and macro word from a value drawn from GATE_SEED and compares the
# outputs with the model's. The X run starts the PDK flops unknown and checks
# the control outputs through the register setup and the clean codeword.
# GATE_IDLE=1 gives the X run the bench's idle steps instead of a case file,
# which is the only run of the large build. Combinational cells go in as
# user-defined primitives (dv/gate/top_gate.py), which are checked against the
# cell models on every input before the netlist is compiled. Each run has a
# build target (gate-top-data-build, gate-top-x-build) that leaves its image,
# because the compile needs far more memory than the run. The X image serves
# both forms of the X run.
GATE_FLAGS     = -g2012 -s $(REPLAY_TOP) -I dv/gate $(if $(filter small,$(GATE_TOP_BUILD)),-DEU_SMALL)
GATE_X_ARGS    = $(if $(GATE_IDLE),+IDLE,$(REPLAY_X_PLUSARGS))
GATE_DATA_DIR  = $(GATE_TOP_DIR)/data
GATE_X_DIR     = $(GATE_TOP_DIR)/x
GATE_X_LOG     = $(GATE_X_DIR)/$(if $(GATE_IDLE),idle,run)

gate_case_check = @test -n "$(GATE_IDLE)" -o -f "$(REPLAY_CASE)" || \
	{ echo "no case file $(REPLAY_CASE), run make replay-case" >&2; exit 1; }

# $(call gate_primitive_check,dir,models)
define gate_primitive_check
	$(IVERILOG) -g2012 -o $(1)/primitive_check.vvp -s eu_udp_check $(1)/primitives.v \
	  $(1)/primitive_check.v $(filter %.v,$(2)) > $(1)/primitive_check.log 2>&1
	$(VVP) -n $(1)/primitive_check.vvp >> $(1)/primitive_check.log
	@tail -n 2 $(1)/primitive_check.log
	@grep -q "^[1-9][0-9]* passed, 0 failed$$" $(1)/primitive_check.log
endef

gate-top-data-build:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set" >&2; exit 1; }
	@test -z "$(GATE_IDLE)" || { echo "the data run replays a case file, GATE_IDLE is for the X run" >&2; exit 1; }
	$(gate_case_check)
	mkdir -p $(GATE_DATA_DIR)
	$(PYTHON) dv/gate/top_gate.py $(GATE_TOP_BUILD) $(GATE_SYN) $(GATE_DATA_DIR) --primitives \
	  --models $(GATE_2S_MODELS) $(GATE_MACROS) --random-macros $(GATE_MACROS)
	$(call gate_primitive_check,$(GATE_DATA_DIR),$(GATE_2S_MODELS))
	$(call gate_step,icarus build,$(GATE_ICARUS_MEMORY),$(GATE_BUILD_LIMIT),$(GATE_DATA_DIR)/build.time,\
	  $(GATE_DATA_DIR)/build.log,$(IVERILOG) $(GATE_FLAGS) -s eu_gate_seed -DEU_GATE_RANDOM \
	  -o $(GATE_DATA_DIR)/sim.vvp $(REPLAY_PKG) $(GATE_2S_MODELS) -c $(GATE_DATA_DIR)/macros.f \
	  -c $(GATE_DATA_DIR)/netlist.f $(REPLAY_BENCH))

gate-top-data:
	@test -f $(GATE_DATA_DIR)/sim.vvp || { echo "no image $(GATE_DATA_DIR)/sim.vvp, run make gate-top-data-build" >&2; exit 1; }
	$(call gate_step,icarus run,$(GATE_ICARUS_MEMORY),$(GATE_RUN_LIMIT),$(GATE_DATA_DIR)/run.time,\
	  $(GATE_DATA_DIR)/run.log,$(VVP) -n $(GATE_DATA_DIR)/sim.vvp $(REPLAY_PLUSARGS) +EU_SEED=$(GATE_SEED))
	@grep -q "^[1-9][0-9]* passed, 0 failed$$" $(GATE_DATA_DIR)/run.log

gate-top-x-build:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set" >&2; exit 1; }
	mkdir -p $(GATE_X_DIR)
	$(PYTHON) dv/gate/top_gate.py $(GATE_TOP_BUILD) $(GATE_SYN) $(GATE_X_DIR) --primitives \
	  --models $(GATE_X_MODELS) $(GATE_MACROS)
	$(call gate_primitive_check,$(GATE_X_DIR),$(GATE_X_MODELS))
	$(call gate_step,icarus build,$(GATE_ICARUS_MEMORY),$(GATE_BUILD_LIMIT),$(GATE_X_DIR)/build.time,\
	  $(GATE_X_DIR)/build.log,$(IVERILOG) $(GATE_FLAGS) -o $(GATE_X_DIR)/sim.vvp \
	  $(REPLAY_PKG) $(GATE_X_MODELS) $(GATE_MACROS) -c $(GATE_X_DIR)/netlist.f $(REPLAY_BENCH))

gate-top-x:
	@test -f $(GATE_X_DIR)/sim.vvp || { echo "no image $(GATE_X_DIR)/sim.vvp, run make gate-top-x-build" >&2; exit 1; }
	$(gate_case_check)
	$(call gate_step,icarus run,$(GATE_ICARUS_MEMORY),$(GATE_RUN_LIMIT),$(GATE_X_LOG).time,\
	  $(GATE_X_LOG).log,$(VVP) -n $(GATE_X_DIR)/sim.vvp $(GATE_X_ARGS))
	@grep -q "^[1-9][0-9]* passed, 0 failed$$" $(GATE_X_LOG).log

# -----------------------------------------------------------------------------
# Unit netlists inside the RTL top, class testbench in Verilator
# -----------------------------------------------------------------------------
gate-top-2s:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set" >&2; exit 1; }
	mkdir -p $(GATE_TOP_DIR)/2s
	$(PYTHON) dv/gate/top_gate.py $(GATE_TOP_BUILD) $(GATE_SYN) $(GATE_TOP_DIR)/2s \
	  --units $(GATE_UNITS) --models $(GATE_2S_MODELS) $(GATE_MACROS)
	$(call gate_step,verilator build,$(GATE_MEMORY),$(GATE_BUILD_LIMIT),$(GATE_TOP_DIR)/2s/build.time,\
	  $(GATE_TOP_DIR)/2s/build.log,$(VERILATOR) $(VFLAGS) $(GATE_2S_FLAGS) $(GATE_CFLAGS) \
	  --build-jobs $(TOP_BUILD_JOBS) --top-module eu_tb -Mdir $(GATE_TOP_DIR)/2s/obj -o Veu_tb \
	  $(TOP_DEFINES_$(GATE_TOP_BUILD)) $(GATE_2S_MODELS) $(GATE_MACROS) -f $(GATE_TOP_DIR)/2s/design.f \
	  -f dv/model/files.f $(TOP_TB_INC) $(TOP_TB_FILES))
	$(call gate_step,netlist run,$(GATE_MEMORY),$(GATE_RUN_LIMIT),$(GATE_TOP_DIR)/2s/run.time,\
	  $(GATE_TOP_DIR)/2s/run.log,$(GATE_TOP_DIR)/2s/obj/Veu_tb +TEST=$(GATE_TEST) +SEED=1 \
	  +verilator+rand+reset+2 +verilator+seed+$(GATE_2S_SEED))
	@grep -q "^[1-9][0-9]* passed, 0 failed$$" $(GATE_TOP_DIR)/2s/run.log
