// Release queue against a model of the Release queues rules, with random
// handshakes, verdicts and clears
module tb_ls_release;

  localparam int WIDTH = 8;
  localparam int LATENCY = 4;
  localparam int DEPTH = LATENCY + 1;
  localparam int CYCLES = 40_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic rel_clear = 1'b0;
  logic rel_pass = 1'b1;
  logic in_valid = 1'b0;
  logic in_ready;
  logic [WIDTH-1:0] in_data = '0;
  logic out_valid;
  logic out_ready = 1'b0;
  logic [WIDTH-1:0] out_data;
  logic rel_empty;
  logic rel_error;

  always #5 clk = ~clk;

  rzf_ls_release #(
      .WIDTH  (WIDTH),
      .LATENCY(LATENCY)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .rel_clear(rel_clear),
      .rel_pass (rel_pass),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .rel_empty(rel_empty),
      .rel_error(rel_error)
  );

  // Model: commands in push order with the cycle each entered and whether
  // it has passed its comparison
  logic [WIDTH-1:0] model_data[$];
  longint model_made[$];
  bit model_passed[$];

  longint cycle = 0;
  int errors = 0;
  int checks = 0;
  int taken = 0;
  int accepted = 0;
  int rejected = 0;
  int rejected_with_pop = 0;
  int clears = 0;
  int full_cycles = 0;
  bit check_clear_offer;

  task automatic expect_equal(string what, longint got, longint expected);
    checks++;
    if (got != expected) begin
      errors++;
      if (errors <= 10)
        $display("ERROR cycle %0d: %s: got %0d, expected %0d", cycle, what, got, expected);
    end
  endtask

  // Random inputs, changed after each rising edge. The consumer and the
  // producer stall in stretches so that the queue also fills.
  int consumer_stall = 0;
  always @(negedge clk) begin
    if (rst_n) begin
      if (consumer_stall > 0) consumer_stall--;
      else if ($urandom_range(99) < 3) consumer_stall = $urandom_range(12, 2);
      out_ready <= consumer_stall == 0 && $urandom_range(99) < 70;
      in_valid  <= $urandom_range(99) < 60;
      in_data   <= WIDTH'($urandom);
      rel_pass  <= $urandom_range(99) >= 4;
      rel_clear <= $urandom_range(999) < 6;
    end
  end

  // Check the outputs before each rising edge, then step the model
  always @(posedge clk) begin
    if (rst_n) begin
      int due;
      int passed;
      bit accept;
      bit reject;
      bit expect_valid;
      bit pop;

      due = -1;
      passed = 0;
      foreach (model_made[k]) begin
        if (model_passed[k]) passed++;
        else if (due < 0 && model_made[k] + LATENCY == cycle) due = k;
      end
      accept = due >= 0 && rel_pass;
      reject = due >= 0 && !rel_pass;
      expect_valid = passed > 0 || accept;

      if (!rel_clear || check_clear_offer)
        expect_equal(rel_clear ? "out_valid in a clear cycle" : "out_valid", out_valid,
                     expect_valid && !rel_clear);
      if (out_valid && expect_valid) expect_equal("out_data", out_data, model_data[0]);
      expect_equal("in_ready", in_ready, model_data.size() < DEPTH);
      expect_equal("rel_empty", rel_empty, model_data.size() == 0);
      expect_equal("rel_error", rel_error, 0);
      if (model_data.size() == DEPTH) full_cycles++;

      pop = out_valid && out_ready && expect_valid;
      if (rel_clear) begin
        clears++;
        model_data.delete();
        model_made.delete();
        model_passed.delete();
      end else begin
        if (reject) begin
          rejected++;
          if (pop) rejected_with_pop++;
          while (model_data.size() > due) begin
            void'(model_data.pop_back());
            void'(model_made.pop_back());
            void'(model_passed.pop_back());
          end
        end else if (accept) begin
          accepted++;
          model_passed[due] = 1'b1;
        end
        if (pop) begin
          taken++;
          void'(model_data.pop_front());
          void'(model_made.pop_front());
          void'(model_passed.pop_front());
        end
        if (in_valid && in_ready && !reject) begin
          model_data.push_back(in_data);
          model_made.push_back(cycle);
          model_passed.push_back(1'b0);
        end
      end
      cycle++;
    end
  end

  initial begin
    check_clear_offer = $test$plusargs("clear_offer");
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    wait (cycle == CYCLES);
    expect_equal("some commands taken", taken > 1000, 1);
    expect_equal("some verdicts failed", rejected > 20, 1);
    expect_equal("a failed verdict beside a command taken", rejected_with_pop > 0, 1);
    expect_equal("some clears", clears > 20, 1);
    expect_equal("the queue full at times", full_cycles > 100, 1);
    $display(
        "%0d cycles: %0d taken, %0d passed, %0d failed (%0d beside a command taken), %0d clears, %0d cycles full",
        cycle, taken, accepted, rejected, rejected_with_pop, clears, full_cycles);
    if (errors == 0) begin
      $display("PASS ls_release: %0d checks", checks);
      $finish;
    end else begin
      $display("FAIL ls_release: %0d of %0d checks failed", errors, checks);
      $fatal(1);
    end
  end

  initial begin
    #(20 * CYCLES + 1000);
    $display("FAIL ls_release: no end within %0d cycles", CYCLES);
    $fatal(1);
  end

endmodule
