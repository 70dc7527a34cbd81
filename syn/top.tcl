# =============================================================================
# top.tcl : slow-corner timing of an assembled top from unit netlists
# =============================================================================

set started [clock seconds]
set top     $::env(EU_TOP)
set worst   $::env(EU_WORST_PATHS)
set scan    $::env(EU_LINK_PATHS)

proc elapsed {what} {
  puts [format "time %-24s %6d s" $what [expr {[clock seconds] - $::started}]]
}

foreach lib $::env(EU_LIBS) {
  read_liberty $lib
}

# -----------------------------------------------------------------------------
# Netlists and link
# -----------------------------------------------------------------------------
# Every message between the two markers fails the run, because OpenSTA only
# warns when it turns a missing module into an empty black box
puts "== link begin"
foreach netlist $::env(EU_NETLISTS) {
  read_verilog $netlist
}
link_design $top
puts "== link end"
elapsed link

# Unit instances as the glue names them, each linked to its own module
array set unit_of {}
foreach {path unit} $::env(EU_INSTANCES) {
  set unit_of($path) $unit
}
set unit_cells {}
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  if {![info exists unit_of($name)]} {
    continue
  }
  set ref [get_property $cell ref_name]
  if {$ref ne $unit_of($name) || ![get_property $cell is_hierarchical]} {
    puts "unresolved unit instance $name of $ref"
    continue
  }
  lappend unit_cells $cell
  puts "unit instance $name $ref"
}
puts [format "unit instances %d of %d" [llength $unit_cells] [array size unit_of]]

puts "== sdc begin"
read_sdc $::env(EU_SDC)
puts "== sdc end"

puts "== check_setup begin"
check_setup -verbose -unconstrained_endpoints -multiple_clock -no_clock -no_input_delay \
  -no_output_delay -loops -generated_clocks
puts "== check_setup end"

# The reset is a false path, so an endpoint that only the reset reaches is
# untimed with it. Any other unconstrained endpoint fails the run.
puts "== untimed endpoints"
set untimed 0
foreach item [sta::check_timing_cmd 0 0 0 0 1 0 0] {
  foreach name [lrange $item 1 end] {
    set object [get_pins -quiet $name]
    if {$object eq {}} {
      set object [get_ports -quiet $name]
    }
    if {$object eq {}} {
      puts "unconstrained endpoint $name not found"
      continue
    }
    # Past a few hundred the run fails anyway, so the rest go unclassified
    if {$untimed >= 200} {
      puts "unconstrained endpoint $name not classified"
      incr untimed
      continue
    }
    set sources {}
    foreach start [get_fanin -to $object -startpoints_only -flat] {
      lappend sources [get_full_name $start]
    }
    set sources [lsort -unique $sources]
    if {$sources eq {rst_n}} {
      puts "reset-only endpoint $name"
    } else {
      puts "unconstrained endpoint $name from [lrange $sources 0 4]"
    }
    incr untimed
  }
}
puts "untimed endpoints $untimed"
elapsed checks

# -----------------------------------------------------------------------------
# Path records
# -----------------------------------------------------------------------------
# The unit of a pin is the unit instance at the head of its name, and a port
# has none. Path ends are released by the next search, so each search is
# turned into plain records at once.
proc unit_of_pin {name} {
  set head [lindex [split $name /] 0]
  if {$head eq $name} {
    return port
  }
  if {[info exists ::unit_of($head)]} {
    return $head
  }
  return glue
}

proc records {path_ends} {
  set result {}
  foreach path_end $path_ends {
    set from [get_full_name [get_property $path_end startpoint]]
    set to   [get_full_name [get_property $path_end endpoint]]
    lappend result [list [get_property $path_end slack] $from $to \
      [unit_of_pin $from] [unit_of_pin $to]]
  }
  return $result
}

proc print_path {tag record} {
  lassign $record slack from to from_unit to_unit
  puts [format "%s  slack %9.1f  units %s -> %s  from %s  to %s" $tag $slack $from_unit \
    $to_unit $from $to]
}

set registers [all_registers -clock_pins]
set captures  [all_registers -data_pins]

# -----------------------------------------------------------------------------
# Register-to-register paths
# -----------------------------------------------------------------------------
puts "== worst register-to-register paths"
set found [records [find_timing_paths -path_delay max -from $registers -to $captures \
  -group_path_count $worst -endpoint_path_count 1 -unique_paths_to_endpoint]]
foreach record $found {
  print_path regreg $record
}
puts [format "register-to-register paths %d" [llength $found]]
elapsed register-to-register

