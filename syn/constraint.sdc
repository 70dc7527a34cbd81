# =============================================================================
# constraint.sdc : out-of-context unit constraints at 400 MHz
# =============================================================================

set period        2500
set logic_share   0.4
set io_delay      [expr {$period * (1.0 - $logic_share)}]
set clock_to_q    25
set latency_floor 50
set hold_budget   [expr {$clock_to_q + $latency_floor}]

create_clock -name clk -period $period [get_ports clk]

# -----------------------------------------------------------------------------
# Unit boundary
# -----------------------------------------------------------------------------
# Logic between a port and a register gets 40 % of the cycle on each side of a
# unit-to-unit link, so the link meets at the top when both units meet here and
# 20 % is left for the wire. A path from an input straight to an output cannot
# meet this budget and is timed in its own group.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]

set_input_delay  -max $io_delay -clock clk $data_inputs
set_output_delay -max $io_delay -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R $data_inputs
set_load 4 [all_outputs]

group_path -name feedthrough -from $data_inputs -to [all_outputs]

# -----------------------------------------------------------------------------
# Hold budget
# -----------------------------------------------------------------------------
# An input changes no earlier than the clock-to-Q of the fastest flop after
# the clock reaches that flop. DFFHQNx1_ASAP7_75t_R, the fastest flop the flow
# maps to, switches 27.1 ps after a 5 ps clock edge into no load at the fast
# corner (x2, x3 and DFFHQx4 take 33.9 ps or more), so 25 ps is used. The
# clock reaches the launching flop through the clock tree of its own unit,
# and latency_floor is the least insertion delay that every unit is taken to
# have at the fast corner. The latencies of the unit layouts are listed in
# syn/clock_latency.txt, and the earliest sink of eu_rec_arb, the smallest
# unit laid out (375 sinks), sees the clock about 60 ps after its pin. A
# capture tree longer than the floor is padded out on the inputs by the hold
# repair, at the slow corner by its whole slow-corner latency less the floor.
#
# An output may change no earlier than the input minimum of the unit it
# drives, so its minimum is the negative of that value. The two budgets sum to
# zero, so a link meets hold at the top when both of its units meet here and
# the top clock reaches their clock pins together. make synth UNIT=eu_top_small
# checks at the fast corner that the earliest change at every unit input,
# with the clock latencies of the unit layouts, comes no sooner than the
# input minimum.
set_input_delay  -min $hold_budget -clock clk $data_inputs
set_output_delay -min [expr {-$hold_budget}] -clock clk [all_outputs]

# The reset is buffered only after placement, so synthesis leaves it untimed
# and the layout run (EU_RESET_TIMED) gives it the data input budgets
if {[info exists ::env(EU_RESET_TIMED)]} {
  set_input_delay  -max $io_delay -clock clk [get_ports rst_n]
  set_input_delay  -min $hold_budget -clock clk [get_ports rst_n]
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R [get_ports rst_n]
} else {
  set_false_path -from [get_ports rst_n]
}
