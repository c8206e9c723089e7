// Queue checks on every rzf_fifo, with rzf_prim_queue_chk.sv
bind rzf_fifo rzf_prim_queue_chk #(
    .WIDTH  (WIDTH),
    .ENTRIES(DEPTH)
) u_rzf_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
