// FIFO or skid buffer under random valid/ready on both sides, with resets
// mid-traffic
module prim_queue_harness #(
    parameter bit IS_FIFO = 1'b1,
    parameter int WIDTH   = 16,
    parameter int DEPTH   = 4,
    parameter int CYCLES  = 20000
) (
    output int errors,
    output int checks,
    output int transfers,
    output bit done
);

  localparam int Entries = IS_FIFO ? DEPTH : 2;
  localparam int PhaseCycles = 400;
  localparam int FullRateCycles = 300;
  localparam int Rates[5] = '{100, 90, 60, 30, 10};

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  logic [$clog2(DEPTH):0] count;

  if (IS_FIFO) begin : g_fifo
    rzf_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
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
  end else begin : g_skid
    rzf_skid #(
        .WIDTH(WIDTH)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data)
    );
    assign count = '0;
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic [WIDTH-1:0] expected[$];
  int in_percent = 50;
  int out_percent = 50;
  bit in_accepted = 1'b0;

  task automatic expect_equal(string what, longint got, longint want);
    checks++;
    if (got != want) begin
      errors++;
      if (errors <= 10) $display("ERROR %m %s: got %0h, expected %0h", what, got, want);
    end
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    in_valid = 1'b0;
    expected.delete();
    in_accepted = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      expect_equal("out_valid in reset", longint'(out_valid), 0);
      expect_equal("in_ready in reset", longint'(in_ready), 0);
      if (IS_FIFO) expect_equal("count in reset", longint'(count), 0);
    end
    rst_n = 1'b1;
  endtask

  // One cycle: new inputs after the falling edge, then account for the
  // transfers the next rising edge will take
  task automatic step(bit full_rate);
    @(negedge clk);
    if (!in_valid || in_accepted) begin
      in_valid = ($urandom_range(99) < in_percent);
      in_data  = WIDTH'($urandom);
    end
    out_ready = ($urandom_range(99) < out_percent);
    #1;

    if (IS_FIFO) expect_equal("count", longint'(count), longint'(expected.size()));
    expect_equal("in_ready", longint'(in_ready), longint'(expected.size() < Entries));
    expect_equal("out_valid", longint'(out_valid), longint'(expected.size() != 0));
    if (full_rate) expect_equal("full rate", longint'(in_ready && out_valid), 1);

    if (out_valid && out_ready) begin
      expect_equal("out_data", longint'(out_data), longint'(expected.pop_front()));
      transfers++;
    end
    in_accepted = in_valid && in_ready;
    if (in_accepted) expected.push_back(in_data);
  endtask

  initial begin
    errors = 0;
    checks = 0;
    transfers = 0;
    done = 0;
    out_ready = 1'b0;
    in_data = '0;
    apply_reset(3);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % PhaseCycles == 0) begin
        in_percent  = Rates[$urandom_range(4)];
        out_percent = Rates[$urandom_range(4)];
      end
      if (cycle == CYCLES / 3 || cycle == 2 * CYCLES / 3) apply_reset($urandom_range(3, 1));
      step(1'b0);
    end

    // Both sides at full rate: after two cycles to settle, one word moves
    // in and one out every cycle
    in_percent  = 100;
    out_percent = 100;
    for (int cycle = 0; cycle < FullRateCycles; cycle++) step(cycle >= 2);

    done = 1;
  end

endmodule
