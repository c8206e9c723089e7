# Yosys synthesis of one PE for the ASAP7 slow corner
yosys -import

set top $::env(PE_TOP)
set out_dir $::env(PE_OUT)
set libs $::env(PE_LIBS)
set seq_lib $::env(PE_SEQ_LIB)
set period $::env(PE_PERIOD_PS)

set dont_use {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $pattern
}
set lib_args {}
foreach lib $libs {
  lappend lib_args -liberty $lib
}

# Cell interfaces, so the checks know the pin directions
foreach lib $libs {
  read_liberty -lib $lib
}

read_slang -D SYNTHESIS --ignore-assertions -I rtl/include --top $top {*}$::env(PE_FILES)
hierarchy -check -top $top
synth -flatten -top $top -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v

dfflibmap -liberty $seq_lib {*}$dont_use
opt
setundef -zero

# Clock period and driver for abc's delay target
set constr [open $out_dir/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.0"
close $constr
abc -D $::env(PE_ABC_PS) -constr $out_dir/abc.constr {*}$lib_args {*}$dont_use

splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
check -assert -mapped
tee -o $out_dir/$top.stat.txt stat {*}$lib_args
write_verilog -noattr -noexpr -nohex -nodec $out_dir/$top.v
