// Interleaved 256-bit word: encoder and decoder against the reference matrix,
// and the folded address tags over every pair of addresses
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
  localparam int TagBits = 11;
  localparam int Tags = 1 << TagBits;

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

  // Tag folds: a word written for tag_written and read for tag_read, with an
  // optional stored flip
  logic [TagBits-1:0] tag_written;
  logic [TagBits-1:0] tag_read;
  stored_t tag_flip;
  logic [CheckBits-1:0] fold_written;
  logic [CheckBits-1:0] fold_read;
  logic [DataBits-1:0] tag_corrected;
  logic [Codewords-1:0] tag_single;
  logic [Codewords-1:0] tag_double;

  rzf_ecc256_addr u_fold_written (
      .addr(tag_written),
      .fold(fold_written)
  );

  rzf_ecc256_addr u_fold_read (
      .addr(tag_read),
      .fold(fold_read)
  );

  rzf_ecc256_dec u_tag_dec (
      .data      (data ^ tag_flip[DataBits-1:0]),
      .check     (check ^ fold_written ^ fold_read ^ tag_flip[StoredBits-1:DataBits]),
      .corrected (tag_corrected),
      .single_err(tag_single),
      .double_err(tag_double)
  );

  // Tag columns of the Address-qualified check bits table of the scratchpad
  // page, codeword by codeword, tag bit 0 first
  localparam logic [7:0] TAG_COLUMN[Codewords][TagBits] = '{
      '{8'hb7, 8'hed, 8'h7b, 8'h47, 8'h81, 8'h82, 8'h84, 8'h88, 8'h90, 8'ha0, 8'hc0},
      '{8'h81, 8'ha0, 8'h88, 8'hc0, 8'h47, 8'hb7, 8'h84, 8'h82, 8'h7b, 8'hed, 8'h90},
      '{8'h81, 8'h7b, 8'h47, 8'h82, 8'hc0, 8'h84, 8'ha0, 8'h90, 8'hed, 8'hb7, 8'h88},
      '{8'h47, 8'hc0, 8'hed, 8'ha0, 8'h82, 8'h84, 8'hb7, 8'h7b, 8'h88, 8'h90, 8'h81}
  };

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

  function automatic logic [CheckBits-1:0] ref_fold(logic [TagBits-1:0] tag);
    logic [CheckBits-1:0] result = '0;
    for (int c = 0; c < Codewords; c++) begin
      logic [WordCheck-1:0] column = '0;
      for (int k = 0; k < TagBits; k++) if (tag[k]) column ^= TAG_COLUMN[c][k];
      for (int j = 0; j < WordCheck; j++) result[stored_position(c, WordData+j)-DataBits] = column[j];
    end
    return result;
  endfunction

  // Every fold against the column table, then every ordered pair of tags on a
  // random word. A differing pair must be uncorrectable and never corrected:
  // no codeword reports a single error, the word comes back unchanged, and at
  // least three codewords (all four for one to four differing bits) report
  // it. Then every difference once more with one stored flip on top, where at
  // least two codewords other than the flipped one must still report it.
  int tag_pairs = 0;

  task automatic check_tags();
    tag_flip = '0;
    for (int a = 0; a < Tags; a++) begin
      tag_written = TagBits'(a);
      tag_read = TagBits'(a);
      apply(random_word(), '0);
      expect_equal($sformatf("fold of tag %0d", a), DataBits'(fold_written),
                   DataBits'(ref_fold(tag_written)));
    end
    for (int a = 0; a < Tags; a++) begin
      apply(random_word(), '0);
      tag_written = TagBits'(a);
      for (int b = 0; b < Tags; b++) begin
        int differing = $countones(a ^ b);
        int least = (differing == 0) ? 0 : (differing <= 4) ? Codewords : Codewords - 1;
        tag_read = TagBits'(b);
        #1;
        tag_pairs++;
        checks++;
        if (tag_corrected !== data || tag_single !== '0 || (differing == 0 && tag_double !== '0) ||
            $countones(tag_double) < least) begin
          errors++;
          if (errors <= 20)
            $display("ERROR tags %0d and %0d: single %b, double %b, data %s", a, b, tag_single,
                     tag_double, tag_corrected === data ? "kept" : "changed");
        end
      end
    end
    for (int d = 1; d < Tags; d++) begin
      for (int p = 0; p < StoredBits; p++) begin
        int c = codeword_of(p < DataBits ? p : p - DataBits);
        apply(random_word(), '0);
        tag_written = TagBits'($urandom);
        tag_read = tag_written ^ TagBits'(d);
        tag_flip = stored_t'(1) << p;
        #1;
        checks++;
        if ($countones(tag_double & ~(Codewords'(1) << c)) < 2) begin
          errors++;
          if (errors <= 20)
            $display("ERROR difference %0d with flip %0d: single %b, double %b", d, p, tag_single,
                     tag_double);
        end
      end
    end
    tag_flip = '0;
    $display("%0d tag pairs checked", tag_pairs);
  endtask

  initial begin
    tag_written = '0;
    tag_read = '0;
    tag_flip = '0;
    build_reference();
    check_encoder();
    check_singles();
    check_bursts();
    check_doubles();
    check_tags();

    if (errors == 0) begin
      $display("PASS prim_ecc256: %0d checks", checks);
      $finish;
    end else begin
      $display("FAIL prim_ecc256: %0d of %0d checks failed", errors, checks);
      $fatal(1);
    end
  end

endmodule
