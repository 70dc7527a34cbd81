# =============================================================================
# constraint.sdc : out-of-context unit constraints at 400 MHz
# =============================================================================

set period      2500
set logic_share 0.4
set io_delay    [expr {$period * (1.0 - $logic_share)}]

create_clock -name clk -period $period [get_ports clk]

# -----------------------------------------------------------------------------
# Unit boundary
# -----------------------------------------------------------------------------
# Logic between a port and a register gets 40 % of the cycle on each side of a
# unit-to-unit link, so the link meets at the top when both units meet here and
# 20 % is left for the wire. A path from an input straight to an output cannot
# meet this budget and is timed in its own group.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]

set_input_delay  $io_delay -clock clk $data_inputs
set_output_delay $io_delay -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R $data_inputs
set_load 4 [all_outputs]

group_path -name feedthrough -from $data_inputs -to [all_outputs]

# The reset is buffered only after placement, so synthesis leaves it untimed
# and the layout run (EU_RESET_TIMED) gives it the data input budget
if {[info exists ::env(EU_RESET_TIMED)]} {
  set_input_delay  $io_delay -clock clk [get_ports rst_n]
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R [get_ports rst_n]
} else {
  set_false_path -from [get_ports rst_n]
}