# -----------------------------------------------------------------------------
# Paths that cross units
# -----------------------------------------------------------------------------
# A path between units enters its end unit through an input pin of it, and
# the glue holds no register. One search through every unit input gives each
# endpoint its worst path from a register outside its own unit. A search a
# unit would time the whole design once for every unit.
puts "== unit links"
set inputs {}
foreach cell $unit_cells {
  foreach pin [get_pins -of_objects $cell] {
    set port [lindex [split [get_full_name $pin] /] end]
    if {[get_property $pin direction] eq "input" && $port ne "clk"} {
      lappend inputs $pin
    }
  }
}
set crossing {}
array set link_worst {}
array set link_count {}
foreach record [records [find_timing_paths -path_delay max -from $registers -through $inputs \
  -group_path_count $scan -endpoint_path_count 1 -unique_paths_to_endpoint]] {
  lassign $record slack from to from_unit to_unit
  if {$from_unit eq $to_unit} {
    continue
  }
  lappend crossing $record
  set key "$from_unit -> $to_unit"
  if {![info exists link_worst($key)] || $slack < $link_worst($key)} {
    set link_worst($key) $slack
  }
  incr link_count($key)
}
foreach key [lsort [array names link_worst]] {
  puts [format "link  %-60s  paths %6d  worst %9.1f" $key $link_count($key) $link_worst($key)]
}
puts [format "unit links %d" [array size link_worst]]
elapsed links

puts "== worst paths between units"
set crossing [lrange [lsort -real -index 0 $crossing] 0 [expr {$worst - 1}]]
foreach record [lsort -index 3 [lsort -index 4 [lsort -real -index 0 $crossing]]] {
  print_path cross $record
}
puts [format "paths between units %d" [llength $crossing]]

# -----------------------------------------------------------------------------
# Top ports, one line a bus
# -----------------------------------------------------------------------------
proc port_bus {port} {
  regsub {\[[0-9]+\]$} [get_full_name $port] {} bus
  return $bus
}

# A search from an input or to an output covers the cone of that port only,
# so each bus is searched on its own
puts "== top ports"
array set buses {}
array set direction {}
foreach port [get_ports *] {
  set bus [port_bus $port]
  lappend buses($bus) $port
  set direction($bus) [expr {[get_property $port direction] eq "input" ? "in" : "out"}]
}
set lines 0
foreach bus [lsort [array names buses]] {
  set width [llength $buses($bus)]
  set dir $direction($bus)
  if {$bus eq "clk"} {
    puts [format "port  %-3s  %-22s  width %4d  clock" $dir $bus $width]
    incr lines
    continue
  }
  if {$dir eq "in"} {
    set ends [find_timing_paths -path_delay max -from $buses($bus) -group_path_count 1 \
      -endpoint_path_count 1]
  } else {
    set ends [find_timing_paths -path_delay max -to $buses($bus) -group_path_count 1 \
      -endpoint_path_count 1]
  }
  set best {}
  foreach record [records $ends] {
    if {$best eq {} || [lindex $record 0] < [lindex $best 0]} {
      set best $record
    }
  }
  if {$best eq {}} {
    # A false path (the reset) or a port that reaches no register
    puts [format "port  %-3s  %-22s  width %4d  no path" $dir $bus $width]
  } else {
    lassign $best slack from to from_unit to_unit
    puts [format "port  %-3s  %-22s  width %4d  slack %9.1f  units %s -> %s  from %s  to %s" \
      $dir $bus $width $slack $from_unit $to_unit $from $to]
  }
  incr lines
}
puts [format "top port buses %d" $lines]
elapsed ports

# -----------------------------------------------------------------------------
# Totals
# -----------------------------------------------------------------------------
puts "== totals"
set failing [find_timing_paths -path_delay max -slack_max 0 -group_path_count 10000000 \
  -endpoint_path_count 1]
set total 0.0
foreach path_end $failing {
  set total [expr {$total + [get_property $path_end slack]}]
}
set worst_slack {}
foreach group {clk feedthrough} {
  set record [lindex [records [find_timing_paths -path_delay max -path_group $group \
    -group_path_count 1 -endpoint_path_count 1]] 0]
  if {$record eq {}} {
    puts "group $group no path"
    continue
  }
  lassign $record slack from to
  puts [format "group %s worst %.1f ps from %s to %s" $group $slack $from $to]
  if {$worst_slack eq {} || $slack < $worst_slack} {
    set worst_slack $slack
  }
}
puts [format "worst slack %.1f ps at period %.1f ps" $worst_slack \
  [get_property [get_clocks clk] period]]
puts [format "failing endpoints %d, total negative slack %.1f ps" [llength $failing] $total]
elapsed totals
puts "== end"
