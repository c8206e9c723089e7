# 480 MHz, data pins only
set period $::env(SYN_PERIOD)
set budget [expr {$::env(SYN_PORT_BUDGET) * $period}]
create_clock -name clk -period $period [get_ports -quiet clk]

# Every module is timed alone, so its ports and the ports of its cut-off
# clocked submodules get a fixed share of the period. An input arrives and
# an output is required that far from the clock edge.
set data_inputs [delete_from_list [all_inputs] [get_ports -quiet {clk rst_n}]]
set_input_delay $budget -clock clk $data_inputs
set_output_delay $budget -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.0 [all_outputs]

# The reset has no buffer tree before placement, so neither the pin nor the
# synchronized reset is timed. Recovery and removal are switched off in the
# timing script for the same reason.
set reset_ports [get_ports -quiet {rst_n cut*_sync_rst_n}]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
