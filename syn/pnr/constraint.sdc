# One 480 MHz clock. Every port gets a maximum delay that leaves 30% of the
# period to the logic beyond it. For hold, each unit guarantees io_min at its
# outputs (a negative minimum output delay makes the port's hold requirement
# +io_min) and may assume the same at its inputs, so both sides of a unit
# boundary are checked for the same figure. The reset is timed like any input,
# which gives its recovery and removal checks.
set clk_period 2083
set io_max [expr {$clk_period * 0.3}]
set io_min [expr {$clk_period * 0.05}]

# A unit without a clock port (the FP8 converter) is timed from a virtual
# clock, so its paths from port to port get 40% of the period
if {[llength [get_ports -quiet clk]] > 0} {
  create_clock -name clk -period $clk_period [get_ports clk]
} else {
  create_clock -name clk -period $clk_period
}

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min [expr {-$io_min}] -clock clk [all_outputs]
