# Worst setup slack of the synthesized rzf_exp2 at 480 MHz, slow corner
foreach lib [lsort [glob lib/*.lib]] {
  read_liberty $lib
}
read_verilog rzf_exp2.v
link_design rzf_exp2

# The lane sits between flops on both sides, so its ports get no extra delay
create_clock -name clk -period 2083 [get_ports clk]
set_input_delay 0 -clock clk [delete_from_list [all_inputs] [get_ports clk]]
set_output_delay 0 -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] [get_ports clk]]
set_load 2.0 [all_outputs]

report_checks -path_delay max -group_path_count 3 -format full -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1
