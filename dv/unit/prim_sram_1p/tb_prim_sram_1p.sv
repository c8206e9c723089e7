// One-port RAM wrapper against a scoreboard, two shapes
module sram_harness #(
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 32,
    parameter int CYCLES = 4000
) (
    output int errors,
    output int checks,
    output bit done
);

  logic clk;
  logic ce;
  logic we;
  logic [$clog2(DEPTH)-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  rzf_sram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic [WIDTH-1:0] ref_mem[DEPTH];
  bit ref_written[DEPTH];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word = (word << 32) | WIDTH'($urandom);
    return word;
  endfunction

  task automatic expect_equal(string what, logic [WIDTH-1:0] got, logic [WIDTH-1:0] want);
    checks++;
    if (got !== want) begin
      errors++;
      if (errors <= 10) $display("ERROR %m %s: got %h, expected %h", what, got, want);
    end
  endtask

  initial begin
    logic [WIDTH-1:0] previous;
    errors = 0;
    checks = 0;
    done = 0;
    ce = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      ce   = ($urandom_range(9) < 8);
      we   = 1'($urandom_range(1));
      addr = $clog2(DEPTH)'($urandom_range(DEPTH - 1));
      if (cycle % 200 < 20) addr = $clog2(DEPTH)'(cycle % 4);
      wdata = random_word();
      previous = rdata;
      @(negedge clk);

      if (ce && we) begin
        ref_mem[addr] = wdata;
        ref_written[addr] = 1'b1;
        expect_equal("hold over a write", rdata, previous);
      end else if (ce) begin
        if (ref_written[addr]) expect_equal($sformatf("read of %0d", addr), rdata, ref_mem[addr]);
      end else begin
        expect_equal("hold over an idle cycle", rdata, previous);
      end
    end

    done = 1;
  end

endmodule

module tb_prim_sram_1p;

  int errors[2];
  int checks[2];
  bit done  [2];

  sram_harness #(
      .DEPTH(256),
      .WIDTH(32)
  ) u_macro_shape (
      .errors(errors[0]),
      .checks(checks[0]),
      .done  (done[0])
  );

  sram_harness #(
      .DEPTH(16),
      .WIDTH(24)
  ) u_flop_shape (
      .errors(errors[1]),
      .checks(checks[1]),
      .done  (done[1])
  );

  initial begin
    wait (done[0] && done[1]);
    if (errors[0] + errors[1] == 0) begin
      $display("PASS prim_sram_1p: %0d checks", checks[0] + checks[1]);
      $finish;
    end else begin
      $display("FAIL prim_sram_1p: %0d of %0d checks failed", errors[0] + errors[1],
               checks[0] + checks[1]);
      $fatal(1);
    end
  end

endmodule
