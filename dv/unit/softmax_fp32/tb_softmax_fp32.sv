// Shared FP32 add and multiply against model vectors, with random stalls
module fp32_harness #(
    parameter int KIND = 0,  // 0 multiply, 1 add
    parameter string FILE = "mul.hex"
) (
    input  logic clk,
    output int   errors,
    output int   checks,
    output bit   done
);

  localparam int LATENCY = 3;

  logic en;
  logic [31:0] a;
  logic [31:0] b;
  logic [31:0] result;

  generate
    if (KIND == 1) begin : g_add
      rzf_fp32_add u_dut (
          .clk   (clk),
          .en    (en),
          .a     (a),
          .b     (b),
          .result(result)
      );
    end else begin : g_mul
      rzf_fp32_mul u_dut (
          .clk   (clk),
          .en    (en),
          .a     (a),
          .b     (b),
          .result(result)
      );
    end
  endgenerate

  logic [31:0] vec_a[$];
  logic [31:0] vec_b[$];
  logic [31:0] vec_r[$];

  // Stimulus and in-flight indices, advanced only on enabled cycles
  int sent;
  int inflight[LATENCY];
  bit inflight_valid[LATENCY];

  initial begin
    string dir;
    string path;
    int fd;
    logic [31:0] x, y, z;
    errors = 0;
    checks = 0;
    done = 0;
    en = 0;
    if (!$value$plusargs("vectors=%s", dir)) dir = ".";
    path = {dir, "/", FILE};
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR cannot open %s", path);
      errors++;
      done = 1;
    end else begin
      while ($fscanf(
          fd, "%h %h %h", x, y, z
      ) == 3) begin
        vec_a.push_back(x);
        vec_b.push_back(y);
        vec_r.push_back(z);
      end
      $fclose(fd);
      if (vec_a.size() == 0) begin
        $display("ERROR no vectors in %s", path);
        errors++;
        done = 1;
      end
    end

    for (int i = 0; i < LATENCY; i++) inflight_valid[i] = 0;
    sent = 0;
    while (!done) begin
      @(negedge clk);
      en = ($urandom_range(7) != 0);
      if (sent < vec_a.size()) begin
        a = vec_a[sent];
        b = vec_b[sent];
      end else begin
        a = $urandom;
        b = $urandom;
      end
      @(posedge clk);
      if (en) begin
        for (int i = LATENCY - 1; i > 0; i--) begin
          inflight[i] = inflight[i-1];
          inflight_valid[i] = inflight_valid[i-1];
        end
        inflight[0] = sent;
        inflight_valid[0] = sent < vec_a.size();
        if (sent < vec_a.size()) sent++;
        #1;
        if (inflight_valid[LATENCY-1]) begin
          int index;
          index = inflight[LATENCY-1];
          checks++;
          if (result !== vec_r[index]) begin
            errors++;
            if (errors <= 10)
              $display(
                  "ERROR %s vector %0d: %h, %h gave %h, expected %h",
                  FILE,
                  index,
                  vec_a[index],
                  vec_b[index],
                  result,
                  vec_r[index]
              );
          end
          if (index == vec_a.size() - 1) done = 1;
        end
      end
    end
  end

endmodule

module tb_softmax_fp32;
  logic clk;
  initial begin
    clk = 0;
    forever #5 clk = ~clk;
  end

  int errors[2];
  int checks[2];
  bit done  [2];

  fp32_harness #(
      .KIND(0),
      .FILE("mul.hex")
  ) u_mul (
      .clk   (clk),
      .errors(errors[0]),
      .checks(checks[0]),
      .done  (done[0])
  );

  fp32_harness #(
      .KIND(1),
      .FILE("add.hex")
  ) u_add (
      .clk   (clk),
      .errors(errors[1]),
      .checks(checks[1]),
      .done  (done[1])
  );

  initial begin
    int total_errors;
    int total_checks;
    fork
      wait (done[0] && done[1]);
      begin
        repeat (200000) @(posedge clk);
        $display("ERROR timeout");
      end
    join_any
    total_errors = errors[0] + errors[1];
    total_checks = checks[0] + checks[1];
    $display("multiply %0d/%0d, add %0d/%0d failures", errors[0], checks[0], errors[1], checks[1]);
    if (total_errors == 0 && done[0] && done[1] && total_checks > 0)
      $display("PASS %0d checks", total_checks);
    else $display("FAIL %0d errors", total_errors);
    $finish;
  end
endmodule
