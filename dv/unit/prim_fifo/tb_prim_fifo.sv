// FIFO at three depths, driven by the shared queue harness
module tb_prim_fifo;

  localparam int Configs = 3;

  int errors[Configs];
  int checks[Configs];
  int transfers[Configs];
  bit done[Configs];

  prim_queue_harness #(
      .IS_FIFO(1'b1),
      .WIDTH  (16),
      .DEPTH  (2)
  ) u_depth2 (
      .errors(errors[0]),
      .checks(checks[0]),
      .transfers(transfers[0]),
      .done(done[0])
  );

  prim_queue_harness #(
      .IS_FIFO(1'b1),
      .WIDTH  (8),
      .DEPTH  (4)
  ) u_depth4 (
      .errors(errors[1]),
      .checks(checks[1]),
      .transfers(transfers[1]),
      .done(done[1])
  );

  prim_queue_harness #(
      .IS_FIFO(1'b1),
      .WIDTH  (32),
      .DEPTH  (16)
  ) u_depth16 (
      .errors(errors[2]),
      .checks(checks[2]),
      .transfers(transfers[2]),
      .done(done[2])
  );

  initial begin
    int total_errors;
    int total_checks;
    int total_transfers;
    wait (done[0] && done[1] && done[2]);
    total_errors = 0;
    total_checks = 0;
    total_transfers = 0;
    foreach (errors[i]) begin
      total_errors += errors[i];
      total_checks += checks[i];
      total_transfers += transfers[i];
    end
    if (total_errors == 0) begin
      $display("PASS prim_fifo: %0d checks, %0d words through", total_checks, total_transfers);
      $finish;
    end else begin
      $display("FAIL prim_fifo: %0d of %0d checks failed", total_errors, total_checks);
      $fatal(1);
    end
  end

endmodule
