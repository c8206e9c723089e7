// Skid buffer at two widths, driven by the shared queue harness
module tb_prim_skid;

  localparam int Configs = 2;

  int errors[Configs];
  int checks[Configs];
  int transfers[Configs];
  bit done[Configs];

  prim_queue_harness #(
      .IS_FIFO(1'b0),
      .WIDTH  (1)
  ) u_narrow (
      .errors(errors[0]),
      .checks(checks[0]),
      .transfers(transfers[0]),
      .done(done[0])
  );

  prim_queue_harness #(
      .IS_FIFO(1'b0),
      .WIDTH  (32)
  ) u_wide (
      .errors(errors[1]),
      .checks(checks[1]),
      .transfers(transfers[1]),
      .done(done[1])
  );

  initial begin
    int total_errors;
    int total_checks;
    int total_transfers;
    wait (done[0] && done[1]);
    total_errors = 0;
    total_checks = 0;
    total_transfers = 0;
    foreach (errors[i]) begin
      total_errors += errors[i];
      total_checks += checks[i];
      total_transfers += transfers[i];
    end
    if (total_errors == 0) begin
      $display("PASS prim_skid: %0d checks, %0d words through", total_checks, total_transfers);
      $finish;
    end else begin
      $display("FAIL prim_skid: %0d of %0d checks failed", total_errors, total_checks);
      $fatal(1);
    end
  end

endmodule
