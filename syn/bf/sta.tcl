# =============================================================================
# sta.tcl : OpenSTA check of the eu_bf netlist at 400 MHz
# =============================================================================

set out    $::env(BF_SYN_OUT)
set macros $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

foreach lib [lsort [glob $out/lib/asap7sc7p5t_*.lib]] {
  read_liberty $lib
}
read_liberty $macros/fakeregfile_128x64.lib
read_verilog $out/eu_bf.v
link_design eu_bf

# -----------------------------------------------------------------------------
# Constraints (ps)
# -----------------------------------------------------------------------------
create_clock -name clk -period 2500 [get_ports clk]
set_input_delay  500 -clock clk [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_output_delay 500 -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R [delete_from_list [all_inputs] [get_ports clk]]
set_load 4 [all_outputs]

# The reset net is buffered only after placement, so it is not timed here
set_false_path -from [get_ports rst_n]

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
report_checks -path_delay max -group_path_count 3 -fields {fanout cap slew} -digits 1
report_wns -digits 1
report_tns -digits 1
report_worst_slack -max -digits 1
