[options]
mode prove
depth 4
timeout 300

[engines]
smtbmc yices

[script]
read_slang --top rzf_seq -I include -I seq --map-keyword-version 1364-2005+*.v seq/rzf_seq_plan.v seq/rzf_seq_fill.v seq/rzf_seq_issue.v seq/rzf_seq_drain.v seq/rzf_seq.v rzf_formal_seq_window.sv rzf_formal_seq_window_bind.sv
prep -top rzf_seq

[files]
rtl/include/
rtl/seq/
syn/formal/rzf_formal_seq_window.sv
syn/formal/rzf_formal_seq_window_bind.sv
