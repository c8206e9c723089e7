[options]
mode prove
depth 10
timeout 300

[engines]
smtbmc yices

[script]
read_slang --top rzf_commit -I include -I commit --map-keyword-version 1364-2005+*.v rzf_secded72_enc.v rzf_secded72_dec.v commit/rzf_commit_rec.v commit/rzf_commit.v rzf_formal_commit.sv rzf_formal_commit_bind.sv
prep -top rzf_commit

[files]
rtl/include/
rtl/commit/
rtl/prim/rzf_secded72_enc.v
rtl/prim/rzf_secded72_dec.v
syn/formal/rzf_formal_commit.sv
syn/formal/rzf_formal_commit_bind.sv
