# =============================================================================
# gate.mk : routed netlist of one unit against its benches
# =============================================================================

IVERILOG ?= iverilog
VVP      ?= vvp

GATE_CELLS   = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_DIR     = $(BUILD)/gate/$(UNIT_OUT)
GATE_NETLIST = $(BUILD)/pnr/$(UNIT_OUT)/results/asap7/$(UNIT)/base/6_final.v
GATE_TOPS    = eu_top_small eu_top_large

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

.PHONY: gate gate-x gate-2s gate-top-x gate-top-2s

ifeq ($(filter $(GATE_TOPS),$(UNIT)),)
gate: gate-x $(if $(GATE_2S_TOP_$(UNIT)),gate-2s)
else
gate: gate-top-2s $(if $(filter all,$(GATE_UNITS)),gate-top-x)
endif

gate-x:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set" >&2; exit 1; }
	@test -f $(GATE_X_BENCH) || { echo "no gate bench $(GATE_X_BENCH)" >&2; exit 1; }
	@test -f $(GATE_NETLIST) || { echo "no routed netlist $(GATE_NETLIST), run make pnr" >&2; exit 1; }
	mkdir -p $(GATE_DIR)
	$(IVERILOG) -g2012 -o $(GATE_DIR)/x.vvp -s tb_gate_$(UNIT:eu_%=%) $(GATE_X_SIZE) rtl/pkg/eu_pkg.sv \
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
# units). GATE_UNITS is all for the whole netlist with its glue, or a comma
# list of units taken at gate level inside the RTL top. Every heavy step runs
# under a virtual memory limit, so it stops on its own rather than pushing
# other jobs out of memory, and under a time limit.
GATE_SYN          ?= $(BUILD)/syn
GATE_UNITS        ?= all
GATE_TEST         ?= gate_ladder
GATE_MEMORY       ?= 9000000
GATE_BUILD_LIMIT  ?= 3h
GATE_RUN_LIMIT    ?= 3h
GATE_X_CYCLES     ?= 120

# The C++ of a netlist bench is compiled without optimization, because at
# these sizes the compile takes far longer than the short run it serves
GATE_CFLAGS       ?= -CFLAGS -O0

GATE_TOP_BUILD  = $(UNIT:eu_top_%=%)
GATE_TOP_DIR    = $(BUILD)/gate/$(UNIT)/$(if $(filter all,$(GATE_UNITS)),netlist,$(subst $(comma),+,$(GATE_UNITS)))
GATE_MACROS     = $(wildcard rtl/lib/asap7/*.sv)
GATE_TOP_X      = dv/gate/tb_gate_top.sv
GATE_X_DEFINES_small = -DEU_SMALL
comma          := ,

# Peak memory and wall time of a step from its /usr/bin/time -v record
gate_figures = sed -n -e 's/^.*Maximum resident set size (kbytes): /$(1): peak kB /p' \
                 -e 's/^.*Elapsed (wall clock) time (h:mm:ss or m:ss): /$(1): wall /p' $(2)

gate-top-2s:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set" >&2; exit 1; }
	mkdir -p $(GATE_TOP_DIR)/2s
	$(PYTHON) dv/gate/top_gate.py $(GATE_TOP_BUILD) $(GATE_SYN) $(GATE_TOP_DIR)/2s \
	  --units $(GATE_UNITS) --models $(GATE_2S_MODELS) $(GATE_MACROS)
	@status=0; ( ulimit -v $(GATE_MEMORY); /usr/bin/time -v -o $(GATE_TOP_DIR)/2s/build.time \
	  timeout $(GATE_BUILD_LIMIT) $(VERILATOR) $(VFLAGS) $(GATE_2S_FLAGS) $(GATE_CFLAGS) --build-jobs $(TOP_BUILD_JOBS) \
	  --top-module eu_tb -Mdir $(GATE_TOP_DIR)/2s/obj -o Veu_tb $(TOP_DEFINES_$(GATE_TOP_BUILD)) \
	  $(GATE_2S_MODELS) $(GATE_MACROS) -f $(GATE_TOP_DIR)/2s/design.f -f dv/model/files.f \
	  $(TOP_TB_INC) $(TOP_TB_FILES) ) > $(GATE_TOP_DIR)/2s/build.log 2>&1 || status=$$?; \
	tail -n 20 $(GATE_TOP_DIR)/2s/build.log; $(call gate_figures,verilator build,$(GATE_TOP_DIR)/2s/build.time); \
	test $$status -eq 0 || { echo "verilator build failed, exit $$status" >&2; exit 1; }
	@status=0; ( ulimit -v $(GATE_MEMORY); /usr/bin/time -v -o $(GATE_TOP_DIR)/2s/run.time \
	  timeout $(GATE_RUN_LIMIT) $(GATE_TOP_DIR)/2s/obj/Veu_tb +TEST=$(GATE_TEST) +SEED=1 \
	  +verilator+rand+reset+2 +verilator+seed+$(GATE_2S_SEED) ) > $(GATE_TOP_DIR)/2s/run.log 2>&1 || status=$$?; \
	cat $(GATE_TOP_DIR)/2s/run.log; $(call gate_figures,netlist run,$(GATE_TOP_DIR)/2s/run.time); \
	test $$status -eq 0 || { echo "netlist run failed, exit $$status" >&2; exit 1; }
	@grep -q "^[1-9][0-9]* passed, 0 failed$$" $(GATE_TOP_DIR)/2s/run.log

gate-top-x:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set" >&2; exit 1; }
	mkdir -p $(GATE_TOP_DIR)/x
	$(PYTHON) dv/gate/top_gate.py $(GATE_TOP_BUILD) $(GATE_SYN) $(GATE_TOP_DIR)/x \
	  --models $(GATE_X_MODELS) $(GATE_MACROS)
	@status=0; ( ulimit -v $(GATE_MEMORY); /usr/bin/time -v -o $(GATE_TOP_DIR)/x/build.time \
	  timeout $(GATE_BUILD_LIMIT) $(IVERILOG) -g2012 -o $(GATE_TOP_DIR)/x/x.vvp -s tb_gate_top \
	  $(GATE_X_DEFINES_$(GATE_TOP_BUILD)) -DEU_GATE_CYCLES=$(GATE_X_CYCLES) rtl/pkg/eu_pkg.sv \
	  $(GATE_X_MODELS) $(GATE_MACROS) -c $(GATE_TOP_DIR)/x/netlist.f $(GATE_TOP_X) ) \
	  > $(GATE_TOP_DIR)/x/build.log 2>&1 || status=$$?; \
	tail -n 20 $(GATE_TOP_DIR)/x/build.log; $(call gate_figures,icarus build,$(GATE_TOP_DIR)/x/build.time); \
	test $$status -eq 0 || { echo "icarus build failed, exit $$status" >&2; exit 1; }
	@status=0; ( ulimit -v $(GATE_MEMORY); /usr/bin/time -v -o $(GATE_TOP_DIR)/x/run.time \
	  timeout $(GATE_RUN_LIMIT) $(VVP) -n $(GATE_TOP_DIR)/x/x.vvp ) > $(GATE_TOP_DIR)/x/run.log 2>&1 || status=$$?; \
	cat $(GATE_TOP_DIR)/x/run.log; $(call gate_figures,icarus run,$(GATE_TOP_DIR)/x/run.time); \
	test $$status -eq 0 || { echo "icarus run failed, exit $$status" >&2; exit 1; }
	@grep -q "^[1-9][0-9]* passed, 0 failed$$" $(GATE_TOP_DIR)/x/run.log
