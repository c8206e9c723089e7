[options]
mode prove
depth 1
timeout 300

[engines]
abc pdr

[script]
read_slang --top rzf_formal_ecc256 --map-keyword-version 1364-2005+*.v rzf_secded72_enc.v rzf_secded72_dec.v rzf_ecc256_enc.v rzf_ecc256_dec.v rzf_formal_ecc256.sv
prep -top rzf_formal_ecc256

[files]
rtl/include/rzf_prim.vh
rtl/prim/rzf_secded72_enc.v
rtl/prim/rzf_secded72_dec.v
rtl/prim/rzf_ecc256_enc.v
rtl/prim/rzf_ecc256_dec.v
syn/formal/rzf_formal_ecc256.sv
