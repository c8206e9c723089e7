// Output checksum PE against model vectors, one row a cycle with random gaps
module tb_checksum_pe;

  localparam int Keys = 16;
  localparam int Latency = 14;

  logic clk = 0;
  always #1 clk = ~clk;

  logic [24*Keys-1:0] in_p;
  logic [32*Keys-1:0] in_vsum;
  logic [32*Keys-1:0] in_vabs;
  logic [31:0] in_alpha;
  logic [31:0] in_c;
  logic [31:0] in_a;
  logic [31:0] out_cx;
  logic [31:0] out_ax;

  rzf_out_checksum_pe u_pe (
      .clk     (clk),
      .in_p    (in_p),
      .in_vsum (in_vsum),
      .in_vabs (in_vabs),
      .in_alpha(in_alpha),
      .in_c    (in_c),
      .in_a    (in_a),
      .out_cx  (out_cx),
      .out_ax  (out_ax)
  );

  logic [24*Keys-1:0] vec_p[$];
  logic [32*Keys-1:0] vec_vsum[$];
  logic [32*Keys-1:0] vec_vabs[$];
  logic [31:0] vec_alpha[$];
  logic [31:0] vec_c[$];
  logic [31:0] vec_a[$];
  logic [31:0] vec_cx[$];
  logic [31:0] vec_ax[$];
  string vec_note[$];
  int directed = 0;

  task automatic read_vectors(string path);
    int fd;
    string line;
    string note;
    logic [24*Keys-1:0] p;
    logic [32*Keys-1:0] vsum, vabs;
    logic [31:0] alpha, c, a, cx, ax;
    note = "";
    fd   = $fopen(path, "r");
    if (fd == 0) $fatal(1, "FAIL cannot open %s", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() < 2) continue;
      if (line.substr(0, 0) == "#") begin
        note = line.substr(2, line.len() - 2);
        directed++;
        continue;
      end
      if ($sscanf(line, "%h %h %h %h %h %h %h %h", p, vsum, vabs, alpha, c, a, cx, ax) != 8)
        $fatal(1, "FAIL unparsed line in %s: %s", path, line);
      vec_p.push_back(p);
      vec_vsum.push_back(vsum);
      vec_vabs.push_back(vabs);
      vec_alpha.push_back(alpha);
      vec_c.push_back(c);
      vec_a.push_back(a);
      vec_cx.push_back(cx);
      vec_ax.push_back(ax);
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
      if (out_cx !== vec_cx[index] || out_ax !== vec_ax[index]) begin
        errors++;
        if (errors <= 20)
          $display(
              "ERROR vector %0d (%s): Cx %h Ax %h, expected %h %h",
              index,
              vec_note[index],
              out_cx,
              out_ax,
              vec_cx[index],
              vec_ax[index]
          );
      end
    end
  end

  initial begin
    string path;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "FAIL no +vectors=<file>");
    read_vectors(path);
    $display("%0d directed and %0d random rows", directed, vec_p.size() - directed);
    if (directed == 0 || vec_p.size() <= directed) $fatal(1, "FAIL the vector file lacks a part");

    in_p = '0;
    in_vsum = '0;
    in_vabs = '0;
    in_alpha = '0;
    in_c = '0;
    in_a = '0;
    repeat (4) @(negedge clk);

    // Back to back, with junk rows in random gaps
    for (int index = 0; index < vec_p.size(); index++) begin
      while ($urandom_range(
          0, 99
      ) < 20) begin
        in_p = {12{$urandom()}};
        in_vsum = {16{$urandom()}};
        @(negedge clk);
      end
      in_p = vec_p[index];
      in_vsum = vec_vsum[index];
      in_vabs = vec_vabs[index];
      in_alpha = vec_alpha[index];
      in_c = vec_c[index];
      in_a = vec_a[index];
      pending.push_back('{index, cycle + Latency});
      @(negedge clk);
    end
    repeat (Latency + 4) @(negedge clk);

    $display("checked %0d rows, %0d errors", checks, errors);
    if (errors == 0 && checks == vec_p.size()) $display("PASS tb_checksum_pe");
    else $display("FAIL tb_checksum_pe");
    $finish;
  end

endmodule
