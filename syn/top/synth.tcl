# Hierarchical synthesis of the top to ASAP7 RVT cells, slow corner
yosys -import

set root $::env(SYN_ROOT)
set top $::env(SYN_TOP)
set seq_lib lib/SEQ.lib
set comb_libs [list lib/AO.lib lib/INVBUF.lib lib/OA.lib lib/SIMPLE.lib]
set macro_libs [lsort [glob lib/fakeram7_*.lib]]

set dont_use {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $pattern
}
set comb_args {}
foreach lib $comb_libs {
  lappend comb_args -liberty $lib
}
set stat_args $comb_args
foreach lib [concat [list $seq_lib] $macro_libs] {
  lappend stat_args -liberty $lib
}

# Cell interfaces, so that mapped cells keep their pin directions
foreach lib [concat $comb_libs [list $seq_lib]] {
  read_liberty -lib $lib
}

# One module per parameter set, merged after elaboration. The report
# compares these cell counts with those of the elaborated design.
read_rtlil dedup.il
hierarchy -check -top $top
tee -q -o dedup_stat.txt stat -top $top

# The coarse and fine parts of synth, with single optimization passes in
# place of its opt loops after memory_map and without its check passes. On
# the memory mux trees and wide word-level cells the first check ran for more
# than seven minutes and the opt loops for about 25, and abc does the logic
# optimization anyway. The mapped netlist is checked at the end.
opt_expr
opt_clean
opt -nodffe -nosdff
fsm
opt
wreduce
peepopt
opt_clean
alumacc
share
opt
memory -nomap
opt_clean

memory_map
opt_expr
opt_clean
techmap -map +/techmap.v -map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
opt_expr
opt_merge
opt_dff
opt_clean -purge

dfflibmap -liberty $seq_lib {*}$dont_use
opt_clean
setundef -zero
write_rtlil premap.il

# abc maps each module on its own for a delay 10% under the period, which
# leaves room for placement and wires
set constr [open abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.0"
close $constr
abc -constr abc.constr -script $root/syn/top/abc.script {*}$comb_args {*}$dont_use

opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge
check -assert -mapped

tee -o stat.txt stat -top $top {*}$stat_args
tee -q -o stat.json stat -json -top $top {*}$stat_args
write_verilog -noattr -noexpr -nohex -nodec netlist.v
