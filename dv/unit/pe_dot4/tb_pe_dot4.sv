// dot4 with each of its three product front ends against model vectors
module tb_pe_dot4;

  localparam int MaxVectors = 20000;
  localparam int Kinds = 3;
  localparam int Latency[Kinds] = '{3, 3, 6};

  logic clk = 0;
  always #1 clk = ~clk;

  // Stimulus
  logic [63:0] in_a;
  logic [127:0] in_b;
  logic [1:0] in_kind;
  logic in_valid;

  // Kind 0: BF16 x BF16, W = 16
  logic [3:0] bf_nan, bf_inf, bf_zero, bf_sign;
  logic [35:0] bf_exp;
  logic [63:0] bf_sig;
  logic [31:0] bf_result;

  rzf_bf16_mul4 u_bf16_products (
      .in_a    (in_a),
      .in_b    (in_b[63:0]),
      .out_nan (bf_nan),
      .out_inf (bf_inf),
      .out_zero(bf_zero),
      .out_sign(bf_sign),
      .out_exp (bf_exp),
      .out_sig (bf_sig)
  );

  rzf_dot4 #(
      .PROD_W  (16),
      .EXP_W   (9),
      .EXP_BIAS(268)
  ) u_bf16_dot4 (
      .clk      (clk),
      .in_nan   (bf_nan),
      .in_inf   (bf_inf),
      .in_zero  (bf_zero),
      .in_sign  (bf_sign),
      .in_exp   (bf_exp),
      .in_sig   (bf_sig),
      .out_value(bf_result)
  );

  // Kind 1: P16 x BF16, W = 24
  logic [3:0] pv_nan, pv_inf, pv_zero, pv_sign;
  logic [35:0] pv_exp;
  logic [95:0] pv_sig;
  logic [31:0] pv_result;

  rzf_p16_mul4 u_p16_products (
      .in_p    (in_b[95:0]),
      .in_v    (in_a),
      .out_nan (pv_nan),
      .out_inf (pv_inf),
      .out_zero(pv_zero),
      .out_sign(pv_sign),
      .out_exp (pv_exp),
      .out_sig (pv_sig)
  );

  rzf_dot4 #(
      .PROD_W  (24),
      .EXP_W   (9),
      .EXP_BIAS(276)
  ) u_p16_dot4 (
      .clk      (clk),
      .in_nan   (pv_nan),
      .in_inf   (pv_inf),
      .in_zero  (pv_zero),
      .in_sign  (pv_sign),
      .in_exp   (pv_exp),
      .in_sig   (pv_sig),
      .out_value(pv_result)
  );

  // Kind 2: BF16 x FP32 rounded with R32 by the FP32 multiplier, then dot4
  // with W = 24 and the FP32 exponent bias (the checksum column's front end)
  logic [31:0] rp_product[4];
  logic [3:0] rp_nan, rp_inf, rp_zero, rp_sign;
  logic [31:0] rp_exp;
  logic [95:0] rp_sig;
  logic [31:0] rp_result;

  for (genvar lane = 0; lane < 4; lane++) begin : g_round
    wire [15:0] a = in_a[16*lane+:16];
    rzf_fp32_mul u_mul (
        .clk   (clk),
        .en    (1'b1),
        .a     ({a, 16'h0000}),
        .b     (in_b[32*lane+:32]),
        .result(rp_product[lane])
    );
    assign rp_nan[lane] = (rp_product[lane][30:23] == 8'hFF) && (rp_product[lane][22:0] != 0);
    assign rp_inf[lane] = rp_product[lane][30:0] == 31'h7F80_0000;
    assign rp_zero[lane] = rp_product[lane][30:23] == 8'h00;
    assign rp_sign[lane] = rp_product[lane][31];
    assign rp_exp[8*lane+:8] = rp_product[lane][30:23];
    assign rp_sig[24*lane+:24] = {1'b1, rp_product[lane][22:0]};
  end

  rzf_dot4 #(
      .PROD_W  (24),
      .EXP_W   (8),
      .EXP_BIAS(150)
  ) u_rounded_dot4 (
      .clk      (clk),
      .in_nan   (rp_nan),
      .in_inf   (rp_inf),
      .in_zero  (rp_zero),
      .in_sign  (rp_sign),
      .in_exp   (rp_exp),
      .in_sig   (rp_sig),
      .out_value(rp_result)
  );

  // Vectors
  logic [1:0] vec_kind[$];
  logic [63:0] vec_a[$];
  logic [127:0] vec_b[$];
  logic [31:0] vec_result[$];
  string vec_note[$];

  task automatic read_vectors(string path);
    int fd;
    string line;
    string note;
    int kind;
    logic [63:0] a;
    logic [127:0] b;
    logic [31:0] result;
    note = "";
    fd   = $fopen(path, "r");
    if (fd == 0) $fatal(1, "FAIL cannot open %s", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() < 2) continue;
      if (line.substr(0, 0) == "#") begin
        note = line.substr(2, line.len() - 2);
        continue;
      end
      if ($sscanf(line, "%d %h %h %h", kind, a, b, result) != 4)
        $fatal(1, "FAIL unparsed line in %s: %s", path, line);
      vec_kind.push_back(kind[1:0]);
      vec_a.push_back(a);
      vec_b.push_back(b);
      vec_result.push_back(result);
      vec_note.push_back(note);
      note = "";
    end
    $fclose(fd);
  endtask

  int checks [Kinds];
  int errors;

  // Expected values in flight, one queue per kind latency
  typedef struct {
    logic valid;
    int   index;
  } slot_t;
  slot_t pipe[Kinds][$];

  initial begin
    string dir;
    int directed;
    errors = 0;
    for (int kind = 0; kind < Kinds; kind++) checks[kind] = 0;
    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "FAIL no +vectors=<folder>");
    read_vectors({dir, "/dot4_directed.txt"});
    directed = vec_kind.size();
    read_vectors({dir, "/dot4.txt"});
    $display("%0d directed and %0d random vectors", directed, vec_kind.size() - directed);
    if (directed == 0 || vec_kind.size() == directed) $fatal(1, "FAIL a vector file is empty");

    in_valid = 0;
    in_a = '0;
    in_b = '0;
    in_kind = 0;
    for (int kind = 0; kind < Kinds; kind++)
    for (int stage = 0; stage < Latency[kind]; stage++) pipe[kind].push_back('{1'b0, 0});

    for (int index = 0; index < vec_kind.size() + 8; index++) begin
      @(negedge clk);
      // Results of vectors that entered Latency cycles ago
      for (int kind = 0; kind < Kinds; kind++) begin
        slot_t done;
        logic [31:0] got;
        done = pipe[kind].pop_front();
        got  = (kind == 0) ? bf_result : (kind == 1) ? pv_result : rp_result;
        if (done.valid) begin
          checks[kind]++;
          if (got !== vec_result[done.index]) begin
            errors++;
            if (errors <= 20)
              $display(
                  "ERROR kind %0d vector %0d (%s): a %h b %h got %h expected %h",
                  kind,
                  done.index,
                  vec_note[done.index],
                  vec_a[done.index],
                  vec_b[done.index],
                  got,
                  vec_result[done.index]
              );
          end
        end
      end
      // Next vector
      if (index < vec_kind.size()) begin
        in_a = vec_a[index];
        in_b = vec_b[index];
        in_kind = vec_kind[index];
      end
      for (int kind = 0; kind < Kinds; kind++)
      pipe[kind].push_back('{index < vec_kind.size() && int'(vec_kind[index]) == kind, index});
    end

    $display("checked %0d BF16, %0d P16 and %0d rounded-product vectors, %0d errors", checks[0],
             checks[1], checks[2], errors);
    if (errors == 0 && checks[0] > 0 && checks[1] > 0 && checks[2] > 0) $display("PASS tb_pe_dot4");
    else $display("FAIL tb_pe_dot4");
    $finish;
  end

endmodule
