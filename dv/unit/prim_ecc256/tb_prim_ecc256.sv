// Interleaved 256-bit word: encoder and decoder against the reference matrix
module tb_prim_ecc256;

  localparam int Codewords = 4;
  localparam int WordData = 64;
  localparam int WordCheck = 8;
  localparam int WordBits = WordData + WordCheck;
  localparam int DataBits = Codewords * WordData;
  localparam int CheckBits = Codewords * WordCheck;
  localparam int StoredBits = DataBits + CheckBits;
  localparam int SingleWords = 40;
  localparam int BurstWords = 20;
  localparam int RandomDoubles = 20000;

  typedef logic [StoredBits-1:0] stored_t;

  logic [DataBits-1:0] data;
  stored_t flip;
  logic [CheckBits-1:0] check;
  logic [DataBits-1:0] corrected;
  logic [Codewords-1:0] single_err;
  logic [Codewords-1:0] double_err;

  int checks = 0;
  int errors = 0;

  rzf_ecc256_enc u_enc (
      .data (data),
      .check(check)
  );

  rzf_ecc256_dec u_dec (
      .data      (data ^ flip[DataBits-1:0]),
      .check     (check ^ flip[StoredBits-1:DataBits]),
      .corrected (corrected),
      .single_err(single_err),
      .double_err(double_err)
  );

  logic [WordCheck-1:0] ref_column[WordData];

  function automatic void build_reference();
    for (int p = 0; p < WordData; p++) ref_column[p] = prim_secded_ref::column(p);
  endfunction

  // Stored position of bit b of codeword c (data bits first, then check bits)
  function automatic int stored_position(int c, int b);
    if (b < WordData) return Codewords * b + c;
    return DataBits + Codewords * (b - WordData) + c;
  endfunction

  function automatic int codeword_of(int position);
    return position % Codewords;
  endfunction

  function automatic logic [CheckBits-1:0] ref_check(logic [DataBits-1:0] word);
    logic [CheckBits-1:0] result = '0;
    for (int c = 0; c < Codewords; c++) begin
      logic [WordCheck-1:0] word_check = '0;
      for (int b = 0; b < WordData; b++)
      if (word[stored_position(c, b)]) word_check ^= ref_column[b];
      for (int j = 0; j < WordCheck; j++)
      result[stored_position(c, WordData+j)-DataBits] = word_check[j];
    end
    return result;
  endfunction

  task automatic expect_equal(string what, logic [DataBits-1:0] got, logic [DataBits-1:0] want);
    checks++;
    if (got !== want) begin
      errors++;
      if (errors <= 20) $display("ERROR %s: got %h, expected %h", what, got, want);
    end
  endtask

  task automatic apply(logic [DataBits-1:0] word, stored_t pattern);
    data = word;
    flip = pattern;
    #1;
  endtask

  function automatic logic [DataBits-1:0] random_word();
    logic [DataBits-1:0] word;
    for (int i = 0; i < DataBits / 32; i++) word[32*i+:32] = $urandom;
    return word;
  endfunction

  // Expected result of a pattern that puts at most two flips in any codeword
  task automatic expect_pattern(string what, logic [DataBits-1:0] word, stored_t pattern);
    logic [Codewords-1:0] want_single = '0;
    logic [Codewords-1:0] want_double = '0;
    logic [DataBits-1:0] want_data = word;
    int flips[Codewords] = '{default: 0};
    for (int p = 0; p < StoredBits; p++) if (pattern[p]) flips[codeword_of(p)]++;
    for (int c = 0; c < Codewords; c++) begin
      if (flips[c] == 1) want_single[c] = 1'b1;
      if (flips[c] == 2) begin
        want_double[c] = 1'b1;
        for (int b = 0; b < WordData; b++)
        want_data[stored_position(c, b)] ^= pattern[stored_position(c, b)];
      end
    end
    apply(word, pattern);
    expect_equal({what, ", data"}, corrected, want_data);
    expect_equal({what, ", single"}, DataBits'(single_err), DataBits'(want_single));
    expect_equal({what, ", double"}, DataBits'(double_err), DataBits'(want_double));
  endtask

  task automatic check_encoder();
    for (int i = 0; i < DataBits; i++) begin
      apply(DataBits'(1) << i, '0);
      expect_equal($sformatf("check of data bit %0d", i), DataBits'(check), DataBits'(ref_check(data
                   )));
    end
    for (int n = 0; n < 200; n++) begin
      logic [DataBits-1:0] word = random_word();
      expect_pattern("clean word", word, '0);
      expect_equal("check of random word", DataBits'(check), DataBits'(ref_check(word)));
    end
  endtask

  // Every single flip across the data and check words
  task automatic check_singles();
    for (int n = 0; n < SingleWords; n++) begin
      logic [DataBits-1:0] word = (n == 0) ? '0 : random_word();
      for (int p = 0; p < StoredBits; p++)
      expect_pattern($sformatf("single at %0d", p), word, stored_t'(1) << p);
    end
  endtask

  // Every adjacent burst of two to four cells, inside the data macro and
  // inside the check macro
  task automatic check_bursts();
    for (int n = 0; n < BurstWords; n++) begin
      logic [DataBits-1:0] word = random_word();
      for (int length = 2; length <= 4; length++) begin
        stored_t burst = stored_t'((1 << length) - 1);
        for (int start = 0; start + length <= DataBits; start++)
        expect_pattern($sformatf("data burst %0d at %0d", length, start), word, burst << start);
        for (int start = 0; start + length <= CheckBits; start++)
        expect_pattern($sformatf("check burst %0d at %0d", length, start), word,
                       burst << (DataBits + start));
      end
    end
  endtask

  // Random double flips inside one codeword, plus a clean or single-hit
  // neighbour now and then
  task automatic check_doubles();
    for (int n = 0; n < RandomDoubles; n++) begin
      logic [DataBits-1:0] word = random_word();
      int c = $urandom_range(Codewords - 1);
      int a = $urandom_range(WordBits - 1);
      int b = (a + 1 + $urandom_range(WordBits - 2)) % WordBits;
      stored_t pattern = (stored_t'(1) << stored_position(
          c, a
      )) | (stored_t'(1) << stored_position(
          c, b
      ));
      if ($urandom_range(3) == 0) begin
        int other = (c + 1 + $urandom_range(Codewords - 2)) % Codewords;
        pattern |= stored_t'(1) << stored_position(other, $urandom_range(WordBits - 1));
      end
      expect_pattern($sformatf("double in codeword %0d at %0d,%0d", c, a, b), word, pattern);
    end
  endtask

  initial begin
    build_reference();
    check_encoder();
    check_singles();
    check_bursts();
    check_doubles();

    if (errors == 0) begin
      $display("PASS prim_ecc256: %0d checks", checks);
      $finish;
    end else begin
      $display("FAIL prim_ecc256: %0d of %0d checks failed", errors, checks);
      $fatal(1);
    end
  end

endmodule
