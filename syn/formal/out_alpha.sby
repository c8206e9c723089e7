[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang --top rzf_out_array --blackboxed-module rzf_out_pe --blackboxed-module rzf_out_base --blackboxed-module rzf_out_vregs --blackboxed-module rzf_out_checksum_pe --blackboxed-module rzf_out_check --blackboxed-module rzf_out_parity -I rtl/include --map-keyword-version 1364-2005+*.v -y rtl/out -y rtl/prim -y rtl/fp -y rtl/score rtl/out/rzf_out_array.v rzf_formal_out_alpha.sv rzf_formal_out_alpha_bind.sv
hierarchy -top rzf_out_array
cutpoint -blackbox
prep -top rzf_out_array

[files]
rtl rtl
syn/formal/rzf_formal_out_alpha.sv
syn/formal/rzf_formal_out_alpha_bind.sv
