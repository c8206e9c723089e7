// Lockstep delay lines and comparators against a cycle model of their
// specified timing: delay alignment and reset, a walking one over every
// comparator input bit, the self-test walk, comparator injection, enable
// masking and random traffic. With +planted only the self-test runs, on a
// copy of the comparator with a deliberate test bug, and every comparator
// must report the failure.
module tb_lockstep;
  `include "rzf_params.vh"

  localparam int NARROW_W = 587;
  localparam int WIDE_W = 4096;
  localparam int DELAY_W = 37;
  localparam int RANDOM_CYCLES = 20000;

  logic clk;
  logic rst_n;
  initial begin
    clk = 0;
    forever #5 clk = ~clk;
  end

  int errors;
  int checks;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("ERROR %0t %s", $time, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Delay lines: the pair's depth, one and three

  logic [DELAY_W-1:0] delay_in;
  logic [DELAY_W-1:0] delay_out_pair;
  logic [DELAY_W-1:0] delay_out_one;
  logic [DELAY_W-1:0] delay_out_three;

  rzf_ls_delay #(
      .WIDTH(DELAY_W),
      .DEPTH(RZF_LS_DELAY)
  ) u_delay_pair (
      .clk      (clk),
      .rst_n    (rst_n),
      .delay_in (delay_in),
      .delay_out(delay_out_pair)
  );

  rzf_ls_delay #(
      .WIDTH(DELAY_W),
      .DEPTH(1)
  ) u_delay_one (
      .clk      (clk),
      .rst_n    (rst_n),
      .delay_in (delay_in),
      .delay_out(delay_out_one)
  );

  rzf_ls_delay #(
      .WIDTH(DELAY_W),
      .DEPTH(3)
  ) u_delay_three (
      .clk      (clk),
      .rst_n    (rst_n),
      .delay_in (delay_in),
      .delay_out(delay_out_three)
  );

  // ---------------------------------------------------------------------------
  // Comparators: the softmax pair's width, and the largest width

  logic cmp_enable_forced;
  logic cmp_enable_chain;
  logic use_chain;
  logic cmp_enable;
  logic [NARROW_W-1:0] narrow_main;
  logic [NARROW_W-1:0] narrow_shadow;
  logic [WIDE_W-1:0] wide_main;
  logic [WIDE_W-1:0] wide_shadow;
  logic ls_selftest;
  logic ls_inject_cmp;
  logic narrow_mismatch;
  logic wide_mismatch;

  // The enable as a pair makes it
  rzf_ls_delay #(
      .WIDTH(1),
      .DEPTH(RZF_LS_DELAY)
  ) u_enable_chain (
      .clk      (clk),
      .rst_n    (rst_n),
      .delay_in (1'b1),
      .delay_out(cmp_enable_chain)
  );

  assign cmp_enable = use_chain ? cmp_enable_chain : cmp_enable_forced;

  rzf_ls_cmp #(
      .WIDTH(NARROW_W)
  ) u_cmp_narrow (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmp_enable   (cmp_enable),
      .cmp_main     (narrow_main),
      .cmp_shadow   (narrow_shadow),
      .ls_selftest  (ls_selftest),
      .ls_inject_cmp(ls_inject_cmp),
      .ls_mismatch  (narrow_mismatch)
  );

  rzf_ls_cmp #(
      .WIDTH(WIDE_W)
  ) u_cmp_wide (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmp_enable   (cmp_enable),
      .cmp_main     (wide_main),
      .cmp_shadow   (wide_shadow),
      .ls_selftest  (ls_selftest),
      .ls_inject_cmp(ls_inject_cmp),
      .ls_mismatch  (wide_mismatch)
  );

  // One comparator of every width in the design: sequencer, read DMA, write
  // DMA, softmax and normalizer pairs, and the job queue's controller
  localparam int KINDS = 6;
  localparam int KIND_W[KINDS] = '{451, 128, 564, 604, 601, 469};
  logic kind_selftest;
  logic [KINDS-1:0] kind_mismatch;

  for (genvar kind = 0; kind < KINDS; kind++) begin : g_kind
    logic [KIND_W[kind]-1:0] kind_value = '0;
    rzf_ls_cmp #(
        .WIDTH(KIND_W[kind])
    ) u_cmp (
        .clk          (clk),
        .rst_n        (rst_n),
        .cmp_enable   (1'b1),
        .cmp_main     (kind_value),
        .cmp_shadow   (kind_value),
        .ls_selftest  (kind_selftest),
        .ls_inject_cmp(1'b0),
        .ls_mismatch  (kind_mismatch[kind])
    );
  end

  // Self-test walk of the specification, as a flip mask over WIDTH bits:
  // cycle k after the pulse carries step k - 1
  function automatic logic [WIDE_W-1:0] walk_mask(int width, int count);
    logic [WIDE_W-1:0] mask;
    int step;
    mask = '0;
    if (count < 1 || count > RZF_LS_ST_STEPS) return mask;
    step = count - 1;
    if (step < 64) begin
      for (int bit_index = step; bit_index < width; bit_index += 64) mask[bit_index] = 1'b1;
    end else if (64 * (step - 64) < width) begin
      mask[64*(step-64)] = 1'b1;
    end
    return mask;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle model, checked after every rising edge

  int walk_count;
  bit narrow_fail;
  bit wide_fail;

  // A walk fails when a group that its step flips shows no difference
  function automatic bit groups_short(int width, logic [WIDE_W-1:0] flip, logic [WIDE_W-1:0] diff,
                                      bit enable);
    // Bits beyond the width are zero in both vectors
    for (int group = 0; group * 64 < width; group++) begin
      if (|flip[64*group+:64] && !(|diff[64*group+:64] && enable)) return 1;
    end
    return 0;
  endfunction

  function automatic bit in_report(int count);
    return count >= RZF_LS_ST_REPORT && count < RZF_LS_ST_REPORT + RZF_LS_ST_REPORT_LEN;
  endfunction

  logic [DELAY_W-1:0] in_history[4];
  int edges_since_reset;
  logic narrow_differ_q[RZF_LS_CMP_LAT];
  logic wide_differ_q[RZF_LS_CMP_LAT];
  int narrow_rises;
  int wide_rises;
  logic narrow_mismatch_q;
  logic wide_mismatch_q;

  function automatic logic [DELAY_W-1:0] delayed(int depth);
    if (edges_since_reset < depth) return '0;
    return in_history[depth-1];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges_since_reset = 0;
      walk_count = 0;
      narrow_fail = 0;
      wide_fail = 0;
      for (int i = 0; i < RZF_LS_CMP_LAT; i++) begin
        narrow_differ_q[i] = 0;
        wide_differ_q[i]   = 0;
      end
    end else begin
      logic [NARROW_W-1:0] narrow_flip;
      logic [  WIDE_W-1:0] wide_flip;
      logic [NARROW_W-1:0] narrow_diff;
      logic [  WIDE_W-1:0] narrow_walk;
      logic [  WIDE_W-1:0] wide_walk;
      narrow_flip = NARROW_W'(ls_inject_cmp);
      wide_flip   = WIDE_W'(ls_inject_cmp);
      for (int i = 3; i > 0; i--) in_history[i] = in_history[i-1];
      in_history[0] = delay_in;
      edges_since_reset++;
      for (int i = RZF_LS_CMP_LAT - 1; i > 0; i--) begin
        narrow_differ_q[i] = narrow_differ_q[i-1];
        wide_differ_q[i]   = wide_differ_q[i-1];
      end
      if (walk_count >= 1 && walk_count <= RZF_LS_ST_STEPS) begin
        narrow_walk = walk_mask(NARROW_W, walk_count);
        wide_walk = walk_mask(WIDE_W, walk_count);
        narrow_flip ^= narrow_walk[NARROW_W-1:0];
        wide_flip ^= wide_walk;
      end
      narrow_differ_q[0] = cmp_enable && (narrow_main ^ narrow_flip) != narrow_shadow;
      wide_differ_q[0] = cmp_enable && (wide_main ^ wide_flip) != wide_shadow;
      if (walk_count >= 1 && walk_count <= RZF_LS_ST_STEPS) begin
        narrow_diff = narrow_main ^ narrow_flip ^ narrow_shadow;
        if (groups_short(NARROW_W, narrow_walk, WIDE_W'(narrow_diff), cmp_enable)) narrow_fail = 1;
        if (groups_short(WIDE_W, wide_walk, wide_main ^ wide_flip ^ wide_shadow, cmp_enable))
          wide_fail = 1;
      end
      if (walk_count == 0 && ls_selftest) begin
        walk_count  = 1;
        narrow_fail = 0;
        wide_fail   = 0;
      end
      else if (walk_count == RZF_LS_ST_CYCLES - 1) walk_count = 0;
      else if (walk_count != 0) walk_count++;
    end
  end

  // The model of the edge is in place one step after it
  always @(posedge clk) begin
    #1;
    if (rst_n && !planted) begin
      check(delay_out_pair == delayed(RZF_LS_DELAY), $sformatf(
            "delay %0d: %h, expected %h", RZF_LS_DELAY, delay_out_pair, delayed(RZF_LS_DELAY)));
      check(delay_out_one == delayed(1), "delay 1");
      check(delay_out_three == delayed(3), "delay 3");
      check(narrow_mismatch == (narrow_differ_q[RZF_LS_CMP_LAT-1] ||
                                (narrow_fail && in_report(walk_count))), $sformatf(
            "narrow ls_mismatch %b, expected %b (walk %0d)", narrow_mismatch,
            narrow_differ_q[RZF_LS_CMP_LAT-1], walk_count));
      check(wide_mismatch == (wide_differ_q[RZF_LS_CMP_LAT-1] ||
                              (wide_fail && in_report(walk_count))), $sformatf(
            "wide ls_mismatch %b, expected %b (walk %0d)", wide_mismatch,
            wide_differ_q[RZF_LS_CMP_LAT-1], walk_count));
    end
    narrow_rises += int'(narrow_mismatch && !narrow_mismatch_q);
    wide_rises += int'(wide_mismatch && !wide_mismatch_q);
    narrow_mismatch_q = narrow_mismatch;
    wide_mismatch_q   = wide_mismatch;
  end

  // ---------------------------------------------------------------------------
  // Stimulus, set up between edges

  task automatic random_vectors(output logic [WIDE_W-1:0] value);
    for (int i = 0; i < WIDE_W / 32; i++) value[32*i+:32] = $urandom;
  endtask

  task automatic agree();
    logic [WIDE_W-1:0] value;
    random_vectors(value);
    wide_main = value;
    wide_shadow = value;
    narrow_main = value[NARROW_W-1:0];
    narrow_shadow = value[NARROW_W-1:0];
    ls_selftest = 0;
    ls_inject_cmp = 0;
    delay_in = DELAY_W'({$urandom, $urandom});
  endtask

  // One edge with the given stimulus, then the edge that shows the result
  task automatic step();
    @(negedge clk);
  endtask

  // Exactly one cycle of ls_mismatch, at the comparator latency
  task automatic expect_pulse(bit narrow, bit wide, string what);
    // The stimulus is in place for the next edge
    @(posedge clk);
    #2;
    check(!narrow_mismatch && !wide_mismatch, {what, ": early"});
    @(negedge clk);
    agree();
    @(posedge clk);
    #2;
    check(
        narrow_mismatch == narrow && wide_mismatch == wide, $sformatf(
        "%s: ls_mismatch %b/%b, expected %b/%b (walk %0d)", what, narrow_mismatch, wide_mismatch,
        narrow, wide, walk_count));
    @(posedge clk);
    #2;
    check(!narrow_mismatch && !wide_mismatch, {what, ": longer than one cycle"});
    @(negedge clk);
  endtask

  task automatic walking_one();
    for (int bit_index = 0; bit_index < WIDE_W; bit_index++) begin
      agree();
      wide_main[bit_index] = ~wide_main[bit_index];
      if (bit_index < NARROW_W) narrow_shadow[bit_index] = ~narrow_shadow[bit_index];
      expect_pulse(bit_index < NARROW_W, 1, $sformatf("walking one at bit %0d", bit_index));
    end
  endtask

  task automatic reset_phase(int hold);
    @(negedge clk);
    #2;
    rst_n = 0;
    #1;
    check(delay_out_pair == 0 && delay_out_one == 0 && delay_out_three == 0,
          "delay lines not cleared by reset");
    check(!narrow_mismatch && !wide_mismatch, "ls_mismatch not cleared by reset");
    // Both sides disagree from reset until the enable rises
    use_chain = 1;
    repeat (hold) begin
      random_vectors(wide_main);
      random_vectors(wide_shadow);
      narrow_main = wide_main[NARROW_W-1:0];
      narrow_shadow = wide_shadow[NARROW_W-1:0];
      delay_in = DELAY_W'({$urandom, $urandom});
      @(negedge clk);
    end
    rst_n = 1;
    for (int cycle = 0; cycle < 2 * RZF_LS_DELAY + RZF_LS_CMP_LAT; cycle++) begin
      if (cycle < RZF_LS_DELAY - 1) begin
        random_vectors(wide_main);
        random_vectors(wide_shadow);
        narrow_main = wide_main[NARROW_W-1:0];
        narrow_shadow = wide_shadow[NARROW_W-1:0];
        delay_in = DELAY_W'({$urandom, $urandom});
      end else begin
        agree();
      end
      @(posedge clk);
      #2;
      check(!narrow_mismatch && !wide_mismatch, $sformatf(
            "ls_mismatch %0d cycles after reset release", cycle + 1));
      @(negedge clk);
    end
    use_chain = 0;
  endtask

  // One self-test walk of the narrow, wide and pair-width comparators.
  // ls_mismatch must follow every step of the first level and the groups of
  // the second, then show a failure only in the report window when one is
  // expected.
  bit planted;

  task automatic run_walk(bit expect_fail, string what);
    int high_narrow, high_wide;
    int report_narrow, report_wide;
    int high_kind[KINDS];
    int report_kind[KINDS];
    // The pulse is in cycle 0, and the loop samples cycle 1 onwards
    ls_selftest = 1;
    kind_selftest = 1;
    @(posedge clk);
    #2;
    ls_selftest = 0;
    kind_selftest = 0;
    high_narrow = 0;
    high_wide = 0;
    report_narrow = 0;
    report_wide = 0;
    for (int kind = 0; kind < KINDS; kind++) begin
      high_kind[kind] = 0;
      report_kind[kind] = 0;
    end
    for (int count = 1; count < RZF_LS_ST_CYCLES + 2; count++) begin
      if (count >= 3 && count < 3 + 64) begin
        high_narrow += int'(narrow_mismatch);
        high_wide += int'(wide_mismatch);
        for (int kind = 0; kind < KINDS; kind++) high_kind[kind] += int'(kind_mismatch[kind]);
      end
      if (count >= RZF_LS_ST_REPORT && count < RZF_LS_ST_REPORT + RZF_LS_ST_REPORT_LEN) begin
        report_narrow += int'(narrow_mismatch);
        report_wide += int'(wide_mismatch);
        for (int kind = 0; kind < KINDS; kind++) report_kind[kind] += int'(kind_mismatch[kind]);
      end
      @(posedge clk);
      #2;
    end
    @(negedge clk);
    if (expect_fail) begin
      check(report_narrow == RZF_LS_ST_REPORT_LEN && report_wide == RZF_LS_ST_REPORT_LEN,
            $sformatf("%s: report %0d/%0d cycles, expected a failure", what, report_narrow,
                      report_wide));
    end else begin
      check(report_narrow == 0 && report_wide == 0 && high_narrow == 64 && high_wide == 64,
            $sformatf("%s: %0d/%0d cycles high in the walk, %0d/%0d in the report", what,
                      high_narrow, high_wide, report_narrow, report_wide));
    end
    if (!planted || !expect_fail || what != "self-test with the enable low") begin
      for (int kind = 0; kind < KINDS; kind++) begin
        if (planted) begin
          check(report_kind[kind] == RZF_LS_ST_REPORT_LEN, $sformatf(
                "%s: comparator of %0d bits reported no failure", what, KIND_W[kind]));
        end else begin
          check(report_kind[kind] == 0 && high_kind[kind] == 64, $sformatf(
                "%s: comparator of %0d bits %0d cycles high in the walk, %0d in the report", what,
                KIND_W[kind], high_kind[kind], report_kind[kind]));
        end
      end
    end
  endtask

  initial begin
    planted = $test$plusargs("planted");
    kind_selftest = 0;
    errors = 0;
    checks = 0;
    narrow_rises = 0;
    wide_rises = 0;
    narrow_mismatch_q = 0;
    wide_mismatch_q = 0;
    rst_n = 0;
    use_chain = 0;
    cmp_enable_forced = 1;
    agree();
    repeat (3) @(negedge clk);
    rst_n = 1;
    repeat (4) @(negedge clk);

    if (planted) begin
      // A comparator with a deliberate test bug: every walk must report it
      agree();
      run_walk(1, "self-test of a planted comparator");
      $display("%0d checks, %0d errors", checks, errors);
      if (errors == 0 && checks > 0) $display("PASS");
      else $display("FAIL");
      $finish;
    end

    // Walking one over every bit of both comparators
    walking_one();
    check(wide_rises == WIDE_W && narrow_rises == NARROW_W, $sformatf(
          "walking one: %0d and %0d rises, expected %0d and %0d",
          narrow_rises,
          wide_rises,
          NARROW_W,
          WIDE_W
          ));

    // Self-test walk, with the vectors equal, and with the enable low, where
    // no group fires and the comparators report the failure
    agree();
    run_walk(0, "self-test");
    cmp_enable_forced = 0;
    agree();
    run_walk(1, "self-test with the enable low");

    // Comparator injection: a flip of main bit 0, masked by the enable, and
    // cancelled by a real difference in that bit
    agree();
    ls_inject_cmp = 1;
    expect_pulse(0, 0, "comparator injection with the enable low");
    cmp_enable_forced = 1;
    agree();
    ls_inject_cmp = 1;
    expect_pulse(1, 1, "comparator injection");
    agree();
    ls_inject_cmp = 1;
    narrow_shadow[0] = ~narrow_shadow[0];
    wide_shadow[0] = ~wide_shadow[0];
    expect_pulse(0, 0, "comparator injection against a difference in bit 0");

    // A difference held for several cycles shows for as many cycles
    agree();
    wide_shadow[WIDE_W-1]   = ~wide_shadow[WIDE_W-1];
    narrow_main[NARROW_W-1] = ~narrow_main[NARROW_W-1];
    repeat (5) @(negedge clk);
    agree();
    repeat (3) @(negedge clk);

    // Reset in the middle of a difference, and quiet from release
    agree();
    wide_main[17] = ~wide_main[17];
    @(negedge clk);
    reset_phase(3);

    // Random traffic against the cycle model
    for (int cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      agree();
      if ($urandom_range(9) < 3) begin
        wide_shadow[$urandom_range(WIDE_W-1)] ^= 1'b1;
        narrow_main[$urandom_range(NARROW_W-1)] ^= 1'b1;
      end
      ls_selftest = ($urandom_range(299) == 0);
      ls_inject_cmp = ($urandom_range(9) == 0);
      cmp_enable_forced = ($urandom_range(9) != 0);
      if (cycle == RANDOM_CYCLES / 2) reset_phase(1);
      @(negedge clk);
    end
    agree();
    repeat (4) @(negedge clk);

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
