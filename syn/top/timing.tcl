# OpenSTA setup check of one synthesized module at the slow corner, before
# placement
foreach lib [concat [list lib/AO.lib lib/INVBUF.lib lib/OA.lib lib/SIMPLE.lib lib/SEQ.lib] \
  [lsort [glob lib/fakeram7_*.lib]]] {
  read_liberty $lib
}
set module $::env(SYN_MODULE)
read_verilog modules/$module.v
link_design $module

read_sdc $::env(SYN_ROOT)/syn/top/module.sdc
set sta_recovery_removal_checks_enabled 0

puts "== module $module"
puts "== worst paths"
report_checks -path_delay max -group_path_count $::env(SYN_PATHS) -endpoint_path_count 1 \
  -fields {fanout} -digits 1
puts "== summary"
report_wns -digits 1
report_tns -digits 1
report_worst_slack -max -digits 1
puts "== end"
