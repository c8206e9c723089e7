[options]
mode prove
depth 8
timeout 300

[engines]
smtbmc yices

[script]
read_slang --top rzf_formal_ls_release -I include --map-keyword-version 1364-2005+*.v rzf_ls_release.v rzf_formal_ls_release.sv
prep -top rzf_formal_ls_release
select -assert-count 5 w:u_mutant.rel_entry* %ci1 t:$aldff %i
connect -port $driver$u_mutant.rel_entry[0] AD 8'hff
connect -port $driver$u_mutant.rel_entry[1] AD 8'hff
connect -port $driver$u_mutant.rel_entry[2] AD 8'hff
connect -port $driver$u_mutant.rel_entry[3] AD 8'hff
connect -port $driver$u_mutant.rel_entry[4] AD 8'hff
setundef -zero

[files]
rtl/include/
rtl/lockstep/rzf_ls_release.v
syn/formal/rzf_formal_ls_release.sv
