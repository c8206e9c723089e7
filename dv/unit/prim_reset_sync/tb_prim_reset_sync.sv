// Reset synchronizer: immediate assert, release after exactly STAGES edges
module reset_sync_harness #(
    parameter int STAGES = 2,
    parameter int TRIALS = 200
) (
    output int errors,
    output int checks,
    output bit done
);

  localparam int ClockPeriod = 10;

  logic clk;
  logic rst_n;
  logic sync_rst_n;

  rzf_reset_sync #(
      .STAGES(STAGES)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .sync_rst_n(sync_rst_n)
  );

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  task automatic expect_equal(string what, int got, int want);
    checks++;
    if (got != want) begin
      errors++;
      if (errors <= 10) $display("ERROR %m %s: got %0d, expected %0d", what, got, want);
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;
    done   = 0;
    rst_n  = 1'b1;
    repeat (STAGES + 2) @(posedge clk);

    for (int trial = 0; trial < TRIALS; trial++) begin
      int edges;

      // Assert at a random point between edges, possibly only briefly
      repeat ($urandom_range(8, 1)) #1;
      rst_n = 1'b0;
      #1;
      expect_equal("asserted at once", int'(sync_rst_n), 0);
      if (trial % 4 == 0) repeat ($urandom_range(3, 1)) #1;
      else repeat ($urandom_range(4)) @(posedge clk);
      repeat ($urandom_range(3, 1)) #1;

      // Releasing on a rising edge would race the flops
      if ($time % 64'(ClockPeriod) == 64'(ClockPeriod / 2)) #1;
      rst_n = 1'b1;

      // Count rising edges until the output releases
      edges = 0;
      while (sync_rst_n == 1'b0 && edges <= STAGES + 2) begin
        @(posedge clk);
        #1;
        edges++;
      end
      expect_equal("release edges", edges, STAGES);
      repeat ($urandom_range(3)) @(posedge clk);
      expect_equal("stays released", int'(sync_rst_n), 1);
    end

    done = 1;
  end

endmodule

module tb_prim_reset_sync;

  int errors[2];
  int checks[2];
  bit done  [2];

  reset_sync_harness #(
      .STAGES(2)
  ) u_two (
      .errors(errors[0]),
      .checks(checks[0]),
      .done  (done[0])
  );

  reset_sync_harness #(
      .STAGES(3)
  ) u_three (
      .errors(errors[1]),
      .checks(checks[1]),
      .done  (done[1])
  );

  initial begin
    wait (done[0] && done[1]);
    if (errors[0] + errors[1] == 0) begin
      $display("PASS prim_reset_sync: %0d checks", checks[0] + checks[1]);
      $finish;
    end else begin
      $display("FAIL prim_reset_sync: %0d of %0d checks failed", errors[0] + errors[1],
               checks[0] + checks[1]);
      $fatal(1);
    end
  end

endmodule
