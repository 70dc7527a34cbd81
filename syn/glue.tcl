# =============================================================================
# glue.tcl : unit stubs to black boxes named as their netlists
# =============================================================================

# Every stub instance was elaborated as its own module, named after the unit
# and the instance path. The first one of a unit is renamed to the unit and
# kept as a black box, and every instance is pointed at it, because a module
# rename leaves the cell types as they were. The Tcl rename command hides the
# Yosys one, so the passes are called through yosys.
set map [open $::env(EU_GLUE_MAP)]
while {[gets $map line] >= 0} {
  lassign $line unit module
  if {![info exists kept($unit)]} {
    yosys rename $module $unit
    yosys setattr -mod -set blackbox 1 $unit
    set kept($unit) 1
  }
  yosys chtype -map $module $unit
}
close $map

yosys hierarchy -check -top $::env(DESIGN_NAME)
