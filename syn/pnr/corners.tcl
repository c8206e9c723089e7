# Worst setup and hold slack of the routed design at each corner
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
if { [file exists $::env(RESULTS_DIR)/6_final.spef] } {
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  estimate_parasitics -global_routing
}
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack_corner [sta::find_corner $corner] max]
  set hold [sta::worst_slack_corner [sta::find_corner $corner] min]
  puts [format "rzf_corner %s setup %.1f hold %.1f" $corner $setup $hold]
}
