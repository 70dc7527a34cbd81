# =============================================================================
# top.tcl : setup or hold timing of an assembled top from unit netlists
# =============================================================================

set started [clock seconds]
set top     $::env(EU_TOP)
set worst   $::env(EU_WORST_PATHS)
set scan    $::env(EU_LINK_PATHS)

proc elapsed {what} {
  puts [format "time %s %d" $what [expr {[clock seconds] - $::started}]]
}

set failures 0
proc fail {text} {
  incr ::failures
  puts "fail $text"
}

# Messages of a step, one failure each
proc quiet {script} {
  sta::redirect_string_begin
  set code [catch {uplevel 1 $script} message]
  set text [sta::redirect_string_end]
  if {$code} {
    append text "\n$message"
  }
  return [lsearch -all -inline -not [split $text "\n"] {}]
}

foreach lib $::env(EU_LIBS) {
  read_liberty $lib
}
puts "== report"

# -----------------------------------------------------------------------------
# Netlists and link
# -----------------------------------------------------------------------------
# OpenSTA keeps the last of two modules of one name without a message, and
# turns a missing module into an empty black box with only a warning
set modules [regexp -all -inline -line {^module (\\\S+|[^ (]+)} \
  [exec grep -h {^module } {*}$::env(EU_NETLISTS)]]
foreach {line name} $modules {
  incr defined($name)
}
foreach name [lsort [array names defined]] {
  if {$defined($name) > 1} {
    fail "module $name defined $defined($name) times"
  }
}

set messages [quiet {
  foreach netlist $::env(EU_NETLISTS) {
    read_verilog $netlist
  }
  link_design $top
}]
foreach line $messages {
  fail "link: $line"
}
if {[catch {get_cells *}]} {
  exit
}
elapsed link

# -----------------------------------------------------------------------------
# Unit boundaries
# -----------------------------------------------------------------------------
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
    fail "unit instance $name is an unresolved $ref"
  } else {
    lappend unit_cells $cell
  }
}
if {[llength $unit_cells] != [array size unit_of]} {
  fail "[llength $unit_cells] of [array size unit_of] unit instances linked to their netlists"
}

# A glue pin missing on a netlist is a link warning, and an input of a
# netlist that the glue leaves open is found here
set boxed {}
foreach module $::env(EU_SPLIT) {
  set boxed [concat $boxed [get_cells -quiet -hierarchical -filter "ref_name == $module" *]]
}
foreach cell [concat $unit_cells $boxed] {
  foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
    if {[$pin net] eq "NULL"} {
      fail "open input [get_full_name $pin] of [get_property $cell ref_name]"
    }
  }
}

# A netlist that does not fit is not timed
if {$failures} {
  exit
}

# -----------------------------------------------------------------------------
# Constraints and checks
# -----------------------------------------------------------------------------
foreach line [quiet {read_sdc $::env(EU_SDC)}] {
  fail "sdc: $line"
}

# The reset is a false path in the constraints, so its missing input delay
# is the one finding expected here
set setup [quiet {check_setup -verbose -multiple_clock -no_clock -no_input_delay \
  -no_output_delay -loops -generated_clocks}]
if {$setup ne [list "Warning: There is 1 input port missing set_input_delay." "  rst_n"]} {
  fail "check_setup: [join $setup { | }]"
}

# An endpoint that only the reset reaches is untimed with it, and any other
# unconstrained endpoint fails the run
set untimed 0
foreach item [sta::check_timing_cmd 0 0 0 0 1 0 0] {
  foreach name [lrange $item 1 end] {
    # Past a few hundred the run fails anyway, so the rest go unclassified
    if {[incr untimed] > 200} {
      fail "unconstrained endpoint $name"
      continue
    }
    set object [get_pins -quiet $name]
    if {$object eq {}} {
      set object [get_ports -quiet $name]
    }
    set sources {}
    foreach start [get_fanin -to $object -startpoints_only -flat] {
      lappend sources [get_full_name $start]
    }
    set sources [lsort -unique $sources]
    if {$sources eq {rst_n}} {
      puts "reset $name"
    } else {
      fail "unconstrained endpoint $name from [lrange $sources 0 4]"
    }
  }
}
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
  puts [format "%s %.1f  %s -> %s  %s -> %s" $tag $slack $from_unit $to_unit $from $to]
}

set registers [all_registers -clock_pins]
set captures  [all_registers -data_pins]

# The fast-corner run times hold alone
if {[info exists ::env(EU_HOLD)]} {
  source [file join [file dirname [info script]] top_hold.tcl]
  puts "end"
  exit
}

# -----------------------------------------------------------------------------
# Register-to-register paths
# -----------------------------------------------------------------------------
foreach record [records [find_timing_paths -path_delay max -from $registers -to $captures \
  -group_path_count $worst -endpoint_path_count 1 -unique_paths_to_endpoint]] {
  print_path regreg $record
}
elapsed register-to-register

# -----------------------------------------------------------------------------
# Paths that cross units
# -----------------------------------------------------------------------------
# A path between units enters its end unit through an input pin of it, and
# the glue holds no register. One search through every unit input gives each
# endpoint its worst path from a register outside its own unit. A search a
# unit would time the whole design once for every unit.
set inputs {}
foreach cell $unit_cells {
  foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
    if {[lindex [split [get_full_name $pin] /] end] ne "clk"} {
      lappend inputs $pin
    }
  }
}
set crossing {}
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
  puts [format "link %.1f  %s  paths %d" $link_worst($key) $key $link_count($key)]
}
elapsed links

set crossing [lrange [lsort -real -index 0 $crossing] 0 [expr {$worst - 1}]]
foreach record [lsort -index 3 [lsort -index 4 $crossing]] {
  print_path cross $record
}

# -----------------------------------------------------------------------------
# Top ports, one line a bus
# -----------------------------------------------------------------------------
# A search from an input or to an output covers the cone of that port only,
# so each bus is searched on its own
foreach port [get_ports *] {
  regsub {\[[0-9]+\]$} [get_full_name $port] {} bus
  lappend buses($bus) $port
  set direction($bus) [expr {[get_property $port direction] eq "input" ? "in" : "out"}]
}
foreach bus [lsort [array names buses]] {
  set head "port $direction($bus) $bus [llength $buses($bus)]"
  if {$bus eq "clk"} {
    puts "$head clock"
    continue
  }
  if {$direction($bus) eq "in"} {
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
    puts "$head none"
  } else {
    lassign $best slack from to from_unit to_unit
    puts [format "%s %.1f  %s -> %s  %s -> %s" $head $slack $from_unit $to_unit $from $to]
  }
}
elapsed ports

# -----------------------------------------------------------------------------
# Totals
# -----------------------------------------------------------------------------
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
    puts "group $group none"
    continue
  }
  lassign $record slack from to
  puts [format "group %s %.1f  %s -> %s" $group $slack $from $to]
  if {$worst_slack eq {} || $slack < $worst_slack} {
    set worst_slack $slack
  }
}
puts [format "worst %.1f period %.1f" $worst_slack [get_property [get_clocks clk] period]]
puts [format "failing %d tns %.1f" [llength $failing] $total]
elapsed totals
puts "end"
