// Output PE column chains against model vectors
module tb_pe_out;

  localparam int Keys = 16;
  localparam int BaseDelay = 3;  // multiplier latency, equal to the dot4 latency
  localparam int AccStage = 5;  // an input in cycle n reaches out_acc in cycle n + 5

  logic clk = 0;
  always #1 clk = ~clk;

  logic rst_n;
  logic [95:0] in_p;
  logic [63:0] in_v;
  logic in_first;
  logic [31:0] in_base;
  logic [31:0] out_acc;

  rzf_out_pe u_pe (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_p    (in_p),
      .in_v    (in_v),
      .in_first(in_first),
      .in_base (in_base),
      .out_acc (out_acc)
  );

  // Base: alpha (*) O_old, or +0 for a first slice
  logic [31:0] mul_alpha;
  logic [31:0] mul_old;
  logic [31:0] mul_result;
  logic [BaseDelay-1:0] zero_base_pipe;

  rzf_fp32_mul u_base (
      .clk   (clk),
      .en    (1'b1),
      .a     (mul_alpha),
      .b     (mul_old),
      .result(mul_result)
  );

  logic zero_base;
  always @(posedge clk) zero_base_pipe <= {zero_base_pipe[BaseDelay-2:0], zero_base};
  assign in_base = zero_base_pipe[BaseDelay-1] ? 32'd0 : mul_result;

  // Vectors
  logic vec_first[$];
  logic [31:0] vec_alpha[$];
  logic [31:0] vec_old[$];
  logic [24*Keys-1:0] vec_p[$];
  logic [16*Keys-1:0] vec_v[$];
  logic [31:0] vec_new[$];
  string vec_note[$];

  task automatic read_vectors(string path);
    int fd;
    string line;
    string note;
    int first;
    logic [31:0] alpha;
    logic [31:0] old;
    logic [24*Keys-1:0] p;
    logic [16*Keys-1:0] v;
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
      if ($sscanf(line, "%d %h %h %h %h %h", first, alpha, old, p, v, result) != 6)
        $fatal(1, "FAIL unparsed line in %s: %s", path, line);
      vec_first.push_back(first != 0);
      vec_alpha.push_back(alpha);
      vec_old.push_back(old);
      vec_p.push_back(p);
      vec_v.push_back(v);
      vec_new.push_back(result);
      vec_note.push_back(note);
      note = "";
    end
    $fclose(fd);
  endtask

  int cycle = 0;
  always @(negedge clk) cycle <= cycle + 1;

  typedef struct {
    int index;
    int ready_cycle;
  } pending_t;
  pending_t pending[$];
  int checks = 0;
  int errors = 0;

  always @(negedge clk) begin
    while (pending.size() > 0 && cycle == pending[0].ready_cycle) begin
      int index;
      index = pending[0].index;
      void'(pending.pop_front());
      checks++;
      if (out_acc !== vec_new[index]) begin
        errors++;
        if (errors <= 20)
          $display(
              "ERROR vector %0d (%s): got %h expected %h",
              index,
              vec_note[index],
              out_acc,
              vec_new[index]
          );
      end
    end
  end

  initial begin
    string dir;
    int directed;
    int columns[2];
    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "FAIL no +vectors=<folder>");
    read_vectors({dir, "/output_pe_directed.txt"});
    directed = vec_first.size();
    read_vectors({dir, "/output_pe.txt"});
    $display("%0d directed and %0d random vectors", directed, vec_first.size() - directed);
    if (directed == 0 || vec_first.size() == directed) $fatal(1, "FAIL a vector file is empty");

    rst_n = 1;
    #0.2 rst_n = 0;
    in_p = '0;
    in_v = '0;
    in_first = 1;
    zero_base = 1;
    mul_alpha = '0;
    mul_old = '0;
    // The chain start flags stay clear in reset whatever in_first does
    repeat (4) @(negedge clk);
    if (u_pe.pe_first_pipe !== '0) $fatal(1, "FAIL chain start flags not held clear in reset");
    in_first = 0;
    rst_n = 1;
    @(negedge clk);

    // Column pairs in file order; an odd last vector pairs with vector 0
    for (int pair = 0; pair < (vec_first.size() + 1) / 2; pair++) begin
      columns[0] = 2 * pair;
      columns[1] = (2 * pair + 1 < vec_first.size()) ? 2 * pair + 1 : 0;
      repeat ($urandom_range(
          0, 3
      ) == 0 ? $urandom_range(
          1, 4
      ) : 0) begin
        in_first = 0;
        in_p = 96'({$urandom(), $urandom(), $urandom()});
        @(negedge clk);
      end
      for (int step = 0; step < 8; step++) begin
        int index;
        int group;
        index = columns[step%2];
        group = step / 2;
        in_p = vec_p[index][96*group+:96];
        in_v = vec_v[index][64*group+:64];
        in_first = group == 0;
        zero_base = vec_first[index];
        mul_alpha = vec_alpha[index];
        mul_old = vec_old[index];
        if (group == 3) pending.push_back('{index, cycle + AccStage});
        @(negedge clk);
      end
    end
    in_first = 0;
    repeat (12) @(negedge clk);

    $display("checked %0d columns, %0d errors", checks, errors);
    if (errors == 0 && checks >= vec_first.size()) $display("PASS tb_pe_out");
    else $display("FAIL tb_pe_out");
    $finish;
  end

endmodule
