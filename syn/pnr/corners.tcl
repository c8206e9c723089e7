# Core size and worst setup and hold slack of the routed design at each corner
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
if { [file exists $::env(RESULTS_DIR)/6_final.spef] } {
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  estimate_parasitics -global_routing
}
set core [[ord::get_db_block] getCoreArea]
puts "rzf_core [ord::dbu_to_microns [$core dx]] [ord::dbu_to_microns [$core dy]]"
foreach corner $::env(CORNERS) {
  puts "rzf_corner $corner setup"
  report_checks -path_delay max -scenes $corner -format slack_only -digits 1
  puts "rzf_corner $corner hold"
  report_checks -path_delay min -scenes $corner -format slack_only -digits 1
}
