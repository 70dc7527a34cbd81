# =============================================================================
# pnr.mk : layout settings on top of the synthesis configuration
# =============================================================================

include $(EU_ROOT)/syn/config.mk

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
# Room for the resizer and clock buffers, and for pin access on M2 and M3
export CORE_UTILIZATION ?= 40
# Spreads cells evenly through the core to keep detailed routing convergent
export PLACE_DENSITY    ?= 0.60

# -----------------------------------------------------------------------------
# Unit exceptions
# -----------------------------------------------------------------------------
# eu_rec_arb is pin-limited (338 ports around 256 cells). Every path it fails
# runs from an input to an output, which no resizing can close, and the repair
# after global route worked on them for many minutes, so that repair is skipped.
ifeq ($(UNIT),eu_rec_arb)
  export CORE_UTILIZATION        = 30
  export SKIP_INCREMENTAL_REPAIR = 1
endif
