# Structural elaboration checks, run after read_slang has built the design
hierarchy -check
proc
flatten
opt_clean

# No latches
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr t:$_DLATCH_* t:$_SR_*

# No loops, undriven or multiply driven nets, or initial values
check -assert -noinit -initdrv
