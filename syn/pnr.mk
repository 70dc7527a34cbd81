# =============================================================================
# pnr.mk : layout settings on top of the synthesis configuration
# =============================================================================

include $(EU_ROOT)/syn/config.mk

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
# Room for the resizer and clock buffers, and for pin access on M2 and M3
export CORE_UTILIZATION ?= 40

# -----------------------------------------------------------------------------
# Clock tree
# -----------------------------------------------------------------------------
# The port delays count from the unit's earliest sink once its tree is built
# (syn/constraint.sdc), so the repairs of the clock tree step and every later
# step time the ports against the tree of the unit
export PRE_CTS_TCL = $(EU_ROOT)/syn/port_reference.tcl

# -----------------------------------------------------------------------------
# Unit exceptions
# -----------------------------------------------------------------------------
# eu_rec_arb is pin-limited, 338 ports around about 2,000 cells
ifeq ($(UNIT),eu_rec_arb)
  export CORE_UTILIZATION = 30
endif
# eu_regs drives every configuration field out, 6,089 pins. At 40 % the pin
# placer has 5,200 positions on a 505 um perimeter and asks for 585 um, which
# 30 % gives, so the core is set a little below that.
ifeq ($(UNIT),eu_regs)
  export CORE_UTILIZATION = 28
endif
# eu_llr at Z = 128 has 5,458 pins, two LLR ports of 256 x 5 bits each and the
# bulk read data. A 40 % core gives about 4,300 positions on a 417 um
# perimeter, and the placer needs about 0.096 um a pin, so the core is set to
# 24 % (about 540 um).
ifeq ($(UNIT),eu_llr)
  export CORE_UTILIZATION = 24
endif
# eu_ingress at Z = 64 has 104 fakeram7_128x64, half of its core with their
# halos. They stand in four blocks along the die edge, the largest 203 x 150
# um, whose 4 um channels are all row halo. The long-wire buffers of the nets
# that cross the macros along the bottom edge, where most pins were placed
# before the pin rule below, and the clock buffers of the inner macros are
# put up to 84 um from a row. The default reach of detailed placement, 500
# sites by 100 rows (27 um each way), left 24 of them unplaced after
# placement and 6 after clock tree synthesis, so every legalization of the
# unit gets 1000 x 200 um (the arguments are in um). Rows in the channels are
# no way out, because the power grid keeps 2 um from every macro and cannot
# reach them (PDN-0179).
ifeq ($(UNIT),eu_ingress)
  export EU_DPL_REACH          = 1000 200
  export DETAIL_PLACEMENT_ARGS = -max_displacement {$(EU_DPL_REACH)}
  export PRE_GLOBAL_ROUTE_TCL  = $(EU_ROOT)/syn/dpl_reach.tcl
endif
# The macros of eu_ingress also stand along four fifths of the die edge, and
# the pin placer put 597 of its 680 pins, clk among them, on the bottom edge
# behind them. The registers then saw the clock 740 to 850 ps after the pin,
# an insertion delay that the top clock tree would have to make up. syn/pin_clear.tcl closes every edge
# span within EU_PIN_REACH um of a macro (12 um covers the 2 um halo and the
# 1 um core margin), so the pins go to the openings between the macro
# blocks. It is set for eu_ingress alone, so the units already laid out keep
# their pins.
ifeq ($(UNIT),eu_ingress)
  export EU_PIN_REACH         = 12
  export PRE_IO_PLACEMENT_TCL = $(EU_ROOT)/syn/pin_clear.tcl
endif
# eu_seq with the large build's 256 jobs is past the reach of one run, so it
# is laid out with the parameters of its instance in the small build.
ifeq ($(UNIT),eu_seq)
  export EU_PARAMS = NUM_ACC 1 NUM_DIES 32 NUM_JOBS 64
endif
