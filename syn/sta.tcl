# =============================================================================
# sta.tcl : slow-corner timing of one synthesized unit
# =============================================================================

set unit $::env(EU_UNIT)

foreach lib $::env(EU_LIBS) {
  read_liberty $lib
}
read_verilog $::env(EU_NETLIST)
link_design $unit
read_sdc $::env(EU_SDC)

# -----------------------------------------------------------------------------
# Register-bounded paths
# -----------------------------------------------------------------------------
puts "== worst register-bounded path of $unit"
report_checks -path_delay max -group_path_count 1 -fields {fanout cap slew} -digits 1 \
  -path_group clk
proc path_cells {path_end} {
  return [expr {([llength [get_property $path_end points]] - 2) / 2}]
}

set worst_path [find_timing_paths -path_delay max -group_path_count 1 -path_group clk]
if {[llength $worst_path] > 0} {
  set path_end [lindex $worst_path 0]
  puts [format "worst register-bounded slack %.1f, %d cells" [get_property $path_end slack] \
    [path_cells $path_end]]
}
report_tns -digits 1

# -----------------------------------------------------------------------------
# Input-to-output paths, one line a port pair with its cell count
# -----------------------------------------------------------------------------
proc port_bus {pin} {
  regsub {\[[0-9]+\]$} [get_full_name $pin] {} bus
  return $bus
}

# Each input bus is searched on its own, because a search over all inputs
# keeps a bounded number of paths an endpoint and drops the buses behind them
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
array set buses {}
foreach port $data_inputs {
  lappend buses([port_bus $port]) $port
}

array set worst {}
array set depth {}
foreach bus [lsort [array names buses]] {
  set through [find_timing_paths -path_delay max -from $buses($bus) -to [all_outputs] \
    -group_path_count 100000 -endpoint_path_count 1 -unique_paths_to_endpoint]
  foreach path_end $through {
    set to    [port_bus [get_property $path_end endpoint]]
    set slack [get_property $path_end slack]
    set cells [path_cells $path_end]
    set key   "$bus -> $to"
    if {![info exists worst($key)] || $slack < $worst($key)} {
      set worst($key) $slack
      set depth($key) $cells
    }
  }
}
puts "== input-to-output paths of $unit: [array size worst] port pairs"
foreach key [lsort [array names worst]] {
  puts [format "through  %-70s  cells %3d  slack %8.1f" $key $depth($key) $worst($key)]
}
