// exp2 lane: bit-exact against the model's exp2.txt and a dense sweep with
// random stalls, and the worst relative error against 2^y in double precision
// over [-126, 0]
module tb_exp2_lane;

  localparam int LATENCY = 5;
  localparam real ERROR_LIMIT = 2.0 ** -21;
  localparam string FILES[2] = '{"exp2.txt", "exp2_dense.txt"};

  logic clk;
  initial begin
    clk = 0;
    forever #5 clk = ~clk;
  end

  logic en;
  logic [31:0] y;
  logic [31:0] result;

  rzf_exp2 u_dut (
      .clk        (clk),
      .en         (en),
      .exp2_y     (y),
      .exp2_result(result)
  );

  logic [31:0] vec_y[$];
  logic [31:0] vec_r[$];

  function automatic real f32_to_real(logic [31:0] bits);
    real magnitude;
    if (bits[30:23] == 0) magnitude = real'(bits[22:0]) * (2.0 ** -149);
    else
      magnitude = (1.0 + real'(bits[22:0]) / (2.0 ** 23)) * $pow(2.0, real'(bits[30:23]) - 127.0);
    return bits[31] ? -magnitude : magnitude;
  endfunction

  int errors;
  int checks;
  int swept;
  real worst;
  logic [31:0] worst_y;

  task automatic measure(logic [31:0] arg, logic [31:0] got);
    real x;
    real exact;
    real relative;
    x = f32_to_real(arg);
    if (arg[30:23] == 8'hFF || x > 0.0 || x < -126.0) return;
    exact = $pow(2.0, x);
    relative = (f32_to_real(got) - exact) / exact;
    if (relative < 0.0) relative = -relative;
    swept++;
    if (relative > worst) begin
      worst   = relative;
      worst_y = arg;
    end
  endtask

  initial begin
    string dir;
    int fd;
    logic [31:0] x, z;
    int sent;
    int inflight[LATENCY];
    bit inflight_valid[LATENCY];
    int index;
    bit done;

    errors = 0;
    checks = 0;
    swept = 0;
    worst = 0.0;
    worst_y = 0;
    en = 0;
    done = 0;
    if (!$value$plusargs("vectors=%s", dir)) dir = ".";
    foreach (FILES[f]) begin
      int count;
      count = 0;
      fd = $fopen({dir, "/", FILES[f]}, "r");
      if (fd == 0) begin
        $display("ERROR cannot open %s/%s", dir, FILES[f]);
        errors++;
        continue;
      end
      while ($fscanf(
          fd, "%h %h", x, z
      ) == 2) begin
        vec_y.push_back(x);
        vec_r.push_back(z);
        count++;
      end
      $fclose(fd);
      $display("%s: %0d vectors", FILES[f], count);
      if (count == 0) errors++;
    end
    if (vec_y.size() == 0) begin
      $display("FAIL no vectors");
      $finish;
    end

    for (int i = 0; i < LATENCY; i++) inflight_valid[i] = 0;
    sent = 0;
    while (!done) begin
      @(negedge clk);
      en = ($urandom_range(9) != 0);
      y  = (sent < vec_y.size()) ? vec_y[sent] : $urandom;
      @(posedge clk);
      if (en) begin
        for (int i = LATENCY - 1; i > 0; i--) begin
          inflight[i] = inflight[i-1];
          inflight_valid[i] = inflight_valid[i-1];
        end
        inflight[0] = sent;
        inflight_valid[0] = sent < vec_y.size();
        if (sent < vec_y.size()) sent++;
        #1;
        if (inflight_valid[LATENCY-1]) begin
          index = inflight[LATENCY-1];
          checks++;
          if (result !== vec_r[index]) begin
            errors++;
            if (errors <= 10)
              $display(
                  "ERROR vector %0d: exp2(%h) gave %h, expected %h",
                  index,
                  vec_y[index],
                  result,
                  vec_r[index]
              );
          end
          measure(vec_y[index], result);
          if (index == vec_y.size() - 1) done = 1;
        end
      end
    end

    $display("bit-exact: %0d checks, %0d mismatches", checks, errors);
    $display("relative error over [-126, 0]: %0d arguments, worst 2^%0.2f at %h", swept,
             (worst > 0.0) ? $ln(worst) / $ln(2.0) : -999.0, worst_y);
    if (swept == 0) begin
      $display("ERROR no argument in the sweep range");
      errors++;
    end
    if (worst > ERROR_LIMIT) begin
      $display("ERROR worst relative error above 2^-21");
      errors++;
    end
    if (errors == 0 && checks == vec_y.size()) $display("PASS %0d checks", checks);
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule
