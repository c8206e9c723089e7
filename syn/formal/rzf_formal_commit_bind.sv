bind rzf_commit rzf_formal_commit #(
    .TAG_W(RZF_TAG_W)
) u_formal (.*);
