# OpenSTA setup check of one synthesized PE at the slow corner
set top $::env(PE_TOP)
set out_dir $::env(PE_OUT)
set period $::env(PE_PERIOD_PS)

foreach lib $::env(PE_LIBS) {
  read_liberty $lib
}
read_verilog $out_dir/$top.v
link_design $top

# The PE sits between array registers, so its ports are timed as flop to flop.
# The reset is left untimed because it has no buffer tree before placement.
create_clock -name clk -period $period [get_ports clk]
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay 0 -clock clk $data_inputs
set_output_delay 0 -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.0 [all_outputs]

report_checks -path_delay max -group_path_count 3 -digits 1
report_tns -digits 1
report_worst_slack -max -digits 1
