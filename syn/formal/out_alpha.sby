[options]
mode prove

timeout 300

[engines]
abc pdr

[script]
read_slang --top rzf_formal_out_alpha_top --blackboxed-module rzf_out_checksum_pe -I rtl/include --map-keyword-version 1364-2005+*.v -y rtl/out -y rtl/prim -y rtl/fp -y rtl/score rzf_formal_out_alpha_top.sv rzf_formal_out_alpha.sv rzf_formal_out_alpha_bind.sv
hierarchy -top rzf_formal_out_alpha_top
cutpoint -blackbox
prep -top rzf_formal_out_alpha_top

[files]
rtl rtl
syn/formal/rzf_formal_out_alpha_top.sv
syn/formal/rzf_formal_out_alpha.sv
syn/formal/rzf_formal_out_alpha_bind.sv
