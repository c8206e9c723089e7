// SECDED(72,64) encoder and decoder against the reference matrix
module tb_prim_secded72;

  localparam int DataBits = 64;
  localparam int CheckBits = 8;
  localparam int CodeBits = DataBits + CheckBits;
  localparam int SingleWords = 300;
  localparam int DoubleWords = 8;

  logic [DataBits-1:0] data;
  logic [CodeBits-1:0] flip;
  logic [CheckBits-1:0] check;
  logic [DataBits-1:0] corrected;
  logic [CheckBits-1:0] syndrome;
  logic single_err;
  logic double_err;

  int checks = 0;
  int errors = 0;

  rzf_secded72_enc u_enc (
      .data (data),
      .check(check)
  );

  rzf_secded72_dec u_dec (
      .data      (data ^ flip[DataBits-1:0]),
      .check     (check ^ flip[CodeBits-1:DataBits]),
      .corrected (corrected),
      .syndrome  (syndrome),
      .single_err(single_err),
      .double_err(double_err)
  );

  logic [CheckBits-1:0] ref_column[CodeBits];

  function automatic void build_reference();
    for (int p = 0; p < CodeBits; p++) ref_column[p] = prim_secded_ref::column(p);
  endfunction

  function automatic logic [CheckBits-1:0] ref_check(logic [DataBits-1:0] word);
    logic [CheckBits-1:0] result = '0;
    for (int i = 0; i < DataBits; i++) if (word[i]) result ^= ref_column[i];
    return result;
  endfunction

  task automatic expect_equal(string what, logic [127:0] got, logic [127:0] want);
    checks++;
    if (got !== want) begin
      errors++;
      if (errors <= 20) $display("ERROR %s: got %h, expected %h", what, got, want);
    end
  endtask

  task automatic apply(logic [DataBits-1:0] word, logic [CodeBits-1:0] pattern);
    data = word;
    flip = pattern;
    #1;
  endtask

  function automatic logic [DataBits-1:0] random_word();
    return {$urandom, $urandom};
  endfunction

  // Reference matrix sanity: distinct, nonzero, odd-weight columns
  task automatic check_reference();
    for (int a = 0; a < CodeBits; a++) begin
      expect_equal($sformatf("column %0d odd weight", a), 128'($countones(ref_column[a]) % 2), 1);
      for (int b = a + 1; b < CodeBits; b++) begin
        expect_equal($sformatf("columns %0d and %0d distinct", a, b),
                     128'(ref_column[a] == ref_column[b]), 0);
      end
    end
    for (int row = 0; row < CheckBits; row++) begin
      int weight = 0;
      for (int i = 0; i < DataBits; i++) weight += int'(ref_column[i][row]);
      expect_equal($sformatf("row %0d weight", row), 128'(weight), 26);
    end
  endtask

  // Encoder: every unit data word pins down one column, then random words
  task automatic check_encoder();
    for (int i = 0; i < DataBits; i++) begin
      apply(DataBits'(1) << i, '0);
      expect_equal($sformatf("check of data bit %0d", i), 128'(check), 128'(ref_column[i]));
    end
    for (int n = 0; n < SingleWords; n++) begin
      logic [DataBits-1:0] word = random_word();
      apply(word, '0);
      expect_equal("check of random word", 128'(check), 128'(ref_check(word)));
      expect_equal("clean flags", 128'({single_err, double_err}), 0);
      expect_equal("clean syndrome", 128'(syndrome), 0);
      expect_equal("clean data", 128'(corrected), 128'(word));
    end
  endtask

  // Every single flip
  task automatic check_singles();
    for (int n = 0; n < SingleWords; n++) begin
      logic [DataBits-1:0] word = (n == 0) ? '0 : (n == 1) ? '1 : random_word();
      for (int position = 0; position < CodeBits; position++) begin
        apply(word, CodeBits'(1) << position);
        expect_equal($sformatf("single at %0d, data", position), 128'(corrected), 128'(word));
        expect_equal($sformatf("single at %0d, flags", position), 128'({single_err, double_err}),
                     128'(2'b10));
        expect_equal($sformatf("single at %0d, syndrome", position), 128'(syndrome),
                     128'(ref_column[position]));
      end
    end
  endtask

  // Every double flip: flagged, never corrected
  task automatic check_doubles();
    for (int n = 0; n < DoubleWords; n++) begin
      logic [DataBits-1:0] word = (n == 0) ? '0 : random_word();
      for (int a = 0; a < CodeBits; a++) begin
        for (int b = a + 1; b < CodeBits; b++) begin
          logic [CodeBits-1:0] pattern = (CodeBits'(1) << a) | (CodeBits'(1) << b);
          apply(word, pattern);
          expect_equal($sformatf("double at %0d,%0d, flags", a, b), 128'({single_err, double_err}),
                       128'(2'b01));
          expect_equal($sformatf("double at %0d,%0d, data left alone", a, b), 128'(corrected),
                       128'(word ^ pattern[DataBits-1:0]));
          expect_equal($sformatf("double at %0d,%0d, syndrome", a, b), 128'(syndrome),
                       128'(ref_column[a] ^ ref_column[b]));
        end
      end
    end
  endtask

  initial begin
    build_reference();
    check_reference();
    check_encoder();
    check_singles();
    check_doubles();

    if (errors == 0) begin
      $display("PASS prim_secded72: %0d checks", checks);
      $finish;
    end else begin
      $display("FAIL prim_secded72: %0d of %0d checks failed", errors, checks);
      $fatal(1);
    end
  end

endmodule
