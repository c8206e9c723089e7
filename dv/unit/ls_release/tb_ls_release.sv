// Release queue against a model of the Release queues rules, with random
// handshakes, verdicts and clears, and with +flips planted flips of its flops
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

  // Planted flips
  bit plant_flips;
  bit flip_latent;
  bit flip_due_now;
  bit held_last;
  logic [WIDTH-1:0] offered_data;
  int flips_control = 0;
  int flips_head = 0;
  int flips_held = 0;
  int flips_copy = 0;
  int flips_other = 0;
  int errors_seen = 0;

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

      // An offer stays up and unchanged until it is taken or cleared
      if (held_last && !rel_clear) begin
        expect_equal("offer withdrawn", out_valid, 1);
        expect_equal("offered command changed", out_data, offered_data);
      end
      offered_data = out_data;

      // In the cycle of a failed check the queue may hold back a new offer
      // and its count, but never one it already made
      if (rel_error) begin
        errors_seen++;
        expect_equal("rel_error after a planted flip", flip_latent || flip_due_now, 1);
        if (out_valid) expect_equal("out_valid with a command that passed", expect_valid, 1);
        if (held_last && !rel_clear) expect_equal("held offer kept", out_valid, 1);
      end else begin
        if (!rel_clear || check_clear_offer)
          expect_equal(rel_clear ? "out_valid in a clear cycle" : "out_valid", out_valid,
                       expect_valid && !rel_clear);
        expect_equal("in_ready", in_ready, model_data.size() < DEPTH);
        expect_equal("rel_empty", rel_empty, model_data.size() == 0);
      end
      expect_equal("rel_error after a flip of a control flop or the head on offer", rel_error,
                   rel_error || flip_due_now);
      if (out_valid) expect_equal("out_data", out_data, expect_valid ? model_data[0] : ~out_data);
      if (model_data.size() == DEPTH) full_cycles++;

      pop = out_valid && out_ready && expect_valid;
      if (rel_clear) begin
        clears++;
        model_data.delete();
        model_made.delete();
        model_passed.delete();
        flip_latent = 1'b0;
      end else if (rel_error) begin
        // Only the command held on offer stays
        if (pop || !out_valid) begin
          if (pop) taken++;
          model_data.delete();
          model_made.delete();
          model_passed.delete();
        end else begin
          while (model_data.size() > 1) begin
            void'(model_data.pop_back());
            void'(model_made.pop_back());
            void'(model_passed.pop_back());
          end
          model_passed[0] = expect_valid;
        end
        flip_latent = 1'b0;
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
      held_last = out_valid && !out_ready && !rel_clear;
      flip_due_now = 1'b0;
      cycle++;
    end
  end

  // One flop flipped every 40 to 200 cycles, written between the edges.
  // Flips of a count or verdict flop, of a held flag and of the head while it
  // is on offer must be reported in the same cycle. A flip of a later entry
  // shows when that entry reaches the head, if no drop comes first.
  int flip_wait = 100;
  always @(posedge clk) begin
    if (rst_n && plant_flips && cycle > 10) begin
      #2;
      if (flip_wait > 0) begin
        flip_wait--;
      end else begin
        int target;
        int bit_index;
        flip_wait = $urandom_range(200, 40);
        target = $urandom_range(9);
        // Aim most head flips at a head that is on offer
        if (target <= 2 && held_last) target = 9;
        case (target)
          0: begin
            u_dut.rel_count = u_dut.rel_count ^ (3'd1 << $urandom_range(2));
            flips_control++;
            flip_due_now = 1'b1;
          end
          1: begin
            u_dut.rel_passed = u_dut.rel_passed ^ (3'd1 << $urandom_range(2));
            flips_control++;
            flip_due_now = 1'b1;
          end
          2: begin
            if ($urandom_range(1) != 0)
              u_dut.rel_due = u_dut.rel_due ^ (LATENCY'(1) << $urandom_range(LATENCY - 1));
            else u_dut.rel_ctl_parity = ~u_dut.rel_ctl_parity;
            flips_control++;
            flip_due_now = 1'b1;
          end
          3: begin
            u_dut.rel_held = u_dut.rel_held ^ (2'd1 << $urandom_range(1));
            flips_control++;
            flip_due_now = 1'b1;
          end
          4, 5: begin
            bit_index = $urandom_range(WIDTH);
            if (bit_index == WIDTH) u_dut.rel_hold_parity = ~u_dut.rel_hold_parity;
            else u_dut.rel_hold_data = u_dut.rel_hold_data ^ (WIDTH'(1) << bit_index);
            flips_copy++;
          end
          6, 7, 8: begin
            int entry_index;
            entry_index = $urandom_range(DEPTH - 1, 1);
            bit_index   = $urandom_range(WIDTH);
            if (bit_index == WIDTH)
              u_dut.rel_parity = u_dut.rel_parity ^ (DEPTH'(1) << entry_index);
            else
              u_dut.rel_entry[entry_index] = u_dut.rel_entry[entry_index] ^ (WIDTH'(1) << bit_index);
            flips_other++;
            flip_latent = 1'b1;
          end
          default: begin
            bit_index = $urandom_range(WIDTH);
            if (bit_index == WIDTH) u_dut.rel_parity = u_dut.rel_parity ^ DEPTH'(1);
            else u_dut.rel_entry[0] = u_dut.rel_entry[0] ^ (WIDTH'(1) << bit_index);
            if (held_last) begin
              flips_held++;
              flip_due_now = 1'b1;
            end else begin
              flips_head++;
              flip_latent = 1'b1;
            end
          end
        endcase
      end
    end
  end

  initial begin
    check_clear_offer = $test$plusargs("clear_offer");
    plant_flips = $test$plusargs("flips");
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    wait (cycle == CYCLES);
    expect_equal("some commands taken", taken > 1000, 1);
    expect_equal("some verdicts failed", rejected > 20, 1);
    expect_equal("a failed verdict beside a command taken", rejected_with_pop > 0, 1);
    expect_equal("some clears", clears > 20, 1);
    expect_equal("the queue full at times", full_cycles > 100, 1);
    if (plant_flips) begin
      expect_equal("control flips", flips_control > 30, 1);
      expect_equal("head flips on offer", flips_held > 20, 1);
      expect_equal("flips of the held copy", flips_copy > 30, 1);
      $display(
          "flips: %0d control, %0d held head, %0d other head, %0d held copy, %0d later entries; %0d cycles with rel_error",
          flips_control, flips_held, flips_head, flips_copy, flips_other, errors_seen);
    end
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
