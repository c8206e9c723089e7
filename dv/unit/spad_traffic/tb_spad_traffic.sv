// Scratchpad under traffic on every port, against a scoreboard built from the
// word layouts of the Unit interfaces section
module tb_spad_traffic #(
    parameter int RZF_HAS_SAFETY = 1
);

  localparam int RdLat = 3;
  localparam int RsLat = 2;
  localparam int Word = 256;
  localparam int Groups = 9;
  localparam logic [1:0] RegionQ = 2'd0;
  localparam logic [1:0] RegionKv = 2'd1;
  localparam logic [1:0] RegionO = 2'd2;
  localparam logic [1:0] RegionRs = 2'd3;

  // Flip states of a stored word
  localparam int Clean = 0;
  localparam int Fixable = 1;
  localparam int Broken = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  // DUT ports
  logic eng_clear = 1'b0;
  logic [31:0] scrub_interval = 32'd0;
  logic init_busy;
  logic q_rd_en = 1'b0;
  logic q_rd_buf = 1'b0;
  logic [7:0] q_rd_addr = '0;
  logic q_rd_gnt;
  logic [1023:0] q_rd_data;
  logic [15:0] q_rd_par;
  logic k_rd_en = 1'b0;
  logic [1:0] k_rd_slot = '0;
  logic [7:0] k_rd_pair = '0;
  logic k_rd_gnt;
  logic [511:0] k_rd_data;
  logic v_rd_en = 1'b0;
  logic [1:0] v_rd_slot = '0;
  logic [7:0] v_rd_pair = '0;
  logic v_rd_gnt;
  logic [511:0] v_rd_data;
  logic o_rd_en = 1'b0;
  logic [1:0] o_rd_bank = '0;
  logic [7:0] o_rd_addr = '0;
  logic o_rd_gnt;
  logic [2047:0] o_rd_data;
  logic o_wr_en = 1'b0;
  logic [1:0] o_wr_bank = '0;
  logic [7:0] o_wr_addr = '0;
  logic [2047:0] o_wr_data = '0;
  logic n_rd_en = 1'b0;
  logic [1:0] n_rd_bank = '0;
  logic [7:0] n_rd_addr = '0;
  logic n_rd_gnt;
  logic [2047:0] n_rd_data;
  logic rs_rd_en = 1'b0;
  logic [1:0] rs_rd_copy = '0;
  logic [6:0] rs_rd_row = '0;
  logic rs_rd_gnt;
  logic [63:0] rs_rd_ml;
  logic rs_wr_en = 1'b0;
  logic [1:0] rs_wr_copy = '0;
  logic [6:0] rs_wr_row = '0;
  logic [63:0] rs_wr_ml = '0;
  logic n_rs_en = 1'b0;
  logic [1:0] n_rs_copy = '0;
  logic [6:0] n_rs_row = '0;
  logic n_rs_gnt;
  logic [63:0] n_rs_ml;
  logic [63:0] n_rs_ca;
  logic ca_rd_en = 1'b0;
  logic [1:0] ca_rd_copy = '0;
  logic [6:0] ca_rd_row = '0;
  logic ca_rd_gnt;
  logic [63:0] ca_rd_data;
  logic ca_wr_en = 1'b0;
  logic [1:0] ca_wr_copy = '0;
  logic [6:0] ca_wr_row = '0;
  logic [63:0] ca_wr_data = '0;
  logic dw_valid = 1'b0;
  logic dw_ready;
  logic [1:0] dw_region = '0;
  logic [1:0] dw_buf = '0;
  logic [10:0] dw_addr = '0;
  logic [511:0] dw_data = '0;
  // Flip between the DMA's place and the bank port; the tag keeps the place
  logic [10:0] dw_addr_flip = '0;
  wire [10:0] dw_addr_port = dw_addr ^ dw_addr_flip;
  logic [5:0] spad_err_single;
  logic spad_err_double;
  logic [1:0] spad_err_region;
  logic [15:0] spad_err_addr;
  logic spad_uncorrectable;
  logic spad_inj_arm = 1'b0;
  logic [1:0] spad_inj_region = '0;
  logic [15:0] spad_inj_addr = '0;
  logic [4:0] spad_inj_group = '0;
  logic [31:0] spad_inj_mask = '0;
  logic spad_inj_done;
  logic cmt_valid = 1'b0;
  logic [2:0] cmt_sub = '0;
  logic cmt_last = 1'b0;
  logic [1:0] cmt_wrbank = '0;
  logic cmt_bank_release = 1'b0;
  logic [1:0] cmt_bank = '0;
  logic spad_wr_refused;
  logic [1:0] spad_wr_refused_bank;
  logic [2:0] spad_wr_refused_sub;
  logic spad_wr_refused_par;

  // Place parity as the compared source forms it, and flips between that
  // source and the bank port
  logic [1:0] o_bank_flip = '0;
  logic [7:0] o_addr_flip = '0;
  logic rs_en_flip = 1'b0;
  logic [6:0] rs_row_flip = '0;
  logic [6:0] ca_row_flip = '0;
  wire [1:0] o_wr_bank_port = o_wr_bank ^ o_bank_flip;
  wire [7:0] o_wr_addr_port = o_wr_addr ^ o_addr_flip;
  wire rs_wr_en_port = rs_wr_en ^ rs_en_flip;
  wire [6:0] rs_wr_row_port = rs_wr_row ^ rs_row_flip;
  wire [6:0] ca_wr_row_port = ca_wr_row ^ ca_row_flip;
  wire o_wr_par = ^{o_wr_bank, o_wr_addr[7:5]};
  wire rs_wr_par = ^{rs_wr_en, rs_wr_copy, rs_wr_row};
  wire ca_wr_par = ^{ca_wr_copy, ca_wr_row[6:4]};
  wire o_par_bad = RZF_HAS_SAFETY != 0 && o_wr_en && ^{o_bank_flip, o_addr_flip[7:5]};
  wire ml_par_bad = RZF_HAS_SAFETY != 0 && ^{rs_en_flip, rs_row_flip};
  wire ca_par_bad = RZF_HAS_SAFETY != 0 && ca_wr_en && ^ca_row_flip[6:4];

  rzf_spad #(
      .RZF_HAS_SAFETY(RZF_HAS_SAFETY)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .eng_clear         (eng_clear),
      .scrub_interval    (scrub_interval),
      .spad_init_busy    (init_busy),
      .q_rd_en           (q_rd_en),
      .q_rd_buf          (q_rd_buf),
      .q_rd_addr         (q_rd_addr),
      .q_rd_gnt          (q_rd_gnt),
      .q_rd_data         (q_rd_data),
      .q_rd_par          (q_rd_par),
      .k_rd_en           (k_rd_en),
      .k_rd_slot         (k_rd_slot),
      .k_rd_pair         (k_rd_pair),
      .k_rd_gnt          (k_rd_gnt),
      .k_rd_data         (k_rd_data),
      .v_rd_en           (v_rd_en),
      .v_rd_slot         (v_rd_slot),
      .v_rd_pair         (v_rd_pair),
      .v_rd_gnt          (v_rd_gnt),
      .v_rd_data         (v_rd_data),
      .o_rd_en           (o_rd_en),
      .o_rd_bank         (o_rd_bank),
      .o_rd_addr         (o_rd_addr),
      .o_rd_gnt          (o_rd_gnt),
      .o_rd_data         (o_rd_data),
      .o_wr_en           (o_wr_en),
      .o_wr_bank         (o_wr_bank_port),
      .o_wr_addr         (o_wr_addr_port),
      .o_wr_data         (o_wr_data),
      .o_wr_par          (o_wr_par),
      .n_rd_en           (n_rd_en),
      .n_rd_bank         (n_rd_bank),
      .n_rd_addr         (n_rd_addr),
      .n_rd_gnt          (n_rd_gnt),
      .n_rd_data         (n_rd_data),
      .rs_rd_en          (rs_rd_en),
      .rs_rd_copy        (rs_rd_copy),
      .rs_rd_row         (rs_rd_row),
      .rs_rd_gnt         (rs_rd_gnt),
      .rs_rd_ml          (rs_rd_ml),
      .rs_wr_en          (rs_wr_en_port),
      .rs_wr_copy        (rs_wr_copy),
      .rs_wr_row         (rs_wr_row_port),
      .rs_wr_ml          (rs_wr_ml),
      .rs_wr_par         (rs_wr_par),
      .n_rs_en           (n_rs_en),
      .n_rs_copy         (n_rs_copy),
      .n_rs_row          (n_rs_row),
      .n_rs_gnt          (n_rs_gnt),
      .n_rs_ml           (n_rs_ml),
      .n_rs_ca           (n_rs_ca),
      .ca_rd_en          (ca_rd_en),
      .ca_rd_copy        (ca_rd_copy),
      .ca_rd_row         (ca_rd_row),
      .ca_rd_gnt         (ca_rd_gnt),
      .ca_rd_data        (ca_rd_data),
      .ca_wr_en          (ca_wr_en),
      .ca_wr_copy        (ca_wr_copy),
      .ca_wr_row         (ca_wr_row_port),
      .ca_wr_data        (ca_wr_data),
      .ca_wr_par         (ca_wr_par),
      .dw_valid          (dw_valid),
      .dw_ready          (dw_ready),
      .dw_region         (dw_region),
      .dw_buf            (dw_buf),
      .dw_addr           (dw_addr_port),
      .dw_data           (dw_data),
      .dw_tag_buf        (dw_buf),
      .dw_tag_addr       (dw_addr),
      .spad_err_single   (spad_err_single),
      .spad_err_double   (spad_err_double),
      .spad_err_region   (spad_err_region),
      .spad_err_addr     (spad_err_addr),
      .spad_uncorrectable(spad_uncorrectable),
      .spad_inj_arm      (spad_inj_arm),
      .spad_inj_region   (spad_inj_region),
      .spad_inj_addr     (spad_inj_addr),
      .spad_inj_group    (spad_inj_group),
      .spad_inj_mask     (spad_inj_mask),
      .spad_inj_done     (spad_inj_done),
      .cmt_valid         (cmt_valid),
      .cmt_sub           (cmt_sub),
      .cmt_last          (cmt_last),
      .cmt_wrbank        (cmt_wrbank),
      .cmt_bank_release  (cmt_bank_release),
      .cmt_bank          (cmt_bank),
      .spad_wr_refused   (spad_wr_refused),
      .spad_wr_refused_bank(spad_wr_refused_bank),
      .spad_wr_refused_sub(spad_wr_refused_sub),
      .spad_wr_refused_par(spad_wr_refused_par)
  );

  // ------------------------------------------------------------------------
  // Reference contents, logical layout
  logic [Word-1:0] q_ref[2][128][8];
  logic [Word-1:0] kv_ref[4][512];
  logic [2047:0] o_ref[3][256];
  logic [63:0] ml_ref[3][128];
  logic [63:0] ca_ref[3][128];

  // Flip state of every stored word, physical layout (word addresses as in
  // the error report)
  int q_flip[2][4][256];
  int kv_flip[4][512];
  int o_flip[3][8][256];
  int ml_flip[3][128];
  int ca_flip[3][128];

  int errors = 0;
  int checks = 0;
  longint cycle = 0;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  function automatic logic [Word-1:0] random_word();
    logic [Word-1:0] word;
    for (int i = 0; i < Word / 32; i++) word[32*i+:32] = $urandom;
    return word;
  endfunction

  function automatic logic [63:0] random_pair64();
    return {$urandom, $urandom};
  endfunction

  // Physical place of Q row r chunk c
  function automatic int q_bank_of(int r, int c);
    return (r + c) % 4;
  endfunction

  function automatic int q_addr_of(int r, int c);
    return 8 * (r / 4) + c;
  endfunction

  // ------------------------------------------------------------------------
  // Injection bookkeeping
  bit inj_pending = 0;
  int inj_kind = Clean;
  logic [1:0] inj_region_ref;
  int inj_word_ref;
  int inj_applied = 0;

  function automatic int apply_write_flip(logic [1:0] region, int word_address);
    if (inj_pending && inj_region_ref == region && inj_word_ref == word_address) begin
      inj_pending = 0;
      inj_applied++;
      return inj_kind;
    end
    return Clean;
  endfunction

  // ------------------------------------------------------------------------
  // Expected read data, by the cycle it becomes visible
  typedef struct {
    bit valid;
    logic [2047:0] data;
    logic [7:0] skip;  // 256-bit parts not compared (uncorrectable words)
  } expect_t;

  expect_t q_expect[8];
  expect_t k_expect[8];
  expect_t v_expect[8];
  expect_t o_expect[8];
  expect_t n_expect[8];
  expect_t ml_expect[8];
  expect_t st_expect[8];
  expect_t ca_expect[8];

  // Expected reports in the cycle they appear
  int exp_single[8];
  int exp_fixable[8];
  int exp_double[8];

  task automatic compare(string port, expect_t e, logic [2047:0] got, int parts);
    if (!e.valid) return;
    for (int p = 0; p < parts; p++) begin
      if (e.skip[p]) continue;
      checks++;
      if (got[Word*p+:Word] !== e.data[Word*p+:Word]) begin
        fail($sformatf(
             "%s word %0d: got %h, expected %h", port, p, got[Word*p+:Word], e.data[Word*p+:Word]));
      end
    end
  endtask

  // Q parity: bit k is the XOR of data bits 64k+63 .. 64k of the expected word
  task automatic compare_q_par(expect_t e, logic [15:0] got);
    if (!e.valid) return;
    if (RZF_HAS_SAFETY == 0) begin
      checks++;
      if (got !== '0) fail($sformatf("Q parity %h without the safety layer", got));
      return;
    end
    for (int k = 0; k < 16; k++) begin
      if (e.skip[k/4]) continue;
      checks++;
      if (got[k] !== ^e.data[64*k+:64]) begin
        fail($sformatf("Q parity bit %0d: got %b, expected %b", k, got[k], ^e.data[64*k+:64]));
      end
    end
  endtask

  task automatic compare64(string port, expect_t e, logic [63:0] got);
    if (!e.valid) return;
    if (e.skip[0]) return;
    checks++;
    if (got !== e.data[63:0]) fail($sformatf("%s: got %h, expected %h", port, got, e.data[63:0]));
  endtask

  // Notes one read word of a given flip state for the report check
  task automatic note_word(int slot, int state);
    if (state == Fixable) exp_fixable[slot]++;
    if (state == Broken) exp_double[slot]++;
  endtask

  // ------------------------------------------------------------------------
  // Write guard expectations. The sequence below raises a flag for a write
  // of this cycle that it has sent into a committed region, and the flagged
  // write must be refused and reported in the next cycle, the O write first.
  bit refuse_o = 0;
  bit refuse_ml = 0;
  bit refuse_ca = 0;
  bit exp_refused[8];
  logic [1:0] exp_refused_bank[8];
  logic [2:0] exp_refused_sub[8];
  bit exp_refused_par[8];
  int refusals_expected = 0;
  int refusals_seen = 0;
  int parity_reports = 0;
  // The reported place holds until the next report and is 0 after reset and
  // eng_clear
  logic [1:0] held_bank = '0;
  logic [2:0] held_sub = '0;
  bit clear_edge = 0;

  always @(posedge clk) clear_edge <= eng_clear;

  task automatic note_refusal(int slot, logic [1:0] bank, logic [2:0] sub);
    refusals_expected++;
    if (exp_refused[slot]) return;
    exp_refused[slot] = 1;
    exp_refused_bank[slot] = bank;
    exp_refused_sub[slot] = sub;
  endtask

  task automatic check_refusal();
    int slot = int'(cycle % 8);
    checks++;
    if (spad_wr_refused) refusals_seen++;
    if (spad_wr_refused && spad_wr_refused_par) parity_reports++;
    if (exp_refused[slot]) begin
      held_bank = exp_refused_bank[slot];
      held_sub  = exp_refused_sub[slot];
    end else if (clear_edge) begin
      held_bank = '0;
      held_sub  = '0;
    end
    if (spad_wr_refused !== exp_refused[slot]) begin
      fail($sformatf("write refusal %b, expected %b", spad_wr_refused, exp_refused[slot]));
    end else if (spad_wr_refused_par !== (exp_refused[slot] && exp_refused_par[slot])) begin
      fail($sformatf("refusal parity flag %b, expected %b", spad_wr_refused_par,
                     exp_refused[slot] && exp_refused_par[slot]));
    end else if (spad_wr_refused_bank !== held_bank || spad_wr_refused_sub !== held_sub) begin
      fail($sformatf("refusal place shows bank %0d sub-block %0d, expected %0d and %0d",
                     spad_wr_refused_bank, spad_wr_refused_sub, held_bank, held_sub));
    end
    exp_refused[slot] = 0;
    exp_refused_par[slot] = 0;
  endtask

  // ------------------------------------------------------------------------
  // Traffic generator state
  bit traffic = 0;
  int rate = 90;
  // Corrected-word reports: 0 exactly as predicted, 1 anything (the
  // scrubber or an injection the testbench cannot time is at work)
  int single_rule = 0;
  bit random_inject = 0;
  int wait_now[6];
  int wait_max[6];
  string wait_name[6] = '{"Q", "K", "V", "O", "drain", "DMA"};

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  task automatic new_dw();
    dw_valid = 1'b1;
    dw_data  = {random_word(), random_word()};
    if (chance(50)) begin
      int r = $urandom_range(127);
      int c = 2 * $urandom_range(3);
      dw_region = RegionQ;
      dw_buf = 2'($urandom_range(1));
      dw_addr = 11'(8 * r + c);
    end else begin
      dw_region = RegionKv;
      dw_buf = 2'($urandom_range(3));
      dw_addr = 11'($urandom_range(255));
    end
  endtask

  // Grants of the cycle before, which decide whether a request is renewed
  bit took_q = 0;
  bit took_k = 0;
  bit took_v = 0;
  bit took_o = 0;
  bit took_n = 0;
  bit took_dw = 0;

  task automatic drive_traffic();
    if (!q_rd_en || took_q) begin
      q_rd_en   = chance(rate);
      q_rd_buf  = 1'($urandom_range(1));
      q_rd_addr = 8'($urandom_range(255));
    end
    if (!k_rd_en || took_k) begin
      k_rd_en   = chance(rate);
      k_rd_slot = 2'($urandom_range(3));
      k_rd_pair = 8'($urandom_range(255));
    end
    if (!v_rd_en || took_v) begin
      v_rd_en   = chance(rate);
      v_rd_slot = 2'($urandom_range(3));
      v_rd_pair = 8'($urandom_range(255));
    end
    if (!o_rd_en || took_o) begin
      o_rd_en   = chance(rate);
      o_rd_bank = 2'($urandom_range(2));
      o_rd_addr = 8'($urandom_range(255));
    end
    if (!n_rd_en || took_n) begin
      n_rd_en   = chance(rate);
      n_rd_bank = 2'($urandom_range(2));
      n_rd_addr = 8'($urandom_range(255));
    end
    if (!dw_valid || took_dw) begin
      dw_valid = 1'b0;
      if (chance(rate)) new_dw();
    end
    o_wr_en   = chance(rate / 2);
    o_wr_bank = 2'($urandom_range(2));
    o_wr_addr = 8'($urandom_range(255));
    for (int i = 0; i < 8; i++) o_wr_data[Word*i+:Word] = random_word();
    rs_rd_en = chance(rate);
    rs_rd_copy = 2'($urandom_range(2));
    rs_rd_row = 7'($urandom_range(127));
    n_rs_en = chance(rate);
    n_rs_copy = 2'($urandom_range(2));
    n_rs_row = 7'($urandom_range(127));
    ca_rd_en = chance(rate);
    ca_rd_copy = 2'($urandom_range(2));
    ca_rd_row = 7'($urandom_range(127));
    rs_wr_en = chance(rate);
    rs_wr_copy = 2'($urandom_range(2));
    rs_wr_row = chance(20) ? rs_rd_row : 7'($urandom_range(127));
    rs_wr_ml = random_pair64();
    ca_wr_en = chance(rate);
    ca_wr_copy = 2'($urandom_range(2));
    ca_wr_row = 7'($urandom_range(127));
    ca_wr_data = random_pair64();
  endtask

  // Stops the traffic once the DMA write in hand has been taken
  task automatic quiet();
    rate = 0;
    steps(8);
    traffic = 0;
    rate = 90;
    q_rd_en = 0;
    k_rd_en = 0;
    v_rd_en = 0;
    o_rd_en = 0;
    n_rd_en = 0;
    o_wr_en = 0;
    rs_rd_en = 0;
    n_rs_en = 0;
    ca_rd_en = 0;
    rs_wr_en = 0;
    ca_wr_en = 0;
    dw_valid = 0;
  endtask

  // ------------------------------------------------------------------------
  // One cycle: check what is due, let the grants settle, record expectations
  // and update the reference for the writes performed at the next edge.
  task automatic account();
    int due = int'((cycle + RdLat) % 8);
    int due_rs = int'((cycle + RsLat) % 8);
    int next = int'((cycle + 1) % 8);
    int waits[6];
    logic [1:0] rs_region = RegionRs;

    // Waits, as the requesters see them
    waits = '{
        int'(q_rd_en && !q_rd_gnt),
        int'(k_rd_en && !k_rd_gnt),
        int'(v_rd_en && !v_rd_gnt),
        int'(o_rd_en && !o_rd_gnt && !(o_wr_en && o_wr_bank_port == o_rd_bank)),
        int'(
        n_rd_en
        && !
        n_rd_gnt
        && !(
        o_wr_en && o_wr_bank_port == n_rd_bank
        ) && !(
        o_rd_en && o_rd_bank == n_rd_bank
        )
        ),
        int'(
        dw_valid
        && !
        dw_ready
        && !(
        dw_region
        ==
        RegionQ
        ?
        (q_rd_en && q_rd_buf == dw_buf[0])
        : (
        (k_rd_en && k_rd_slot == dw_buf) || (v_rd_en && v_rd_slot == dw_buf)
        )
        )
        )
    };
    for (int i = 0; i < 6; i++) begin
      wait_now[i] = waits[i] ? wait_now[i] + 1 : 0;
      if (wait_now[i] > wait_max[i]) wait_max[i] = wait_now[i];
    end
    took_q = q_rd_gnt;
    took_k = k_rd_gnt;
    took_v = v_rd_gnt;
    took_o = o_rd_gnt;
    took_n = n_rd_gnt;
    took_dw = dw_valid && dw_ready;

    q_expect[due] = '{valid: 0, data: '0, skip: '0};
    k_expect[due] = '{valid: 0, data: '0, skip: '0};
    v_expect[due] = '{valid: 0, data: '0, skip: '0};
    o_expect[due] = '{valid: 0, data: '0, skip: '0};
    n_expect[due] = '{valid: 0, data: '0, skip: '0};
    ml_expect[due_rs] = '{valid: 0, data: '0, skip: '0};
    st_expect[due_rs] = '{valid: 0, data: '0, skip: '0};
    ca_expect[due_rs] = '{valid: 0, data: '0, skip: '0};
    exp_refused[next] = 0;
    exp_refused_par[next] = o_par_bad || ml_par_bad || ca_par_bad;

    // Reads granted this cycle (banks report at RdLat - 1, the file at RsLat)
    if (q_rd_gnt) begin
      int g = q_rd_addr / 8;
      int c = q_rd_addr % 8;
      q_expect[due].valid = 1;
      for (int i = 0; i < 4; i++) begin
        int state = q_flip[q_rd_buf][q_bank_of(4*g+i, c)][q_rd_addr];
        q_expect[due].data[Word*i+:Word] = q_ref[q_rd_buf][4*g+i][c];
        q_expect[due].skip[i] = state == Broken;
        note_word(due, state);
      end
    end
    if (k_rd_gnt) begin
      k_expect[due].valid = 1;
      for (int i = 0; i < 2; i++) begin
        int state = kv_flip[k_rd_slot][2*k_rd_pair+i];
        k_expect[due].data[Word*i+:Word] = kv_ref[k_rd_slot][2*k_rd_pair+i];
        k_expect[due].skip[i] = state == Broken;
        note_word(due, state);
      end
    end
    if (v_rd_gnt) begin
      v_expect[due].valid = 1;
      for (int i = 0; i < 2; i++) begin
        int state = kv_flip[v_rd_slot][2*v_rd_pair+i];
        v_expect[due].data[Word*i+:Word] = kv_ref[v_rd_slot][2*v_rd_pair+i];
        v_expect[due].skip[i] = state == Broken;
        note_word(due, state);
      end
    end
    if (o_rd_gnt) begin
      o_expect[due].valid = 1;
      o_expect[due].data  = o_ref[o_rd_bank][o_rd_addr];
      for (int i = 0; i < 8; i++) begin
        o_expect[due].skip[i] = o_flip[o_rd_bank][i][o_rd_addr] == Broken;
        note_word(due, o_flip[o_rd_bank][i][o_rd_addr]);
      end
    end
    if (n_rd_gnt) begin
      n_expect[due].valid = 1;
      n_expect[due].data  = n_rd_bank < 3 ? o_ref[n_rd_bank][n_rd_addr] : '0;
      for (int i = 0; i < 8; i++) begin
        n_expect[due].skip[i] = o_flip[n_rd_bank][i][n_rd_addr] == Broken;
        note_word(due, o_flip[n_rd_bank][i][n_rd_addr]);
      end
    end
    if (rs_rd_en) begin
      ml_expect[due_rs] = '{valid: 1, data: {1984'b0, ml_ref[rs_rd_copy][rs_rd_row]}, skip: '0};
      ml_expect[due_rs].skip[0] = ml_flip[rs_rd_copy][rs_rd_row] == Broken;
      note_word(due, ml_flip[rs_rd_copy][rs_rd_row]);
    end
    if (n_rs_en) begin
      st_expect[due_rs] = '{valid: 1, data: {1984'b0, ml_ref[n_rs_copy][n_rs_row]}, skip: '0};
      st_expect[due_rs].skip[0] = ml_flip[n_rs_copy][n_rs_row] == Broken;
      note_word(due, ml_flip[n_rs_copy][n_rs_row]);
    end
    if (ca_rd_en) begin
      ca_expect[due_rs] = '{valid: 1, data: {1984'b0, ca_ref[ca_rd_copy][ca_rd_row]}, skip: '0};
      ca_expect[due_rs].skip[0] = ca_flip[ca_rd_copy][ca_rd_row] == Broken;
      note_word(due, ca_flip[ca_rd_copy][ca_rd_row]);
    end

    // Writes performed at the coming edge, at the place seen at the bank
    // port. With the safety layer a word that lands away from its tag's place
    // reads back as uncorrectable.
    if (dw_valid && dw_ready) begin
      if (dw_region == RegionQ) begin
        int r = dw_addr_port[9:3];
        int c = dw_addr_port[2:0];
        for (int i = 0; i < 2; i++) begin
          int bank = q_bank_of(r, c + i);
          int addr = q_addr_of(r, c + i);
          q_ref[dw_buf[0]][r][c+i] = dw_data[Word*i+:Word];
          q_flip[dw_buf[0]][bank][addr] =
              apply_write_flip(RegionQ, (dw_buf[0] << 10) | (bank << 8) | addr);
          if (RZF_HAS_SAFETY != 0 && dw_addr_flip != 0) q_flip[dw_buf[0]][bank][addr] = Broken;
        end
      end else begin
        for (int i = 0; i < 2; i++) begin
          int w = 2 * dw_addr_port[7:0] + i;
          kv_ref[dw_buf][w]  = dw_data[Word*i+:Word];
          kv_flip[dw_buf][w] = apply_write_flip(RegionKv, (dw_buf << 9) | w);
          if (RZF_HAS_SAFETY != 0 && dw_addr_flip != 0) kv_flip[dw_buf][w] = Broken;
        end
      end
    end
    // Writes land at the place seen at the bank port, and a write whose
    // place fails its parity is refused like one into a committed region
    if (o_wr_en && (refuse_o || o_par_bad)) note_refusal(next, o_wr_bank_port, o_wr_addr_port[7:5]);
    if ((rs_wr_en_port && refuse_ml) || ml_par_bad)
      note_refusal(next, rs_wr_copy, rs_wr_row_port[6:4]);
    if (ca_wr_en && (refuse_ca || ca_par_bad)) note_refusal(next, ca_wr_copy, ca_wr_row_port[6:4]);
    if (o_wr_en && !refuse_o && !o_par_bad) begin
      o_ref[o_wr_bank_port][o_wr_addr_port] = o_wr_data;
      for (int e = 0; e < 8; e++) begin
        o_flip[o_wr_bank_port][e][o_wr_addr_port] =
            apply_write_flip(RegionO, (o_wr_bank_port << 11) | (e << 8) | o_wr_addr_port);
      end
    end
    if (rs_wr_en_port && !refuse_ml && !ml_par_bad) begin
      ml_ref[rs_wr_copy][rs_wr_row_port] = rs_wr_ml;
      ml_flip[rs_wr_copy][rs_wr_row_port] =
          apply_write_flip(rs_region, (rs_wr_copy << 8) | (rs_wr_row_port << 1));
    end
    if (ca_wr_en && !refuse_ca && !ca_par_bad) begin
      ca_ref[ca_wr_copy][ca_wr_row_port] = ca_wr_data;
      ca_flip[ca_wr_copy][ca_wr_row_port] =
          apply_write_flip(rs_region, (ca_wr_copy << 8) | (ca_wr_row_port << 1) | 1);
    end
  endtask

  // Outputs of this cycle against what was expected for it
  task automatic check_outputs();
    int slot = int'(cycle % 8);
    compare("Q read", q_expect[slot], {1024'b0, q_rd_data}, 4);
    compare_q_par(q_expect[slot], q_rd_par);
    compare("K read", k_expect[slot], {1536'b0, k_rd_data}, 2);
    compare("V read", v_expect[slot], {1536'b0, v_rd_data}, 2);
    compare("O read", o_expect[slot], o_rd_data, 8);
    compare("drain read", n_expect[slot], n_rd_data, 8);
    compare64("ML read", ml_expect[slot], rs_rd_ml);
    compare64("state read", st_expect[slot], n_rs_ml);
    compare64("CA read", ca_expect[slot], ca_rd_data);
    q_expect[slot].valid  = 0;
    k_expect[slot].valid  = 0;
    v_expect[slot].valid  = 0;
    o_expect[slot].valid  = 0;
    n_expect[slot].valid  = 0;
    ml_expect[slot].valid = 0;
    st_expect[slot].valid = 0;
    ca_expect[slot].valid = 0;
  endtask

  // The report registered at the edge after the words came out of the banks
  // or the register file
  int report_single_total = 0;
  int report_double_total = 0;

  task automatic check_report();
    int slot = int'(cycle % 8);
    int doubles = exp_double[slot];
    int fixable = exp_fixable[slot];
    report_single_total += spad_err_single;
    report_double_total += int'(spad_err_double);
    checks++;
    if (spad_err_double !== (doubles != 0)) begin
      fail($sformatf("double report %0d with %0d broken words read", spad_err_double, doubles));
    end
    if (single_rule == 0 && spad_err_single != fixable) begin
      fail($sformatf("%0d corrected words reported, %0d expected", spad_err_single, fixable));
    end
    exp_double[slot]  = 0;
    exp_fixable[slot] = 0;
  endtask

  // Arms a correctable flip for a word of the DMA write now waiting
  task automatic maybe_inject();
    if (spad_inj_done) begin
      spad_inj_arm = 0;
      inj_pending  = 0;
    end else if (!spad_inj_arm && !inj_pending && dw_valid) begin
      logic [31:0] mask = mask_of(Fixable, $urandom_range(1, 4), $urandom_range(27));
      if (dw_region == RegionKv) begin
        arm(RegionKv, (dw_buf << 9) | (2 * dw_addr[7:0]) | $urandom_range(1), $urandom_range(8),
            mask, Fixable);
      end else begin
        int r = dw_addr[9:3];
        int c = dw_addr[2:0] + $urandom_range(1);
        arm(RegionQ, (dw_buf[0] << 10) | (q_bank_of(r, c) << 8) | q_addr_of(r, c), $urandom_range(8
            ), mask, Fixable);
      end
    end
  endtask

  // ------------------------------------------------------------------------
  // Scoreboard process: after each falling edge, check what is due and let
  // the sequence below (or the traffic generator) drive; one time unit later
  // record what the grants mean. The sequence changes inputs right at the
  // falling edge, so everything it drives is seen by the accounting.
  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      check_outputs();
      check_report();
      check_refusal();
      if (traffic) drive_traffic();
      if (random_inject) maybe_inject();
      #1;
      account();
    end
  end

  task automatic steps(int n);
    repeat (n) @(negedge clk);
  endtask

  // Granted in the current cycle (valid two time units after the edge)
  task automatic settle();
    #2;
  endtask

  // ------------------------------------------------------------------------
  // Directed accesses (traffic off)
  task automatic arm(logic [1:0] region, int word_address, int group, logic [31:0] mask, int kind);
    spad_inj_arm = 1;
    spad_inj_region = region;
    spad_inj_addr = 16'(word_address);
    spad_inj_group = 5'(group);
    spad_inj_mask = mask;
    inj_pending = 1;
    inj_kind = kind;
    inj_region_ref = region;
    inj_word_ref = word_address;
  endtask

  task automatic disarm();
    spad_inj_arm = 0;
    inj_pending  = 0;
  endtask

  // One request held until it is granted, then dropped. Called right after
  // a falling edge.
  task automatic hold_until_granted(ref logic en, ref logic gnt);
    int guard = 0;
    en = 1;
    settle();
    while (!gnt && guard < 100) begin
      @(negedge clk);
      settle();
      guard++;
    end
    if (!gnt) fail("directed request never granted");
    @(negedge clk);
    en = 0;
  endtask

  // Directed writes: the DMA write waits for its grant, the others are
  // taken in the cycle they are made
  task automatic dma_write(logic [1:0] region, int buf_index, int addr);
    int guard = 0;
    dw_valid = 1;
    dw_region = region;
    dw_buf = 2'(buf_index);
    dw_addr = 11'(addr);
    dw_data = {random_word(), random_word()};
    settle();
    while (!dw_ready && guard < 100) begin
      @(negedge clk);
      settle();
      guard++;
    end
    @(negedge clk);
    dw_valid = 0;
  endtask

  task automatic write_o(int bank, int addr);
    o_wr_bank = 2'(bank);
    o_wr_addr = 8'(addr);
    for (int i = 0; i < 8; i++) o_wr_data[Word*i+:Word] = random_word();
    o_wr_en = 1;
    @(negedge clk);
    o_wr_en = 0;
  endtask

  task automatic write_rs(int half, int copy, int row);
    if (half == 0) begin
      rs_wr_copy = 2'(copy);
      rs_wr_row  = 7'(row);
      rs_wr_ml   = random_pair64();
      rs_wr_en   = 1;
    end else begin
      ca_wr_copy = 2'(copy);
      ca_wr_row  = 7'(row);
      ca_wr_data = random_pair64();
      ca_wr_en   = 1;
    end
    @(negedge clk);
    rs_wr_en = 0;
    ca_wr_en = 0;
  endtask

  // Reports seen since the last clear, for the directed checks
  int seen_single;
  int seen_double;
  int seen_uncorrectable;
  logic [1:0] seen_region;
  logic [15:0] seen_addr;

  always @(posedge clk) begin
    if (rst_n) begin
      if (spad_err_single != 0 || spad_err_double) begin
        seen_region <= spad_err_region;
        seen_addr   <= spad_err_addr;
      end
      seen_single <= seen_single + int'(spad_err_single);
      seen_double <= seen_double + int'(spad_err_double);
      seen_uncorrectable <= seen_uncorrectable + int'(spad_uncorrectable);
    end
  end

  task automatic clear_seen();
    @(negedge clk);
    seen_single = 0;
    seen_double = 0;
    seen_uncorrectable = 0;
  endtask

  task automatic expect_seen(string what, int singles, int doubles, logic [1:0] region,
                             int word_address);
    checks++;
    if (seen_single != singles || seen_double != doubles || seen_uncorrectable != doubles) begin
      fail($sformatf(
           "%s: %0d corrected and %0d uncorrectable reported (%0d raised), expected %0d and %0d",
           what,
           seen_single,
           seen_double,
           seen_uncorrectable,
           singles,
           doubles
           ));
    end else if ((singles || doubles) && (seen_region != region || seen_addr != 16'(word_address))) begin
      fail($sformatf(
           "%s: reported region %0d word %h, expected region %0d word %h",
           what,
           seen_region,
           seen_addr,
           region,
           word_address
           ));
    end
  endtask

  // Masks: one bit, 2 to 4 adjacent bits (four codewords interleaved, so
  // each bit lands in its own codeword) and two bits of one codeword
  function automatic logic [31:0] mask_of(int kind, int width, int offset);
    if (kind == Broken) return (32'h11 << offset);
    return ((32'h1 << width) - 1) << offset;
  endfunction

  task automatic directed_region(logic [1:0] region, int kind, int width);
    int group = $urandom_range(Groups - 1);
    int offset = $urandom_range(32 - 5);
    logic [31:0] mask = mask_of(kind, width, offset);
    string what = $sformatf(
        "region %0d %s x%0d group %0d",
        region,
        kind == Broken ? "double" : "correctable",
        width,
        group
    );
    int word_address;

    case (region)
      RegionQ: begin
        int b = $urandom_range(1);
        int r = $urandom_range(127);
        int c = 2 * $urandom_range(3);
        int bank = q_bank_of(r, c);
        int addr = q_addr_of(r, c);
        word_address = (b << 10) | (bank << 8) | addr;
        arm(region, word_address, group, mask, kind);
        dma_write(RegionQ, b, 8 * r + c);
        steps(2);
        disarm();
        clear_seen();
        q_rd_buf  = 1'(b);
        q_rd_addr = 8'(addr);
        hold_until_granted(q_rd_en, q_rd_gnt);
        steps(6);
        expect_seen({what, " first read"}, kind == Fixable, kind == Broken, region, word_address);
        // A corrected word has been written back in the meantime
        if (kind == Fixable) q_flip[b][bank][addr] = Clean;
        clear_seen();
        hold_until_granted(q_rd_en, q_rd_gnt);
        steps(6);
        expect_seen({what, " second read"}, 0, kind == Broken, region, word_address);
        if (kind == Broken) dma_write(RegionQ, b, 8 * r + c);
      end
      RegionKv: begin
        int s = $urandom_range(3);
        int p = $urandom_range(255);
        int w = 2 * p + $urandom_range(1);
        word_address = (s << 9) | w;
        arm(region, word_address, group, mask, kind);
        dma_write(RegionKv, s, p);
        steps(2);
        disarm();
        clear_seen();
        if ($urandom_range(1)) begin
          k_rd_slot = 2'(s);
          k_rd_pair = 8'(p);
          hold_until_granted(k_rd_en, k_rd_gnt);
        end else begin
          v_rd_slot = 2'(s);
          v_rd_pair = 8'(p);
          hold_until_granted(v_rd_en, v_rd_gnt);
        end
        steps(6);
        expect_seen({what, " first read"}, kind == Fixable, kind == Broken, region, word_address);
        if (kind == Fixable) kv_flip[s][w] = Clean;
        clear_seen();
        k_rd_slot = 2'(s);
        k_rd_pair = 8'(p);
        hold_until_granted(k_rd_en, k_rd_gnt);
        steps(6);
        expect_seen({what, " second read"}, 0, kind == Broken, region, word_address);
        if (kind == Broken) dma_write(RegionKv, s, p);
      end
      RegionO: begin
        int k = $urandom_range(2);
        int a = $urandom_range(255);
        int e = $urandom_range(7);
        word_address = (k << 11) | (e << 8) | a;
        arm(region, word_address, group, mask, kind);
        write_o(k, a);
        steps(2);
        disarm();
        // O words are not written back: both reads report
        for (int pass = 0; pass < 2; pass++) begin
          clear_seen();
          if (pass == 0) begin
            o_rd_bank = 2'(k);
            o_rd_addr = 8'(a);
            hold_until_granted(o_rd_en, o_rd_gnt);
          end else begin
            n_rd_bank = 2'(k);
            n_rd_addr = 8'(a);
            hold_until_granted(n_rd_en, n_rd_gnt);
          end
          steps(6);
          expect_seen({what, pass ? " drain read" : " O read"}, kind == Fixable, kind == Broken,
                      region, word_address);
        end
        write_o(k, a);
      end
      default: begin
        int half = $urandom_range(1);
        int copy = $urandom_range(2);
        int row = $urandom_range(127);
        // The file stores 72 bits, so only groups 0 to 2 exist there
        group = $urandom_range(1);
        word_address = (copy << 8) | (row << 1) | half;
        arm(region, word_address, group, mask, kind);
        write_rs(half, copy, row);
        steps(2);
        disarm();
        clear_seen();
        if (half) begin
          ca_rd_copy = 2'(copy);
          ca_rd_row  = 7'(row);
          ca_rd_en   = 1;
          @(negedge clk);
          ca_rd_en = 0;
        end else if ($urandom_range(1)) begin
          rs_rd_copy = 2'(copy);
          rs_rd_row  = 7'(row);
          rs_rd_en   = 1;
          @(negedge clk);
          rs_rd_en = 0;
        end else begin
          n_rs_copy = 2'(copy);
          n_rs_row  = 7'(row);
          n_rs_en   = 1;
          @(negedge clk);
          n_rs_en = 0;
        end
        steps(6);
        expect_seen({what, " read"}, kind == Fixable, kind == Broken, region, word_address);
        write_rs(half, copy, row);
      end
    endcase
    checks++;
    if (inj_applied == 0) fail({what, ": the injection was never applied"});
    inj_applied = 0;
  endtask

  // Plants a correctable error and waits for the scrubber to report and fix it
  task automatic scrub_plant(logic [1:0] region);
    int word_address;
    int found = 0;
    int limit = 9 * 256 * 8;
    int bank;
    int addr;
    int b;
    int r;
    int c;
    int s;
    int p;
    int k;
    int e;
    logic [31:0] mask = mask_of(Fixable, 1, $urandom_range(31));

    scrub_interval = 0;
    case (region)
      RegionQ: begin
        b = $urandom_range(1);
        r = $urandom_range(127);
        c = 2 * $urandom_range(3);
        bank = q_bank_of(r, c);
        addr = q_addr_of(r, c);
        word_address = (b << 10) | (bank << 8) | addr;
        arm(region, word_address, 0, mask, Fixable);
        dma_write(RegionQ, b, 8 * r + c);
      end
      RegionKv: begin
        s = $urandom_range(3);
        p = $urandom_range(255);
        word_address = (s << 9) | (2 * p + 1);
        arm(region, word_address, 3, mask, Fixable);
        dma_write(RegionKv, s, p);
      end
      default: begin
        k = $urandom_range(2);
        addr = $urandom_range(255);
        e = $urandom_range(7);
        word_address = (k << 11) | (e << 8) | addr;
        arm(region, word_address, 8, mask, Fixable);
        write_o(k, addr);
      end
    endcase
    steps(2);
    disarm();
    clear_seen();
    scrub_interval = 1;
    for (int n = 0; n < limit && !found; n++) begin
      @(negedge clk);
      if (seen_single != 0) found = 1;
    end
    steps(8);
    scrub_interval = 0;
    steps(8);
    checks++;
    if (!found) begin
      fail($sformatf("scrubber never reported the word planted in region %0d", region));
      return;
    end
    expect_seen($sformatf("scrub of region %0d", region), 1, 0, region, word_address);

    // Read it back: clean now
    clear_seen();
    case (region)
      RegionQ: begin
        q_flip[b][bank][addr] = Clean;
        q_rd_buf = 1'(b);
        q_rd_addr = 8'(addr);
        hold_until_granted(q_rd_en, q_rd_gnt);
      end
      RegionKv: begin
        kv_flip[s][2*p+1] = Clean;
        v_rd_slot = 2'(s);
        v_rd_pair = 8'(p);
        hold_until_granted(v_rd_en, v_rd_gnt);
      end
      default: begin
        o_flip[k][e][addr] = Clean;
        o_rd_bank = 2'(k);
        o_rd_addr = 8'(addr);
        hold_until_granted(o_rd_en, o_rd_gnt);
      end
    endcase
    steps(6);
    expect_seen($sformatf("read after scrub of region %0d", region), 0, 0, region, word_address);
  endtask

  // ------------------------------------------------------------------------

  // ------------------------------------------------------------------------
  // Address-qualified check bits, modelled from the column table of the
  // scratchpad page: tag bit k has column ADDR_COLUMN[c][k] in codeword c
  localparam logic [7:0] ADDR_COLUMN[4][11] = '{
      '{8'hb7, 8'hed, 8'h7b, 8'h47, 8'h81, 8'h82, 8'h84, 8'h88, 8'h90, 8'ha0, 8'hc0},
      '{8'h81, 8'ha0, 8'h88, 8'hc0, 8'h47, 8'hb7, 8'h84, 8'h82, 8'h7b, 8'hed, 8'h90},
      '{8'h81, 8'h7b, 8'h47, 8'h82, 8'hc0, 8'h84, 8'ha0, 8'h90, 8'hed, 8'hb7, 8'h88},
      '{8'h47, 8'hc0, 8'hed, 8'ha0, 8'h82, 8'h84, 8'hb7, 8'h7b, 8'h88, 8'h90, 8'h81}
  };

  // Address override of the Q and K/V ECC banks (0 to 15), for the reads below
  logic [15:0] addr_force = '0;
  logic [7:0] addr_forced = '0;
  for (genvar n = 0; n < 16; n++) begin : g_addr_force
    always @(addr_force[n] or addr_forced) begin
      if (addr_force[n]) force u_dut.u_banks.g_ecc[n].u_bank.addr = addr_forced;
      else release u_dut.u_banks.g_ecc[n].u_bank.addr;
    end
  end

  function automatic logic [10:0] q_tag_of(int b, int bank, int addr);
    return 11'((b << 10) | (addr << 2) | bank);
  endfunction

  function automatic logic [10:0] kv_tag_of(int slot, int word);
    if (word < 256 || word >= 384) return '0;
    return 11'((1 << 9) | (slot << 7) | (word % 128));
  endfunction

  // Syndromes of a word written for tag `stored` and read for tag `wanted`:
  // detected when no codeword's syndrome is a stored column and at least one
  // is non-zero
  function automatic bit fold_detected(logic [10:0] wanted, logic [10:0] stored);
    logic [10:0] diff = wanted ^ stored;
    bit any = 0;
    for (int c = 0; c < 4; c++) begin
      logic [7:0] syndrome = '0;
      bit stored_column;
      for (int k = 0; k < 11; k++) if (diff[k]) syndrome ^= ADDR_COLUMN[c][k];
      stored_column = $countones(syndrome) == 1 || $countones(syndrome) == 3;
      for (int k = 0; k < 8; k++) if (syndrome == 8'((8'h1f << k) | (8'h1f >> (8 - k)))) stored_column = 1;
      if (stored_column) return 0;
      if (syndrome != 0) any = 1;
    end
    return any;
  endfunction

  // One Q read whose bank `bank` is sent to address `addr ^ flip` in the
  // request cycle, as a broken address path would. The other banks read
  // normally.
  task automatic wrong_q_read(int b, int addr, int bank, int flip, string what);
    int c = addr % 8;
    int lane = (bank - c) & 3;
    int wrong = addr ^ flip;
    int due;
    logic [10:0] wanted = q_tag_of(b, bank, addr);
    logic [10:0] stored = q_tag_of(b, bank, wrong);
    int wrong_row = 4 * (wrong / 8) + ((bank - wrong) & 3);
    checks++;
    if (!fold_detected(wanted, stored)) begin
      fail($sformatf("%s: the column model does not detect this difference", what));
      return;
    end
    clear_seen();
    q_rd_buf  = 1'(b);
    q_rd_addr = 8'(addr);
    q_rd_en   = 1;
    addr_forced = 8'(wrong);
    addr_force[4*b+bank] = 1;
    settle();
    if (!q_rd_gnt) fail($sformatf("%s: read not granted", what));
    due = int'((cycle + RdLat) % 8);
    if (RZF_HAS_SAFETY != 0) begin
      q_expect[due].skip[lane] = 1;
      exp_double[due] = exp_double[due] + 1;
    end else begin
      q_expect[due].data[Word*lane+:Word] = q_ref[b][wrong_row][wrong%8];
    end
    @(negedge clk);
    addr_force = '0;
    q_rd_en = 0;
    steps(6);
    checks++;
    if (RZF_HAS_SAFETY == 0) begin
      if (seen_double != 0 || seen_single != 0) fail($sformatf("%s: report without the safety layer", what));
    end else if (seen_double != 1 || seen_single != 0) begin
      fail($sformatf("%s: %0d uncorrectable and %0d corrected reported, expected 1 and 0", what,
                     seen_double, seen_single));
    end
  endtask

  // The same for a K read of a bias word, on bank `bank` of the slot
  task automatic wrong_k_read(int slot, int pair, int bank, int flip, string what);
    int wrong = pair ^ flip;
    int due;
    logic [10:0] wanted = kv_tag_of(slot, 2 * pair + bank);
    logic [10:0] stored = kv_tag_of(slot, 2 * wrong + bank);
    checks++;
    if (!fold_detected(wanted, stored)) begin
      fail($sformatf("%s: the column model does not detect this difference", what));
      return;
    end
    clear_seen();
    k_rd_slot = 2'(slot);
    k_rd_pair = 8'(pair);
    k_rd_en   = 1;
    addr_forced = 8'(wrong);
    addr_force[8+2*slot+bank] = 1;
    settle();
    if (!k_rd_gnt) fail($sformatf("%s: read not granted", what));
    due = int'((cycle + RdLat) % 8);
    if (RZF_HAS_SAFETY != 0) begin
      k_expect[due].skip[bank] = 1;
      exp_double[due] = exp_double[due] + 1;
    end else begin
      k_expect[due].data[Word*bank+:Word] = kv_ref[slot][2*wrong+bank];
    end
    @(negedge clk);
    addr_force = '0;
    k_rd_en = 0;
    steps(6);
    checks++;
    if (RZF_HAS_SAFETY == 0) begin
      if (seen_double != 0 || seen_single != 0) fail($sformatf("%s: report without the safety layer", what));
    end else if (seen_double != 1 || seen_single != 0) begin
      fail($sformatf("%s: %0d uncorrectable and %0d corrected reported, expected 1 and 0", what,
                     seen_double, seen_single));
    end
  endtask

  task automatic wrong_address_reads();
    // Fresh, clean words on both sides of every difference used below
    for (int r = 0; r < 128; r++) for (int c = 0; c < 8; c += 2) dma_write(RegionQ, 1, 8 * r + c);
    for (int pair = 128; pair < 192; pair++) dma_write(RegionKv, 2, pair);
    for (int pair = 0; pair < 8; pair++) dma_write(RegionKv, 2, pair);
    steps(5);

    wrong_q_read(1, 8'h2b, 1, 8'h08, "Q, one row bit");
    wrong_q_read(1, 8'h2b, 2, 8'h80, "Q, top row bit");
    wrong_q_read(1, 8'h45, 0, 8'h04, "Q, one chunk bit");
    wrong_q_read(1, 8'h45, 3, 8'h18, "Q, two row bits");
    wrong_q_read(1, 8'h9e, 2, 8'h78, "Q, four row bits");
    wrong_q_read(1, 8'h9e, 1, 8'h24, "Q, a row and a chunk bit");
    wrong_q_read(1, 8'h45, 2, 8'h38, "Q, three row bits");
    wrong_q_read(1, 8'h2b, 0, 8'hf8, "Q, five row bits");
    wrong_q_read(1, 8'h9e, 3, 8'hff, "Q, every address bit");
    wrong_k_read(2, 8'h85, 0, 8'h01, "bias, one word bit");
    wrong_k_read(2, 8'h85, 1, 8'h10, "bias, one sub-block bit");
    wrong_k_read(2, 8'h9a, 0, 8'h0c, "bias, two word bits");
    wrong_k_read(2, 8'h9a, 1, 8'h07, "bias, three word bits");
    wrong_k_read(2, 8'h9a, 0, 8'h1f, "bias, five word bits");
    wrong_k_read(2, 8'h9a, 1, 8'h9a ^ 8'h03, "bias word read from a K word");
  endtask

  // One Q or K read whose address in the read pipeline is flipped in cycle
  // 1 (stage 1), after the RAM took the right one, or a Q read whose address
  // is flipped in cycle 2 (stage 2), after the check. In cycle 1 the word is
  // checked against the flipped address, in cycle 2 the place parity fails,
  // and with the safety layer either makes the read uncorrectable.
  task automatic pipeline_flip_read(bit is_q, int unit, int addr, int flip, int stage, string what);
    int due;
    clear_seen();
    if (is_q) begin
      q_rd_buf  = 1'(unit);
      q_rd_addr = 8'(addr);
      q_rd_en   = 1;
    end else begin
      k_rd_slot = 2'(unit);
      k_rd_pair = 8'(addr);
      k_rd_en   = 1;
    end
    settle();
    if (!(is_q ? q_rd_gnt : k_rd_gnt)) fail($sformatf("%s: read not granted", what));
    due = int'((cycle + RdLat) % 8);
    if (RZF_HAS_SAFETY != 0) begin
      if (is_q) q_expect[due].skip = '1;
      else k_expect[due].skip = '1;
      exp_double[due] = 1;
      exp_fixable[due] = 0;
    end else if (is_q) begin
      // Without the check the rows only come out in the wrong order
      q_expect[due].skip = '1;
    end
    @(posedge clk);
    #1;
    if (stage == 2) begin
      q_rd_en = 0;
      @(posedge clk);
      #1;
      force u_dut.u_rdpath.q_addr_s2 = 8'(addr ^ flip);
    end else if (is_q) begin
      force u_dut.q_addr_s1 = 8'(addr ^ flip);
    end else begin
      force u_dut.k_addr_s1 = 8'(addr ^ flip);
    end
    @(negedge clk);
    q_rd_en = 0;
    k_rd_en = 0;
    #3;
    release u_dut.q_addr_s1;
    release u_dut.u_rdpath.q_addr_s2;
    release u_dut.k_addr_s1;
    steps(6);
    checks++;
    if (RZF_HAS_SAFETY == 0) begin
      if (seen_double != 0 || seen_single != 0) fail($sformatf("%s: report without the safety layer", what));
    end else if (seen_double != 1 || seen_single != 0) begin
      fail($sformatf("%s: %0d uncorrectable and %0d corrected reported, expected 1 and 0", what,
                     seen_double, seen_single));
    end
  endtask

  // A DMA write whose address is flipped between the DMA's register and the
  // bank port while its tag keeps the intended place. The scoreboard lets
  // the pair land at the flipped place, broken with the safety layer, and
  // keeps the old words at the intended place. Both places are then read,
  // and both are written clean again at the end.
  task automatic misplaced_write(logic [1:0] region, int buf_index, int addr, int flip, string what);
    int landing = addr ^ flip;
    int doubles;
    checks++;
    for (int i = 0; i < 2; i++) begin
      logic [10:0] stored;
      logic [10:0] wanted;
      if (region == RegionQ) begin
        int r = addr / 8;
        int c = addr % 8 + i;
        int lr = landing / 8;
        int lc = landing % 8 + i;
        stored = q_tag_of(buf_index, q_bank_of(r, c), q_addr_of(r, c));
        wanted = q_tag_of(buf_index, q_bank_of(lr, lc), q_addr_of(lr, lc));
      end else begin
        stored = kv_tag_of(buf_index, 2 * addr + i);
        wanted = kv_tag_of(buf_index, 2 * landing + i);
      end
      if (!fold_detected(wanted, stored)) begin
        fail($sformatf("%s: the column model does not detect word %0d", what, i));
        return;
      end
    end
    clear_seen();
    dw_addr_flip = 11'(flip);
    dma_write(region, buf_index, addr);
    dw_addr_flip = '0;
    steps(4);
    checks++;
    if (seen_double != 0 || seen_single != 0) fail($sformatf("%s: report on the write", what));

    // The landing place first, then the intended place. Every read that
    // meets a broken word must report it.
    clear_seen();
    doubles = 0;
    for (int i = 0; i < 2; i++) begin
      int place = i == 0 ? landing : addr;
      for (int w = 0; w < (region == RegionQ ? 2 : 1); w++) begin
        bit broken = 0;
        if (region == RegionQ) begin
          int a = q_addr_of(place / 8, place % 8 + w);
          if (i == 1 && q_addr_of(landing / 8, landing % 8 + w) == a) continue;
          for (int bank = 0; bank < 4; bank++) broken |= q_flip[buf_index][bank][a] == Broken;
          q_rd_buf  = 1'(buf_index);
          q_rd_addr = 8'(a);
          hold_until_granted(q_rd_en, q_rd_gnt);
        end else begin
          for (int j = 0; j < 2; j++) broken |= kv_flip[buf_index][2*place+j] == Broken;
          k_rd_slot = 2'(buf_index);
          k_rd_pair = 8'(place);
          hold_until_granted(k_rd_en, k_rd_gnt);
        end
        doubles += int'(broken);
      end
    end
    steps(6);
    checks++;
    if (RZF_HAS_SAFETY != 0 && doubles == 0) fail($sformatf("%s: no broken word read back", what));
    if (seen_double != doubles) begin
      fail($sformatf("%s: %0d uncorrectable reported, expected %0d", what, seen_double, doubles));
    end
    dma_write(region, buf_index, addr);
    dma_write(region, buf_index, landing);
    steps(5);
  endtask

  task automatic address_path_flips();
    pipeline_flip_read(1, 0, 8'h42, 8'h01, 1, "Q read, stage-1 address bit 0");
    pipeline_flip_read(1, 1, 8'h9d, 8'h20, 1, "Q read, stage-1 address bit 5");
    pipeline_flip_read(0, 2, 8'h91, 8'h01, 1, "bias read, stage-1 pair bit 0");
    pipeline_flip_read(1, 0, 8'h63, 8'h02, 2, "Q read, stage-2 address bit 1");
    misplaced_write(RegionQ, 1, 8 * 8'h21 + 2, 11'h008, "Q write, row bit 0");
    misplaced_write(RegionQ, 0, 8 * 8'h50 + 4, 11'h002, "Q write, chunk bit 1");
    misplaced_write(RegionKv, 0, 145, 11'h001, "bias write, pair 145 to 144");
    misplaced_write(RegionKv, 3, 8'h9c, 11'h010, "bias write, one sub-block bit");
  endtask

  // ------------------------------------------------------------------------
  // Write guard under the sequencer's order of commits, writes and drains.
  // Block n drains bank n mod 3 and works in it and in bank (n + 1) mod 3.
  // Slice (t, s) writes the drain bank when n_s - 1 - t is even, and in each
  // tile the sub-blocks with an even n_s go first. A slice writes four O
  // words and its sixteen ML and CA rows, and commits in the first cycle of
  // the next slice, or in a cycle of its own when the next slice belongs to
  // the same sub-block, which then writes in the cycle after the commit.
  localparam int GuardBlocks = 11;
  localparam int GuardWords = 4;

  int guard_tiles[GuardBlocks][8] = '{
      '{3, 3, 3, 3, 3, 3, 3, 3},
      '{3, 3, 3, 3, 3, 3, 3, 3},
      '{1, 2, 3, 4, 5, 6, 7, 8},
      '{1, 2, 3, 4, 1, 2, 3, 4},
      '{0, 0, 0, 5, 0, 0, 0, 0},
      '{2, 1, 0, 3, 0, 0, 0, 0},
      '{0, 0, 0, 0, 0, 0, 0, 0},
      '{3, 2, 3, 3, 3, 3, 3, 3},
      '{4, 4, 4, 4, 4, 4, 4, 4},
      '{0, 0, 0, 0, 0, 0, 0, 0},
      '{0, 0, 0, 0, 0, 0, 0, 0}
  };
  int guard_word[GuardBlocks][8][GuardWords];
  bit guard_final[GuardBlocks][8];
  bit guard_released[GuardBlocks];
  int guard_slices = 0;

  // Commit of the last slice, made at the start of the next one
  bit pend_valid = 0;
  int pend_block;
  int pend_sub;
  int pend_bank;
  bit pend_last;

  // Misdirection of one slice: in cycle `mis_cycle` every write goes to
  // sub-block `mis_sub` (and O bank and copy `mis_bank` unless negative),
  // five cycles later the ML write alone, nine cycles later the CA write
  // alone. `mis_refused` says whether that lands in a committed region.
  int mis_block = -1;
  int mis_tile;
  int mis_of;
  int mis_cycle;
  int mis_sub;
  int mis_bank;
  bit mis_refused;
  int readback_o[$];
  int readback_ml[$];
  int readback_ca[$];

  task automatic drive_commit();
    cmt_valid  = 1;
    cmt_sub    = 3'(pend_sub);
    cmt_wrbank = 2'(pend_bank);
    cmt_last   = pend_last;
  endtask

  task automatic end_commit();
    if (cmt_valid && pend_last) guard_final[pend_block][pend_sub] = 1;
    if (cmt_valid) pend_valid = 0;
    cmt_valid = 0;
    cmt_last  = 0;
  endtask

  task automatic commit_alone();
    drive_commit();
    @(negedge clk);
    end_commit();
  endtask

  task automatic guard_slice(int n, int t, int s);
    int tiles = guard_tiles[n][s];
    int bank = ((tiles - 1 - t) % 2 == 0) ? n % 3 : (n + 1) % 3;
    int need = bank == n % 3 ? n - 3 : n - 2;
    bit misdirect = n == mis_block && t == mis_tile && s == mis_of;
    bit refuse = misdirect && mis_refused && RZF_HAS_SAFETY != 0;
    int wrong_bank = (misdirect && mis_bank >= 0) ? mis_bank : bank;

    // Write bank released by the drains of an earlier block
    if (pend_valid && (pend_sub == s || (need >= 0 && !guard_released[need]))) commit_alone();
    while (need >= 0 && !guard_released[need]) @(negedge clk);

    for (int i = 0; i < 16; i++) begin
      bit ports_wrong[3] = '{0, 0, 0};
      if (pend_valid) drive_commit();
      if (misdirect) begin
        ports_wrong[0] = i == mis_cycle;
        ports_wrong[1] = i == mis_cycle || i == mis_cycle + 5;
        ports_wrong[2] = i == mis_cycle || i == mis_cycle + 9;
      end
      o_wr_en = i < GuardWords;
      if (i < GuardWords) begin
        int g = guard_word[n][s][i];
        o_wr_bank = 2'(ports_wrong[0] ? wrong_bank : bank);
        o_wr_addr = 8'(32 * (ports_wrong[0] ? mis_sub : s) + g);
        for (int k = 0; k < 8; k++) o_wr_data[Word*k+:Word] = random_word();
        refuse_o = ports_wrong[0] && refuse;
        if (ports_wrong[0]) readback_o.push_back(int'({o_wr_bank, o_wr_addr}));
      end
      rs_wr_en   = 1;
      rs_wr_copy = 2'(ports_wrong[1] ? wrong_bank : bank);
      rs_wr_row  = 7'(16 * (ports_wrong[1] ? mis_sub : s) + i);
      rs_wr_ml   = random_pair64();
      refuse_ml  = ports_wrong[1] && refuse;
      if (ports_wrong[1]) readback_ml.push_back(int'({rs_wr_copy, rs_wr_row}));
      ca_wr_en   = 1;
      ca_wr_copy = 2'(ports_wrong[2] ? wrong_bank : bank);
      ca_wr_row  = 7'(16 * (ports_wrong[2] ? mis_sub : s) + i);
      ca_wr_data = random_pair64();
      refuse_ca  = ports_wrong[2] && refuse;
      if (ports_wrong[2]) readback_ca.push_back(int'({ca_wr_copy, ca_wr_row}));
      @(negedge clk);
      end_commit();
      refuse_o  = 0;
      refuse_ml = 0;
      refuse_ca = 0;
    end
    o_wr_en = 0;
    rs_wr_en = 0;
    ca_wr_en = 0;
    guard_slices++;

    pend_valid = 1;
    pend_block = n;
    pend_sub = s;
    pend_bank = bank;
    pend_last = t == tiles - 1;

    // Read back what the misdirected writes left behind
    while (readback_o.size() > 0) begin
      int place = readback_o.pop_front();
      o_rd_bank = 2'(place >> 8);
      o_rd_addr = 8'(place);
      hold_until_granted(o_rd_en, o_rd_gnt);
    end
    while (readback_ml.size() > 0 || readback_ca.size() > 0) begin
      rs_rd_en = readback_ml.size() > 0;
      ca_rd_en = readback_ca.size() > 0;
      if (rs_rd_en) {rs_rd_copy, rs_rd_row} = 9'(readback_ml.pop_front());
      if (ca_rd_en) {ca_rd_copy, ca_rd_row} = 9'(readback_ca.pop_front());
      @(negedge clk);
      rs_rd_en = 0;
      ca_rd_en = 0;
    end
  endtask

  // Sequencer side: blocks, tiles, then the sub-blocks of each tile with an
  // even n_s ahead of those with an odd one
  task automatic guard_issue();
    for (int n = 0; n < GuardBlocks; n++) begin
      int most = 0;
      for (int s = 0; s < 8; s++) if (guard_tiles[n][s] > most) most = guard_tiles[n][s];
      for (int t = 0; t < most; t++) begin
        for (int odd = 0; odd < 2; odd++) begin
          for (int s = 0; s < 8; s++) begin
            if (guard_tiles[n][s] > t && guard_tiles[n][s] % 2 == odd) guard_slice(n, t, s);
          end
        end
      end
    end
    if (pend_valid) commit_alone();
  endtask

  // Normalizer and write DMA side: each sub-block's final words are read
  // from the drain bank once its last slice has committed, and the bank is
  // released 30 to 60 cycles after the block's last drain read
  task automatic guard_drain();
    for (int n = 0; n < GuardBlocks; n++) begin
      int bank = n % 3;
      for (int s = 0; s < 8; s++) begin
        if (guard_tiles[n][s] == 0) continue;
        while (!guard_final[n][s]) @(negedge clk);
        for (int i = 0; i < GuardWords; i++) begin
          n_rd_bank = 2'(bank);
          n_rd_addr = 8'(32 * s + guard_word[n][s][i]);
          hold_until_granted(n_rd_en, n_rd_gnt);
        end
        for (int r = 0; r < 16; r += 5) begin
          n_rs_copy = 2'(bank);
          n_rs_row  = 7'(16 * s + r);
          n_rs_en   = 1;
          @(negedge clk);
          n_rs_en = 0;
        end
      end
      steps($urandom_range(30, 60));
      cmt_bank_release = 1;
      cmt_bank = 2'(bank);
      @(negedge clk);
      cmt_bank_release = 0;
      guard_released[n] = 1;
    end
  endtask

  task automatic guard_sequence();
    int refused_before = refusals_expected;
    guard_slices = 0;
    for (int n = 0; n < GuardBlocks; n++) begin
      guard_released[n] = 0;
      for (int s = 0; s < 8; s++) begin
        guard_final[n][s] = 0;
        for (int i = 0; i < GuardWords; i++) guard_word[n][s][i] = 8 * i + $urandom_range(7);
      end
    end
    guard_tiles[9] = '{$urandom_range(4), $urandom_range(4), $urandom_range(4),
                       $urandom_range(4), $urandom_range(4), $urandom_range(4),
                       $urandom_range(4), $urandom_range(4)};
    guard_tiles[10] = '{$urandom_range(1, 4), $urandom_range(4), $urandom_range(4),
                        $urandom_range(4), $urandom_range(4), $urandom_range(4),
                        $urandom_range(4), $urandom_range(4)};
    fork
      guard_issue();
      guard_drain();
    join
    steps(8);
    if (mis_block < 0) begin
      checks++;
      if (refusals_expected != refused_before) fail("fault-free guard sequence flagged a refusal");
      $display("write guard: %0d slices over %0d blocks without a misdirected write",
               guard_slices, GuardBlocks);
    end
  endtask

  // One misdirected slice in an otherwise fault-free sequence
  task automatic guard_misdirect(int n, int t, int s, int cycle_at, int sub, int bank,
                                 bit refused, string what);
    int flagged = refusals_expected;
    int seen = refusals_seen;
    mis_block = n;
    mis_tile = t;
    mis_of = s;
    mis_cycle = cycle_at;
    mis_sub = sub;
    mis_bank = bank;
    mis_refused = refused;
    guard_sequence();
    mis_block = -1;
    checks++;
    if (refusals_expected - flagged != (refused && RZF_HAS_SAFETY != 0 ? 5 : 0) ||
        refusals_seen - seen != (refused && RZF_HAS_SAFETY != 0 ? 3 : 0)) begin
      fail($sformatf("%s: %0d refusals flagged and %0d reported", what,
                     refusals_expected - flagged, refusals_seen - seen));
    end
  endtask

  // A committed region stays protected until eng_clear, and is free after it.
  // cmt_bank names the same bank without a release, and the writes come a few
  // cycles after the commit, so a release that ignored its strobe would show.
  task automatic guard_clear();
    pend_sub = 2;
    pend_bank = 1;
    pend_last = 1;
    pend_block = 0;
    cmt_bank = 2'd1;
    commit_alone();
    steps(3);
    o_wr_bank = 2'd1;
    o_wr_addr = 8'(32 * 2 + 5);
    o_wr_en = 1;
    rs_wr_copy = 2'd1;
    rs_wr_row = 7'(16 * 2 + 3);
    rs_wr_en = 1;
    refuse_o = RZF_HAS_SAFETY != 0;
    refuse_ml = RZF_HAS_SAFETY != 0;
    @(negedge clk);
    o_wr_en = 0;
    rs_wr_en = 0;
    refuse_o = 0;
    refuse_ml = 0;
    steps(4);
    eng_clear = 1;
    @(negedge clk);
    eng_clear = 0;
    // The sweep zeroes every bank
    for (int b = 0; b < 2; b++)
    for (int r = 0; r < 128; r++) for (int c = 0; c < 8; c++) q_ref[b][r][c] = '0;
    for (int k = 0; k < 4; k++) for (int w = 0; w < 512; w++) kv_ref[k][w] = '0;
    for (int k = 0; k < 3; k++) for (int a = 0; a < 256; a++) o_ref[k][a] = '0;
    for (int b = 0; b < 2; b++)
    for (int j = 0; j < 4; j++) for (int a = 0; a < 256; a++) q_flip[b][j][a] = Clean;
    for (int k = 0; k < 4; k++) for (int w = 0; w < 512; w++) kv_flip[k][w] = Clean;
    for (int k = 0; k < 3; k++)
    for (int e = 0; e < 8; e++) for (int a = 0; a < 256; a++) o_flip[k][e][a] = Clean;
    do @(negedge clk); while (init_busy);
    write_o(1, 32 * 2 + 5);
    write_rs(0, 1, 16 * 2 + 3);
    o_rd_bank = 2'd1;
    o_rd_addr = 8'(32 * 2 + 5);
    hold_until_granted(o_rd_en, o_rd_gnt);
    rs_rd_copy = 2'd1;
    rs_rd_row = 7'(16 * 2 + 3);
    rs_rd_en = 1;
    @(negedge clk);
    rs_rd_en = 0;
    steps(6);
  endtask

  // Misdirections: sub-block 5 sent to sub-block 1 after (1, 1) has
  // committed into the same bank, sub-block 2 sent there in the cycle of
  // that commit, the first slice of block 2 sent to the bank of block 1
  // still awaiting its drain, and sub-block 5 sent to the working copy of
  // sub-block 1, which is not protected
  task automatic guard_tests();
    guard_sequence();
    guard_misdirect(1, 1, 5, 2, 1, -1, 1, "sub-block 5 written as 1");
    guard_misdirect(1, 1, 2, 0, 1, -1, 1, "sub-block 2 written as 1 in the commit cycle");
    guard_misdirect(2, 0, 1, 1, 1, 1, 1, "block 2 written into the bank awaiting its drain");
    guard_misdirect(7, 0, 5, 2, 1, -1, 0, "sub-block 5 written into the working copy of 1");
    guard_clear();
  endtask

  // Place parity. Each write below has one or more bits of its place flipped
  // between the compared source and the bank port; every place touched is
  // read back afterwards. A flipped word bit of an O write and a two-bit
  // flip pass the parity and are performed elsewhere.
  task automatic read_o(int bank, int addr);
    o_rd_bank = 2'(bank);
    o_rd_addr = 8'(addr);
    hold_until_granted(o_rd_en, o_rd_gnt);
  endtask

  task automatic read_rs(int half, int copy, int row);
    if (half == 0) begin
      rs_rd_copy = 2'(copy);
      rs_rd_row  = 7'(row);
      rs_rd_en   = 1;
    end else begin
      ca_rd_copy = 2'(copy);
      ca_rd_row  = 7'(row);
      ca_rd_en   = 1;
    end
    @(negedge clk);
    rs_rd_en = 0;
    ca_rd_en = 0;
  endtask

  task automatic parity_tests();
    int flagged = refusals_expected;
    int seen = parity_reports;
    int expected = 0;

    // O writes: a sub-block bit, a bank bit, a word bit, two sub-block bits
    o_addr_flip = 8'h20;
    write_o(2, 32 * 3 + 7);
    o_addr_flip = '0;
    expected++;
    o_bank_flip = 2'd2;
    write_o(0, 32 * 6 + 1);
    o_bank_flip = '0;
    expected++;
    o_addr_flip = 8'h01;
    write_o(1, 32 * 4 + 2);
    o_addr_flip = 8'h60;
    write_o(1, 32 * 0 + 9);
    o_addr_flip = '0;

    // ML writes: a row bit, a sub-block bit, an enable raised and one dropped
    rs_row_flip = 7'h01;
    write_rs(0, 1, 16 * 4 + 3);
    rs_row_flip = 7'h40;
    write_rs(0, 2, 16 * 1 + 8);
    rs_row_flip = '0;
    rs_wr_copy = 2'd2;
    rs_wr_row = 7'(16 * 6 + 5);
    rs_wr_ml = random_pair64();
    rs_en_flip = 1;
    @(negedge clk);
    rs_en_flip = 1;
    write_rs(0, 0, 16 * 7 + 1);
    rs_en_flip = 0;
    expected += 4;

    // CA write with a sub-block bit
    ca_row_flip = 7'h10;
    write_rs(1, 1, 16 * 2 + 4);
    ca_row_flip = '0;
    expected++;

    // O and ML writes together, reported once with the O place
    o_wr_bank = 2'd0;
    o_wr_addr = 8'(32 * 1 + 3);
    for (int i = 0; i < 8; i++) o_wr_data[Word*i+:Word] = random_word();
    o_wr_en = 1;
    rs_wr_copy = 2'd0;
    rs_wr_row = 7'(16 * 3 + 3);
    rs_wr_ml = random_pair64();
    rs_wr_en = 1;
    o_addr_flip = 8'h80;
    rs_row_flip = 7'h02;
    @(negedge clk);
    o_wr_en = 0;
    rs_wr_en = 0;
    o_addr_flip = '0;
    rs_row_flip = '0;
    expected++;
    steps(4);

    read_o(2, 32 * 3 + 7);
    read_o(2, 32 * 2 + 7);
    read_o(0, 32 * 6 + 1);
    read_o(2, 32 * 6 + 1);
    read_o(1, 32 * 4 + 2);
    read_o(1, 32 * 4 + 3);
    read_o(1, 32 * 0 + 9);
    read_o(1, 32 * 3 + 9);
    read_o(0, 32 * 1 + 3);
    read_o(0, 32 * 5 + 3);
    read_rs(0, 1, 16 * 4 + 3);
    read_rs(0, 1, 16 * 4 + 2);
    read_rs(0, 2, 16 * 1 + 8);
    read_rs(0, 2, 16 * 5 + 8);
    read_rs(0, 2, 16 * 6 + 5);
    read_rs(0, 0, 16 * 7 + 1);
    read_rs(1, 1, 16 * 2 + 4);
    read_rs(1, 1, 16 * 3 + 4);
    read_rs(0, 0, 16 * 3 + 3);
    read_rs(0, 0, 16 * 3 + 1);
    steps(6);

    checks++;
    if (parity_reports - seen != (RZF_HAS_SAFETY != 0 ? expected : 0) ||
        refusals_expected - flagged != (RZF_HAS_SAFETY != 0 ? expected + 1 : 0)) begin
      fail($sformatf("place parity: %0d parity reports and %0d refusals flagged", parity_reports - seen,
                     refusals_expected - flagged));
    end
    $display("place parity: %0d flipped writes reported", parity_reports - seen);
  endtask

  initial begin
    int directed;

    directed = 0;
    // Reset falls after time 0 so that every flop sees it
    #1 rst_n = 1'b0;
    for (int b = 0; b < 2; b++)
    for (int r = 0; r < 128; r++) for (int c = 0; c < 8; c++) q_ref[b][r][c] = '0;
    for (int s = 0; s < 4; s++) for (int w = 0; w < 512; w++) kv_ref[s][w] = '0;
    for (int k = 0; k < 3; k++) for (int a = 0; a < 256; a++) o_ref[k][a] = '0;
    for (int b = 0; b < 2; b++)
    for (int j = 0; j < 4; j++) for (int a = 0; a < 256; a++) q_flip[b][j][a] = Clean;
    for (int s = 0; s < 4; s++) for (int w = 0; w < 512; w++) kv_flip[s][w] = Clean;
    for (int k = 0; k < 3; k++)
    for (int e = 0; e < 8; e++) for (int a = 0; a < 256; a++) o_flip[k][e][a] = Clean;
    for (int i = 0; i < 8; i++) begin
      exp_fixable[i] = 0;
      exp_double[i] = 0;
      q_expect[i].valid = 0;
      k_expect[i].valid = 0;
      v_expect[i].valid = 0;
      o_expect[i].valid = 0;
      n_expect[i].valid = 0;
      ml_expect[i].valid = 0;
      st_expect[i].valid = 0;
      ca_expect[i].valid = 0;
    end
    for (int i = 0; i < 6; i++) begin
      wait_now[i] = 0;
      wait_max[i] = 0;
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    do @(negedge clk); while (init_busy);

    // The row-state file is not swept: give every row a value first
    for (int copy = 0; copy < 3; copy++) begin
      for (int row = 0; row < 128; row++) begin
        rs_wr_en   = 1;
        rs_wr_copy = 2'(copy);
        rs_wr_row  = 7'(row);
        rs_wr_ml   = random_pair64();
        ca_wr_en   = 1;
        ca_wr_copy = 2'(copy);
        ca_wr_row  = 7'(row);
        ca_wr_data = random_pair64();
        @(negedge clk);
        ml_flip[copy][row] = Clean;
        ca_flip[copy][row] = Clean;
      end
    end
    rs_wr_en = 0;
    ca_wr_en = 0;
    @(negedge clk);

    // Full-rate traffic, then with the scrubber at its fastest
    traffic = 1;
    steps(20000);
    scrub_interval = 1;
    steps(20000);
    quiet();
    scrub_interval = 0;
    steps(10);

    // Directed injections in every region
    foreach (wait_now[i]) wait_now[i] = 0;
    // Row-state words are single codewords, so only one flip is correctable there
    for (int region = 0; region < 4; region++) begin
      for (int width = 1; width <= (region == RegionRs ? 1 : 4); width++) begin
        directed_region(2'(region), Fixable, width);
        directed++;
      end
      directed_region(2'(region), Broken, 2);
      directed++;
    end
    single_rule = 1;
    for (int region = 0; region < 3; region++) scrub_plant(2'(region));
    single_rule = 0;

    // Reads at a wrong address
    wrong_address_reads();
    address_path_flips();

    // Traffic with correctable injections and the scrubber on, data only
    single_rule = 1;
    traffic = 1;
    random_inject = 1;
    scrub_interval = 3;
    steps(8000);
    random_inject = 0;
    quiet();
    spad_inj_arm = 0;
    inj_pending  = 0;
    steps(20);

    // Write guard and place parity
    guard_tests();
    parity_tests();

    foreach (wait_max[i])
    $display("longest wait of the %s requester: %0d cycles", wait_name[i], wait_max[i]);
    $display("%0d directed injections, %0d corrected and %0d uncorrectable words reported in total",
             directed, report_single_total, report_double_total);
    $display("%0d writes refused as expected, %0d refusal reports, %0d for place parity",
             refusals_expected, refusals_seen, parity_reports);
    if (errors == 0 && checks > 0) begin
      $display("PASS spad_traffic: %0d checks", checks);
    end else begin
      $display("FAIL spad_traffic: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

endmodule
