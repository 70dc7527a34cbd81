# =============================================================================
# glue.mk : ORFS configuration of an assembled top with black-box units
# =============================================================================

include $(EU_ROOT)/syn/config.mk

export SYNTH_CANONICALIZE_TCL = $(EU_ROOT)/syn/glue.tcl

# The glue holds only wiring, so it is flattened down to the unit black boxes,
# which carry no cell cost for the keep decision
export SYNTH_HIERARCHICAL = 0
