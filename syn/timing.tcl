# =============================================================================
# timing.tcl : buffered slow-corner timing of one synthesized unit
# =============================================================================

set unit   $::env(EU_UNIT)
set worst  $::env(EU_WORST_PATHS)

foreach lef $::env(EU_LEFS) {
  read_lef $lef
}
foreach lib $::env(EU_LIBS) {
  read_liberty $lib
}
read_verilog $::env(EU_NETLIST)
link_design $unit
read_sdc $::env(EU_SDC)
source $::env(EU_SET_RC)

foreach pattern $::env(EU_DONT_USE) {
  set cells [get_lib_cells -quiet $pattern]
  if {[llength $cells] > 0} {
    set_dont_use $cells
  }
}

# -----------------------------------------------------------------------------
# Buffering
# -----------------------------------------------------------------------------
# The netlist is not placed, so the repair sees pin loads and no wire. It
# builds a buffer tree on every net by gain and then fixes the library's slew
# and load limits, which removes the unbuffered high-fanout nets that dominate
# the synthesis timing.
initialize_floorplan -utilization $::env(EU_UTILIZATION) -aspect_ratio 1 -core_space 2 \
  -site $::env(EU_SITE)
source $::env(EU_MAKE_TRACKS)

set cells_before [llength [get_cells -hierarchical *]]
repair_design -pre_placement -buffer_gain $::env(EU_BUFFER_GAIN)
set cells_after [llength [get_cells -hierarchical *]]
puts [format "repair_design: %d cells before, %d after" $cells_before $cells_after]

# -----------------------------------------------------------------------------
# Register-to-register setup at the slow corner
# -----------------------------------------------------------------------------
proc path_cells {path_end} {
  return [expr {([llength [get_property $path_end points]] - 2) / 2}]
}

set from [all_registers -clock_pins]
set to   [all_registers -data_pins]

puts "== worst buffered register-to-register path of $unit"
report_checks -path_delay max -from $from -to $to -group_path_count 1 \
  -fields {fanout cap slew} -digits 1

set paths [find_timing_paths -path_delay max -from $from -to $to \
  -group_path_count $worst -endpoint_path_count 1 -unique_paths_to_endpoint]
if {[llength $paths] == 0} {
  puts "no register-to-register path found"
  exit 1
}

set path_end [lindex $paths 0]
puts [format "buffered register-to-register slack %.1f ps at period %.1f ps, %d cells" \
  [get_property $path_end slack] [get_property [get_clocks clk] period] [path_cells $path_end]]

puts "== worst $worst buffered register-to-register endpoints of $unit"
foreach path_end $paths {
  puts [format "path  slack %8.1f  cells %3d  %s -> %s" [get_property $path_end slack] \
    [path_cells $path_end] [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}

# The path ends above are released by the next search
set failing [find_timing_paths -path_delay max -from $from -to $to -slack_max 0 \
  -group_path_count 1000000 -endpoint_path_count 1]
set total 0.0
foreach path_end $failing {
  set total [expr {$total + [get_property $path_end slack]}]
}
puts [format "buffered register-to-register failing endpoints %d, total negative slack %.1f ps" \
  [llength $failing] $total]

# -----------------------------------------------------------------------------
# Input-to-register setup at the slow corner
# -----------------------------------------------------------------------------
# These paths get the 40 % logic share of the cycle less setup. The path ends
# are copied out before the next search releases them.
set inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]

proc input_paths {inputs to args} {
  set found {}
  foreach path_end [find_timing_paths -path_delay max -from $inputs -to $to \
    -endpoint_path_count 1 -unique_paths_to_endpoint {*}$args] {
    lappend found [list [get_property $path_end slack] [path_cells $path_end] \
      [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]]]
  }
  return $found
}

set worst_inputs [input_paths $inputs $to -group_path_count $worst]
if {[llength $worst_inputs] == 0} {
  puts "no input-to-register path found"
  exit 1
}

lassign [lindex $worst_inputs 0] slack cells startpoint endpoint
puts "== worst buffered input-to-register path of $unit"
report_checks -path_delay max -from [get_ports $startpoint] -to [get_pins $endpoint] \
  -fields {fanout cap slew} -digits 1
puts [format "buffered input-to-register slack %.1f ps, %d cells" $slack $cells]

puts "== worst $worst buffered input-to-register endpoints of $unit"
foreach input_path $worst_inputs {
  lassign $input_path slack cells startpoint endpoint
  puts [format "input  slack %8.1f  cells %3d  %s -> %s" $slack $cells $startpoint $endpoint]
}

set total 0.0
set failing [input_paths $inputs $to -slack_max 0 -group_path_count 1000000]
foreach input_path $failing {
  set total [expr {$total + [lindex $input_path 0]}]
}
puts [format "buffered input-to-register failing endpoints %d, total negative slack %.1f ps" \
  [llength $failing] $total]
