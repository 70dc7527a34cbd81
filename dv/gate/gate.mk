# =============================================================================
# gate.mk : routed netlist of one unit against its benches
# =============================================================================

IVERILOG ?= iverilog
VVP      ?= vvp

GATE_CELLS   = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_DIR     = $(BUILD)/gate/$(UNIT)
GATE_NETLIST = $(BUILD)/pnr/$(UNIT)/results/asap7/$(UNIT)/base/6_final.v

# -----------------------------------------------------------------------------
# Icarus from unknown state, with the PDK models (UDP flops start unknown)
# -----------------------------------------------------------------------------
GATE_X_MODELS = $(wildcard $(GATE_CELLS)/asap7sc7p5t_*_RVT_*.v) $(GATE_CELLS)/empty.v
GATE_X_BENCH  = dv/gate/tb_gate_$(UNIT:eu_%=%).sv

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

gate: gate-x $(if $(GATE_2S_TOP_$(UNIT)),gate-2s)

gate-x:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set" >&2; exit 1; }
	@test -f $(GATE_X_BENCH) || { echo "no gate bench $(GATE_X_BENCH)" >&2; exit 1; }
	@test -f $(GATE_NETLIST) || { echo "no routed netlist $(GATE_NETLIST), run make pnr" >&2; exit 1; }
	mkdir -p $(GATE_DIR)
	$(IVERILOG) -g2012 -o $(GATE_DIR)/x.vvp -s tb_gate_$(UNIT:eu_%=%) rtl/pkg/eu_pkg.sv \
	  $(GATE_X_MODELS) $(GATE_NETLIST) $(GATE_X_BENCH)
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
