bind rzf_formal_out_alpha_top rzf_formal_out_alpha #(
    .ROWS (ROWS),
    .ROW_W(RZF_ROW_W),
    .BUF_W(BUF_W)
) u_formal (.*);
