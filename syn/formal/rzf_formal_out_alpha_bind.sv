`ifndef RZF_FORMAL_VALUE
`define RZF_FORMAL_VALUE 0
`endif

bind rzf_out_array rzf_formal_out_alpha #(
    .ROWS   (ROWS),
    .ROW_W  (RZF_ROW_W),
    .BUF_W  (BUF_W),
    .ALPHA_W(RZF_FP32_W),
    .VALUE  (`RZF_FORMAL_VALUE)
) u_formal (
    .oa_pb_alpha(u_pbuf.oa_pb_alpha),
    .oa_pb_state(u_ctrl.oa_pb_state),
    .oa_fill_ptr(u_ctrl.oa_fill_ptr),
    .oa_run_ptr (u_ctrl.oa_run_ptr),
    .oa_pe_valid(u_ctrl.oa_pe_valid),
    .oa_pe_last (u_ctrl.oa_pe_last),
    .oa_pe_pbuf (u_ctrl.oa_pe_pbuf),
    .*
);
