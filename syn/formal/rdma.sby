[options]
mode bmc
depth 30
timeout 300

[engines]
abc bmc3

[script]
read_slang --top rzf_rdma -G RZF_HAS_SAFETY=0 -G RZF_HAS_FP8=0 -I rtl/include --map-keyword-version 1364-2005+*.v -y rtl/* rtl/rdma/rzf_rdma.v rzf_formal_rdma.sv rzf_formal_rdma_bind.sv
prep -top rzf_rdma

[files]
rtl rtl
syn/formal/rzf_formal_rdma.sv
syn/formal/rzf_formal_rdma_bind.sv
