# =============================================================================
# pnr_report.tcl : figures of one routed unit for the layout summary
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set out [open $::env(EU_FIGURES) w]
proc figure {key value} {
  puts $::out "$key $value"
}

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]

# -----------------------------------------------------------------------------
# Cells and area
# -----------------------------------------------------------------------------
set physical_only [find_physical_only_masters]
set cells      0
set macros     0
set cell_area  0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core      [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]

figure cells       $cells
figure macros      $macros
figure cell_area   [format %.2f $cell_area]
figure core_area   [format %.2f $core_area]
figure utilization [format %.1f [expr {100.0 * $cell_area / $core_area}]]

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------
# A net with fewer than two pins has nothing to route
set nets     0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [lsearch -exact {POWER GROUND} [$net getSigType]] >= 0} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts "unrouted net [$net getName]"
  }
}
figure nets     $nets
figure unrouted $unrouted

# -----------------------------------------------------------------------------
# Timing at each corner
# -----------------------------------------------------------------------------
proc worst_slack {scene delay args} {
  set paths [find_timing_paths -path_delay $delay -group_path_count 1 -scenes $scene {*}$args]
  if {[llength $paths] == 0} {
    return none
  }
  set worst 1e30
  foreach path $paths {
    set worst [expr {min($worst, [get_property $path slack])}]
  }
  return [format %.1f $worst]
}

foreach clock [all_clocks] {
  figure clock "[get_full_name $clock] [get_property $clock period]"
}

# Latency of the rising clock edge at the unit's sinks, earliest and latest
proc clock_latency {scene} {
  sta::redirect_string_begin
  report_clock_latency -digits 1 -scenes $scene
  set text [sta::redirect_string_end]
  if {![regexp -line {^\s+(-?[0-9.]+)\s+(-?[0-9.]+) latency$} $text -> early late]} {
    return none
  }
  return "$early $late"
}

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]

foreach name [sta::scenes] {
  set scene [sta::find_scene $name]
  figure "clock_latency_$name" [clock_latency $name]
  figure "setup_wns_$name"               [worst_slack $name max]
  figure "setup_wns_${name}_clk"         [worst_slack $name max -path_group clk]
  figure "setup_wns_${name}_feedthrough" [worst_slack $name max -path_group feedthrough]
  figure "setup_tns_$name" [format %.1f [expr {1e12 * [sta::total_negative_slack_scene_cmd $scene max]}]]
  figure "hold_wns_$name"  [worst_slack $name min]
  figure "hold_tns_$name"  [format %.1f [expr {1e12 * [sta::total_negative_slack_scene_cmd $scene min]}]]
  figure "hold_wns_${name}_inputs"  [worst_slack $name min -from $data_inputs]
  figure "hold_wns_${name}_outputs" [worst_slack $name min -to [all_outputs]]
  figure "reset_setup_wns_$name" [worst_slack $name max -from [get_ports rst_n]]
  figure "reset_hold_wns_$name"  [worst_slack $name min -from [get_ports rst_n]]
}

# An unbuffered net, the reset among them, shows as a slew or load violation
figure max_slew_violations [sta::max_slew_violation_count]
figure max_cap_violations  [sta::max_capacitance_violation_count]

# -----------------------------------------------------------------------------
# Reset tree and ports
# -----------------------------------------------------------------------------
set reset_net [[$block findBTerm rst_n] getNet]
figure reset_port_loads [llength [$reset_net getITerms]]
figure registers [llength [all_registers]]

# Supply pins of the final netlist take no delay
foreach bterm [$block getBTerms] {
  if {[lsearch -exact {POWER GROUND} [$bterm getSigType]] >= 0} {
    continue
  }
  figure port "[string tolower [$bterm getIoType]] [$bterm getName]"
}

# -----------------------------------------------------------------------------
# Reference sink
# -----------------------------------------------------------------------------
# The port delays count from the clock at one register pin, which the top
# clock tree must bring to the same time in every unit. Its arrival at each
# corner is read as the start of a path from an input given a zero minimum
# delay from that pin. This changes the constraints, so it comes last.
set sdc [open $::env(RESULTS_DIR)/6_final.sdc]
set sdc_text [read $sdc]
close $sdc
if {[regexp {\-reference_pin \[get_pins \{([^\}]+)\}\]} $sdc_text -> reference]} {
  figure reference_pin $reference
  set probe {}
  foreach port $data_inputs {
    if {[llength [find_timing_paths -path_delay min -from $port]] > 0} {
      set probe $port
      break
    }
  }
  if {$probe ne {}} {
    set_input_delay -min 0 -clock clk -reference_pin [get_pins $reference] $probe
    foreach name [sta::scenes] {
      set path  [lindex [find_timing_paths -path_delay min -from $probe -scenes $name] 0]
      set start [lindex [get_property $path points] 0]
      figure "reference_latency_$name" [format %.1f [get_property $start arrival]]
    }
  }
}

close $out
