# =============================================================================
# port_reference.tcl : port delays from the earliest sink after clock tree
# =============================================================================

# The stock clock tree synthesis is followed at once by the hold and setup
# repair of its step, so the port delays are moved to the built tree inside
# the command. The pin whose clock arrives first at any corner becomes the
# reference, and syn/constraint.sdc is sourced again with it. The hook may be
# sourced more than once in a step, and the command is wrapped only once.
if {[info commands eu_cts_stock] == ""} {
  rename clock_tree_synthesis eu_cts_stock

  proc clock_tree_synthesis {args} {
    uplevel 1 [list eu_cts_stock {*}$args]
    set_propagated_clock [all_clocks]
    estimate_parasitics -placement

    set reference {}
    set earliest  1e30
    foreach pin [all_registers -clock_pins] {
      set arrival [get_property $pin arrival_min_rise]
      if {$arrival < $earliest} {
        set earliest  $arrival
        set reference $pin
      }
    }
    if {$reference eq {} || $earliest > 1e20} {
      error "port_reference: no register clock pin with a clock arrival"
    }

    set ::eu_reference_pin $reference
    uplevel #0 [list source $::env(EU_ROOT)/syn/constraint.sdc]
    puts [format "port_reference: %s, clock at %.1f ps" [get_full_name $reference] $earliest]
  }
}

# eu_ingress also widens the reach of its legalizations in this step
if {[info exists ::env(EU_DPL_REACH)]} {
  source $::env(EU_ROOT)/syn/dpl_reach.tcl
}
