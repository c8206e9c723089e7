bind rzf_rdma_issue rzf_formal_rdma_ids u_formal_ids (
    .clk           (clk),
    .rst_n         (rst_n),
    .eng_clear     (eng_clear),
    .init_valid    (init_valid),
    .init_id       (init_id),
    .init_chain_only(init_chain_only),
    .burst_done    (burst_done),
    .burst_done_id (burst_done_id),
    .id_busy       (id_busy),
    .id_chain_ready(id_chain_ready),
    .id_flight     (id_flight),
    .kv_chain_open (kv_chain_open),
    .kv_br_chain_id(kv_br_chain_id),
    .q_chain_open  (q_chain_open),
    .q_br_chain_id (q_br_chain_id),
    .kv_chain_drop (kv_chain_drop),
    .q_chain_drop  (q_chain_drop)
);
