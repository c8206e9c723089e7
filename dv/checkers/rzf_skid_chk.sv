// Queue checks on every skid buffer, with rzf_prim_queue_chk.sv, bound on the
// clearable core that rzf_skid wraps
bind rzf_skid_clear rzf_prim_queue_chk #(
    .WIDTH     (WIDTH),
    .ENTRIES   (2),
    .HAS_COUNT (1'b0),
    .COUNT_BITS(1)
) u_rzf_skid_chk (
    .clk      (clk),
    .rst_n    (rst_n && !clear),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (1'b0)
);
