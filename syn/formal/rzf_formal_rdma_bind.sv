bind rzf_rdma rzf_formal_rdma #(
    .FILLS   (FILLS),
    .FILL_W  (FILL_W),
    .ID_W    (RZF_AXI_ID_W),
    .LEN_W   (RZF_AXI_LEN_W),
    .Q_BUFS  (RZF_Q_BUFS),
    .KV_SLOTS(RZF_KV_SLOTS),
    .EPOCH_W (EPOCH_W)
) u_formal (.*);
