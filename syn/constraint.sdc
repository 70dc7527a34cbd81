# =============================================================================
# constraint.sdc : out-of-context unit constraints at 400 MHz
# =============================================================================

set period      2500
set logic_share 0.4
set io_delay    [expr {$period * (1.0 - $logic_share)}]
set clock_to_q  25
set hold_budget $clock_to_q

# The layout sources this file again after clock tree synthesis
# (syn/port_reference.tcl), and the clock built by then is kept
if {[llength [all_clocks]] == 0} {
  create_clock -name clk -period $period [get_ports clk]
}

# -----------------------------------------------------------------------------
# Reference sink
# -----------------------------------------------------------------------------
# Port delays count from the clock edge at the unit's earliest register clock
# pin, which the layout names in eu_reference_pin once its clock tree is
# built. Before that the clock is ideal, and the edge at the clock pin is the
# edge at every sink.
set reference {}
if {[info exists ::eu_reference_pin]} {
  set reference [list -reference_pin $::eu_reference_pin]
}

# -----------------------------------------------------------------------------
# Unit boundary
# -----------------------------------------------------------------------------
# Logic between a port and a register gets 40 % of the cycle on each side of a
# unit-to-unit link, so the link meets at the top when both units meet here and
# 20 % is left for the wire. A path from an input straight to an output cannot
# meet this budget and is timed in its own group.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]

set_input_delay  -max $io_delay -clock clk {*}$reference $data_inputs
set_output_delay -max $io_delay -clock clk {*}$reference [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R $data_inputs
set_load 4 [all_outputs]

group_path -name feedthrough -from $data_inputs -to [all_outputs]

# -----------------------------------------------------------------------------
# Hold budget
# -----------------------------------------------------------------------------
# An input changes no earlier than the clock-to-Q of the fastest flop after
# the edge at the reference sink of the unit that drives it, because the top
# clock tree brings the reference sinks of all units to one time.
# DFFHQNx1_ASAP7_75t_R, the fastest flop the flow maps to, switches 27.1 ps
# after a 5 ps clock edge into no load at the fast corner (x2, x3 and DFFHQx4
# take 33.9 ps or more), so 25 ps is used. An output may change no earlier
# than the input minimum of the unit it drives, so its minimum is the
# negative of that value. The registers of a unit see the clock at about or
# after its reference sink, so the outputs meet the minimum with the
# clock-to-Q of their flops, and the hold repair pads the inputs of a unit by
# the spread of its own clock tree.
set_input_delay  -min $hold_budget -clock clk {*}$reference $data_inputs
set_output_delay -min [expr {-$hold_budget}] -clock clk {*}$reference [all_outputs]

# The reset is buffered only after placement, so synthesis leaves it untimed
# and the layout run (EU_RESET_TIMED) gives it the data input budgets
if {[info exists ::env(EU_RESET_TIMED)]} {
  set_input_delay  -max $io_delay -clock clk {*}$reference [get_ports rst_n]
  set_input_delay  -min $hold_budget -clock clk {*}$reference [get_ports rst_n]
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R [get_ports rst_n]
} else {
  set_false_path -from [get_ports rst_n]
}
