bind rzf_seq rzf_formal_seq_window #(
    .PTR_W(SEQ_RING_PTR_W)
) u_formal (.*);
