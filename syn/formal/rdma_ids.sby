[options]
mode prove
depth 4
timeout 300

[engines]
smtbmc yices

[script]
read_slang --top rzf_rdma_issue --blackboxed-module rzf_fifo --blackboxed-module rzf_rdma_stream -I rtl/include --map-keyword-version 1364-2005+*.v -y rtl/rdma -y rtl/prim -y rtl/lockstep rtl/rdma/rzf_rdma_issue.v rzf_formal_rdma_ids.sv rzf_formal_rdma_ids_bind.sv
hierarchy -top rzf_rdma_issue
cutpoint -blackbox
prep -top rzf_rdma_issue

[files]
rtl rtl
syn/formal/rzf_formal_rdma_ids.sv
syn/formal/rzf_formal_rdma_ids_bind.sv
