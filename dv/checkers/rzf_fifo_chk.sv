// Queue checks on every flop FIFO, with rzf_prim_queue_chk.sv. They sit on the
// clearable core, which rzf_fifo wraps, so each queue is checked once, and a
// clear restarts the checker as a reset would.
bind rzf_fifo_clear rzf_prim_queue_chk #(
    .WIDTH  (WIDTH),
    .ENTRIES(DEPTH)
) u_rzf_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n && !clear),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
