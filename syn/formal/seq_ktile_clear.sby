[options]
mode prove
depth 2
timeout 300

[engines]
smtbmc yices

[script]
read_slang --top rzf_seq_issue -I include -I seq --map-keyword-version 1364-2005+*.v seq/rzf_seq_issue.v rzf_formal_seq_ktile.sv rzf_formal_seq_ktile_bind.sv
prep -top rzf_seq_issue
setundef -zero

[files]
rtl/include/
rtl/seq/
syn/formal/rzf_formal_seq_ktile.sv
syn/formal/rzf_formal_seq_ktile_bind.sv
