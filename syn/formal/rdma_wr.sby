[options]
mode prove
depth 6
timeout 300

[engines]
smtbmc yices

[script]
read_slang --top rzf_formal_rdma_wr -I include --map-keyword-version 1364-2005+*.v rzf_rdma_write.v rzf_rdma_fin.v rzf_rdma_fills.v rzf_formal_rdma_wr.sv
prep -top rzf_formal_rdma_wr

[files]
rtl/include/
rtl/rdma/rzf_rdma_write.v
rtl/rdma/rzf_rdma_fin.v
rtl/rdma/rzf_rdma_fills.v
syn/formal/rzf_formal_rdma_wr.sv
