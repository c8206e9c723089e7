# 480 MHz, data pins only
create_clock -name clk -period 2083 [get_ports clk]

# The AXI ports face registers of the system interconnect, so they are timed
# flop to flop like the PE ports in unit synthesis
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay 0 -clock clk $data_inputs
set_output_delay 0 -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.0 [all_outputs]

# The reset has no buffer tree before placement, so neither the pin nor the
# synchronized reset is timed. Recovery and removal are switched off in the
# timing script for the same reason.
set_false_path -from [get_ports rst_n]
set_false_path -through [get_pins u_reset_sync/sync_rst_n]
