# rzf_exp2 to ASAP7 RVT cells, slow corner, 2083 ps target
yosys -import

set seq_lib lib/SEQ.lib
set libs [lsort [glob lib/*.lib]]

# Cell interfaces, so that mapped cells keep their pin directions
foreach lib $libs {
  read_liberty -lib $lib
}

read_slang -I $::env(ROOT)/rtl/include $::env(ROOT)/rtl/softmax/rzf_exp2.v --top rzf_exp2
hierarchy -check -top rzf_exp2
synth -top rzf_exp2 -flatten -booth -noabc -extra-map $::env(KOGGE_STONE)
opt_clean -purge

# Same cell restrictions as the platform flow
dfflibmap -liberty $seq_lib -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7*

# ABC gets the combinational libraries only; it stops on the sequential one
set abc_libs {}
foreach lib $libs {
  if {$lib ne $seq_lib} {
    lappend abc_libs -liberty $lib
  }
}
# Delay-targeted mapping with sizing; the default script takes far longer here
abc {*}$abc_libs -script $::env(ROOT)/syn/exp2/abc.script -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* \
  -dont_use SDF* -dont_use ICG*
hilomap -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge
check -assert

tee -o cells.rpt stat {*}$abc_libs -liberty $seq_lib
write_verilog -noattr rzf_exp2.v
