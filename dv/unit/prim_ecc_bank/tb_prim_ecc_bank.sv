// ECC bank against a scoreboard, with injected flips, a folded address per word, the read parity and a
// reset mid-traffic
module tb_prim_ecc_bank;

  localparam int Codewords = 4;
  localparam int WordData = 64;
  localparam int WordCheck = 8;
  localparam int WordBits = WordData + WordCheck;
  localparam int DataBits = Codewords * WordData;
  localparam int CheckBits = Codewords * WordCheck;
  localparam int StoredBits = DataBits + CheckBits;
  localparam int Depth = 256;
  localparam int ReadLatency = 2;
  localparam int RandomCycles = 12000;
  localparam int StreamCycles = 3000;
  localparam int ParBits = DataBits / 64;

  typedef logic [StoredBits-1:0] stored_t;
  typedef logic [DataBits-1:0] data_t;

  typedef struct {
    int issued;
    logic [7:0] addr;
    data_t data;
    logic [Codewords-1:0] single_err;
    logic [Codewords-1:0] double_err;
  } read_t;

  logic clk;
  logic rst_n;
  logic req;
  logic we;
  logic [7:0] addr;
  data_t wdata;
  stored_t wflip;
  logic [CheckBits-1:0] wfold;
  logic [CheckBits-1:0] rfold;
  logic rvalid;
  data_t rdata;
  logic [ParBits-1:0] rpar;
  logic [Codewords-1:0] rsingle;
  logic [Codewords-1:0] rdouble;

  rzf_ecc_bank #(
      .READ_PARITY(1)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .we     (we),
      .addr   (addr),
      .wdata  (wdata),
      .wflip  (wflip),
      .wfold  (wfold),
      .rfold  (rfold),
      .rvalid (rvalid),
      .rdata  (rdata),
      .rpar   (rpar),
      .rsingle(rsingle),
      .rdouble(rdouble)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // The read fold follows its request by one cycle, as the scratchpad's
  // read pipeline gives it
  always @(posedge clk) rfold <= rfold_next;

  // Scoreboard: what each address was written with, and how it was flipped
  data_t ref_data[Depth];
  logic [CheckBits-1:0] addr_fold[Depth];
  logic [CheckBits-1:0] rfold_next;
  stored_t ref_flip[Depth];
  read_t pending[$];
  int cycle = 0;
  int checks = 0;
  int errors = 0;
  int reads = 0;
  int flagged_single = 0;
  int flagged_double = 0;

  function automatic int stored_position(int c, int b);
    if (b < WordData) return Codewords * b + c;
    return DataBits + Codewords * (b - WordData) + c;
  endfunction

  function automatic data_t random_data();
    data_t word;
    for (int i = 0; i < DataBits / 32; i++) word[32*i+:32] = $urandom;
    return word;
  endfunction

  function automatic stored_t random_stored();
    stored_t word;
    for (int i = 0; i < StoredBits / 32; i++) word[32*i+:32] = $urandom;
    return word;
  endfunction

  // At most two flips land in any one codeword
  function automatic stored_t random_flip();
    int kind = $urandom_range(99);
    stored_t pattern = '0;
    if (kind < 55) begin
      return '0;
    end else if (kind < 70) begin
      pattern[$urandom_range(StoredBits-1)] = 1'b1;
    end else if (kind < 85) begin
      int length = $urandom_range(4, 2);
      bit in_check = ($urandom_range(3) == 0);
      int span = in_check ? CheckBits : DataBits;
      int start = $urandom_range(span - length);
      for (int i = 0; i < length; i++) pattern[(in_check?DataBits : 0)+start+i] = 1'b1;
    end else begin
      int c = $urandom_range(Codewords - 1);
      int a = $urandom_range(WordBits - 1);
      int b = (a + 1 + $urandom_range(WordBits - 2)) % WordBits;
      pattern[stored_position(c, a)] = 1'b1;
      pattern[stored_position(c, b)] = 1'b1;
      if (kind >= 95) begin
        int other = (c + 1 + $urandom_range(Codewords - 2)) % Codewords;
        pattern[stored_position(other, $urandom_range(WordBits-1))] = 1'b1;
      end
    end
    return pattern;
  endfunction

  function automatic logic [ParBits-1:0] parity_of(data_t word);
    logic [ParBits-1:0] result;
    for (int k = 0; k < ParBits; k++) result[k] = ^word[64*k+:64];
    return result;
  endfunction

  function automatic read_t expected_read(logic [7:0] where);
    read_t result;
    int flips[Codewords] = '{default: 0};
    result.issued = cycle;
    result.addr = where;
    result.data = ref_data[where];
    result.single_err = '0;
    result.double_err = '0;
    for (int p = 0; p < StoredBits; p++) if (ref_flip[where][p]) flips[p%Codewords]++;
    for (int c = 0; c < Codewords; c++) begin
      if (flips[c] == 1) result.single_err[c] = 1'b1;
      if (flips[c] == 2) begin
        result.double_err[c] = 1'b1;
        for (int b = 0; b < WordData; b++)
        result.data[stored_position(c, b)] ^= ref_flip[where][stored_position(c, b)];
      end
    end
    return result;
  endfunction

  task automatic expect_equal(string what, data_t got, data_t want);
    checks++;
    if (got !== want) begin
      errors++;
      if (errors <= 20)
        $display("ERROR cycle %0d, %s: got %h, expected %h", cycle, what, got, want);
    end
  endtask

  // Outputs seen at this falling edge belong to the read issued two cycles ago
  task automatic check_outputs();
    bit due = (pending.size() != 0) && (pending[0].issued == cycle - ReadLatency);
    expect_equal("rvalid", data_t'(rvalid), data_t'(due));
    if (due) begin
      read_t want = pending.pop_front();
      if (rvalid) begin
        expect_equal($sformatf("rdata of %0d", want.addr), rdata, want.data);
        expect_equal($sformatf("rpar of %0d", want.addr), data_t'(rpar), data_t'(parity_of(want.data)));
        expect_equal($sformatf("rsingle of %0d", want.addr), data_t'(rsingle),
                     data_t'(want.single_err));
        expect_equal($sformatf("rdouble of %0d", want.addr), data_t'(rdouble),
                     data_t'(want.double_err));
        reads++;
        if (want.single_err != 0) flagged_single++;
        if (want.double_err != 0) flagged_double++;
      end
    end
  endtask

  // Drive one request for the next rising edge
  task automatic issue(bit request, bit write, logic [7:0] where, bit flipped);
    req = request;
    we = write;
    addr = where;
    wfold = addr_fold[where];
    rfold_next = addr_fold[where];
    wdata = random_data();
    wflip = flipped ? random_flip() : random_stored();
    if (request && write) begin
      ref_data[where] = wdata;
      ref_flip[where] = flipped ? wflip : '0;
      if (!flipped) wflip = '0;
    end else if (request) begin
      pending.push_back(expected_read(where));
    end
  endtask

  task automatic next_cycle();
    @(negedge clk);
    cycle++;
    check_outputs();
  endtask

  task automatic random_traffic(int cycles, int request_percent);
    for (int n = 0; n < cycles; n++) begin
      bit request = ($urandom_range(99) < request_percent);
      bit write = ($urandom_range(1) == 1);
      logic [7:0] where = ($urandom_range(1) == 0) ? 8'($urandom_range(7)) : 8'($urandom);
      issue(request, write, where, 1'b1);
      next_cycle();
    end
  endtask

  // Every address has its own fold, the same on writes and reads, so it
  // must cancel. The corrected words are checked with their read parity.
  initial begin
    foreach (addr_fold[where]) addr_fold[where] = (where % 5 == 0) ? '0 : CheckBits'($urandom);
    rst_n = 1'b0;
    issue(1'b0, 1'b0, '0, 1'b0);
    repeat (3) next_cycle();
    rst_n = 1'b1;
    next_cycle();

    // Fill every address back to back
    for (int where = 0; where < Depth; where++) begin
      issue(1'b1, 1'b1, 8'(where), where % 3 == 0);
      next_cycle();
    end

    // Read every address back to back
    for (int where = 0; where < Depth; where++) begin
      issue(1'b1, 1'b0, 8'(where), 1'b0);
      next_cycle();
    end

    random_traffic(RandomCycles / 2, 80);

    // Reset with reads in flight: they are dropped, the array keeps its data
    issue(1'b1, 1'b0, 8'($urandom), 1'b0);
    next_cycle();
    issue(1'b0, 1'b0, '0, 1'b0);
    rst_n = 1'b0;
    pending.delete();
    repeat (3) next_cycle();
    rst_n = 1'b1;

    random_traffic(RandomCycles / 2, 80);
    random_traffic(StreamCycles, 100);

    issue(1'b0, 1'b0, '0, 1'b0);
    repeat (ReadLatency + 2) next_cycle();
    expect_equal("reads left over", data_t'(pending.size()), '0);

    $display("%0d reads, %0d with a corrected codeword, %0d with a detected double", reads,
             flagged_single, flagged_double);
    if (errors == 0 && reads > 0 && flagged_single > 0 && flagged_double > 0) begin
      $display("PASS prim_ecc_bank: %0d checks", checks);
      $finish;
    end else begin
      $display("FAIL prim_ecc_bank: %0d of %0d checks failed", errors, checks);
      $fatal(1);
    end
  end

endmodule
