[options]
mode prove
depth 4
timeout 300

[engines]
smtbmc yices

[script]
read_slang --top rzf_formal_seq_kvfill -I include -I seq --map-keyword-version 1364-2005+*.v seq/rzf_seq_fill.v rzf_formal_seq_kvfill.sv
prep -top rzf_formal_seq_kvfill
select -assert-count 1 w:u_mutant.kvfill_loaded %ci1 t:$aldff %i
connect -port $driver$u_mutant.kvfill_loaded AD 1'1
setundef -zero

[files]
rtl/include/
rtl/seq/
syn/formal/rzf_formal_seq_kvfill.sv
