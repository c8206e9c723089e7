// Normalizer row constants against the model: recip(l) and lg(l) from
// recip_lg.txt, the log-sum-exp and the row flags from normalizer_row.txt
module tb_norm_state;

  localparam int LATENCY = 20;
  localparam int LG_LATENCY = 14;

  logic clk;
  initial begin
    clk = 0;
    forever #5 clk = ~clk;
  end

  logic [63:0] ml;
  logic [31:0] recip;
  logic [31:0] lse;
  logic nan;
  logic masked;

  rzf_norm_state u_dut (
      .clk         (clk),
      .state_ml    (ml),
      .state_recip (recip),
      .state_lse   (lse),
      .state_nan   (nan),
      .state_masked(masked)
  );

  typedef struct {
    logic [31:0] m;
    logic [31:0] l;
    logic [31:0] recip;
    logic [31:0] lg;
    logic [31:0] lse;
    logic [3:0] flags;
    bit row;  // 1: from normalizer_row.txt, 0: from recip_lg.txt
  } vec_t;

  vec_t vecs[$];
  int errors;
  int checks;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("ERROR %s", what);
    end
  endtask

  task automatic load(string dir);
    int   fd;
    vec_t v;
    logic [31:0] a, b, c, d;
    string o, out;
    logic [31:0] c_sum, a_sum;
    fd = $fopen({dir, "/recip_lg.txt"}, "r");
    if (fd == 0) begin
      check(0, "cannot open recip_lg.txt");
      return;
    end
    while ($fscanf(
        fd, "%h %h %h", a, b, c
    ) == 3) begin
      v = '{m: 0, l: a, recip: b, lg: c, lse: 0, flags: 0, row: 0};
      vecs.push_back(v);
    end
    $fclose(fd);
    fd = $fopen({dir, "/normalizer_row.txt"}, "r");
    if (fd == 0) begin
      check(0, "cannot open normalizer_row.txt");
      return;
    end
    while ($fscanf(
        fd, "%h %h %h %h %s %s %h %h %h %h", d, a, b, c, o, out, v.lse, v.flags, c_sum, a_sum
    ) == 10) begin
      v.m   = b;
      v.l   = c;
      v.row = 1;
      vecs.push_back(v);
    end
    $fclose(fd);
  endtask

  function automatic bit is_nan(logic [31:0] x);
    return x[30:23] == 8'hFF && x[22:0] != 0;
  endfunction

  initial begin
    string dir;
    int rows;
    errors = 0;
    checks = 0;
    rows   = 0;
    if (!$value$plusargs("vectors=%s", dir)) dir = ".";
    load(dir);
    ml = 0;
    for (int n = 0; n < vecs.size() + LATENCY; n++) begin
      @(negedge clk);
      ml = (n < vecs.size()) ? {vecs[n].l, vecs[n].m} : {$urandom, $urandom};
      if (n >= LG_LATENCY && n - LG_LATENCY < vecs.size() && !vecs[n-LG_LATENCY].row) begin
        vec_t v;
        v = vecs[n-LG_LATENCY];
        check(u_dut.u_log2.log2_result == v.lg, $sformatf(
              "lg(%h) = %h, expected %h", v.l, u_dut.u_log2.log2_result, v.lg));
      end
      if (n >= LATENCY) begin
        vec_t v;
        v = vecs[n-LATENCY];
        if (!v.row) begin
          check(recip == v.recip, $sformatf("recip(%h) = %h, expected %h", v.l, recip, v.recip));
        end else begin
          rows++;
          check(lse == v.lse, $sformatf("lse(m %h, l %h) = %h, expected %h", v.m, v.l, lse, v.lse));
          check(masked == v.flags[1], $sformatf("masked flag of (m %h, l %h)", v.m, v.l));
          check(nan == is_nan(v.lse), $sformatf("NaN flag of (m %h, l %h)", v.m, v.l));
        end
      end
    end
    if (rows == 0 || vecs.size() == rows) check(0, "vectors missing");
    $display("%0d vectors, %0d checks, %0d errors", vecs.size(), checks, errors);
    if (errors == 0 && checks > 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
