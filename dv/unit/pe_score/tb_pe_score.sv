// Score PE over whole slices against model vectors
module tb_pe_score;

  localparam int MaxD = 128;
  localparam int AccStage = 4;  // an input in cycle n reaches out_acc in cycle n + 5

  logic clk = 0;
  always #1 clk = ~clk;

  logic rst_n;
  logic [63:0] in_q;
  logic [63:0] in_k;
  logic in_valid;
  logic in_first;
  logic [31:0] out_acc;

  rzf_score_pe u_pe (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_q    (in_q),
      .in_k    (in_k),
      .in_valid(in_valid),
      .in_first(in_first),
      .out_acc (out_acc)
  );

  // Final add of the two partial sums
  logic [31:0] final_a;
  logic [31:0] final_b;
  logic [31:0] final_sum;

  rzf_acc_add u_final (
      .clk    (clk),
      .in_a   (final_a),
      .in_b   (final_b),
      .out_sum(final_sum)
  );

  // Vectors
  int vec_d[$];
  logic [16*MaxD-1:0] vec_q[$];
  logic [16*MaxD-1:0] vec_k[$];
  logic [31:0] vec_s[$];
  string vec_note[$];

  task automatic read_vectors(string path);
    int fd;
    string line;
    string note;
    int d;
    logic [16*MaxD-1:0] q;
    logic [16*MaxD-1:0] k;
    logic [31:0] s;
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
      if ($sscanf(line, "%h %h %h %h", d, q, k, s) != 4)
        $fatal(1, "FAIL unparsed line in %s: %s", path, line);
      if (d < 32 || d > MaxD || d % 16 != 0) $fatal(1, "FAIL bad d %0d in %s", d, path);
      vec_d.push_back(d);
      vec_q.push_back(q);
      vec_k.push_back(k);
      vec_s.push_back(s);
      vec_note.push_back(note);
      note = "";
    end
    $fclose(fd);
  endtask

  // Cycle count and the cycles at which each slice's partial sums appear
  int cycle = 0;
  always @(negedge clk) cycle <= cycle + 1;

  typedef struct {
    int index;
    int last_cycle;
  } pending_t;
  pending_t pending[$];
  logic [31:0] acc_even;
  int finals[$];
  int checks = 0;
  int errors = 0;

  // Partial sums out of the PE, then the final sum two cycles later
  always @(negedge clk) begin
    if (pending.size() > 0 && cycle == pending[0].last_cycle + AccStage) acc_even = out_acc;
    if (pending.size() > 0 && cycle == pending[0].last_cycle + AccStage + 1) begin
      final_a <= acc_even;
      final_b <= out_acc;
      finals.push_back(pending[0].index);
      void'(pending.pop_front());
    end
  end

  int final_cycle[$];
  always @(negedge clk) begin
    if (finals.size() > final_cycle.size()) final_cycle.push_back(cycle + 2);
    if (final_cycle.size() > 0 && cycle == final_cycle[0]) begin
      int index;
      index = finals.pop_front();
      void'(final_cycle.pop_front());
      checks++;
      if (final_sum !== vec_s[index]) begin
        errors++;
        if (errors <= 20)
          $display(
              "ERROR vector %0d d %0d (%s): got %h expected %h",
              index,
              vec_d[index],
              vec_note[index],
              final_sum,
              vec_s[index]
          );
      end
    end
  end

  initial begin
    string dir;
    int directed;
    int gap;
    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "FAIL no +vectors=<folder>");
    read_vectors({dir, "/score_pe_directed.txt"});
    directed = vec_d.size();
    read_vectors({dir, "/score_pe.txt"});
    $display("%0d directed and %0d random vectors", directed, vec_d.size() - directed);
    if (directed == 0 || vec_d.size() == directed) $fatal(1, "FAIL a vector file is empty");

    rst_n = 1;
    #0.2 rst_n = 0;
    in_valid = 0;
    in_first = 0;
    in_q = '0;
    in_k = '0;
    final_a = '0;
    final_b = '0;
    repeat (2) @(negedge clk);
    rst_n = 1;
    repeat (2) @(negedge clk);

    // Directed vectors run twice, without bubbles and with a bubble after
    // every element pair; random vectors get bubbles at random
    for (int run = 0; run < vec_d.size() + directed; run++) begin
      int index;
      int bubbles;
      index = (run < 2 * directed) ? run / 2 : run - directed;
      bubbles = (run < 2 * directed) ? 8 * (run % 2) : 1;
      // Gap before the slice: none, or an even or odd number of idle cycles
      gap = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 5) : 0;
      repeat (gap) begin
        in_valid = 0;
        in_first = 0;
        in_q = 64'($urandom());
        in_k = 64'($urandom());
        @(negedge clk);
      end
      for (int group = 0; group < vec_d[index] / 4; group++) begin
        // Two-cycle bubbles only between element pairs, as the array makes them
        if (group % 2 == 0 && group > 0 && $urandom_range(0, 7) < bubbles) begin
          repeat (2) begin
            in_valid = 0;
            in_first = 0;
            in_q = 64'($urandom());
            @(negedge clk);
          end
        end
        in_valid = 1;
        in_first = group < 2;
        in_q = vec_q[index][64*group+:64];
        in_k = vec_k[index][64*group+:64];
        if (group == vec_d[index] / 4 - 1) pending.push_back('{index, cycle});
        @(negedge clk);
      end
    end
    in_valid = 0;
    in_first = 0;
    repeat (12) @(negedge clk);

    $display("checked %0d slices, %0d errors", checks, errors);
    if (errors == 0 && checks == vec_d.size() + directed) $display("PASS tb_pe_score");
    else $display("FAIL tb_pe_score");
    $finish;
  end

endmodule
