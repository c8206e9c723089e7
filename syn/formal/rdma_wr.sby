[options]
mode prove
depth 6
timeout 300

[engines]
smtbmc yices

[script]
read_slang --top rzf_rdma --blackboxed-module rzf_fifo --blackboxed-module rzf_rdma_issue --blackboxed-module rzf_rdma_rdata --blackboxed-module rzf_rdma_sum -I rtl/include --map-keyword-version 1364-2005+*.v -y rtl/rdma -y rtl/prim -y rtl/fp8 -y rtl/lockstep -y rtl/fp rtl/rdma/rzf_rdma.v rzf_formal_rdma_wr.sv rzf_formal_rdma_wr_bind.sv
hierarchy -top rzf_rdma
cutpoint -blackbox
prep -top rzf_rdma

[files]
rtl rtl
syn/formal/rzf_formal_rdma_wr.sv
syn/formal/rzf_formal_rdma_wr_bind.sv
