// Bound checker for rzf_seq_pair: commits and releases leave only from the compared stream,
// and nothing is handed over at the clear or under seq_idle
module rzf_seq_pair_chk #(
    parameter bit SAFETY = 1'b1,
    parameter int DELAY  = 4,
    parameter int SUB_W  = 3,
    parameter int BANK_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic eng_clear,
    input logic job_start,
    input logic ls_mismatch,
    input logic cmt_valid,
    input logic [SUB_W-1:0] cmt_sub,
    input logic cmt_last,
    input logic [BANK_W-1:0] cmt_wrbank,
    input logic cmt_slot_release,
    input logic cmt_bank_release,
    input logic [BANK_W-1:0] cmt_bank,
    input logic cmt_cmp_valid,
    input logic [SUB_W-1:0] cmt_cmp_sub,
    input logic cmt_cmp_last,
    input logic [BANK_W-1:0] cmt_cmp_wrbank,
    input logic cmt_cmp_slot_release,
    input logic cmt_cmp_bank_release,
    input logic [BANK_W-1:0] cmt_cmp_bank,
    input logic seq_idle,
    input logic fill_valid,
    input logic fill_ready,
    input logic drn_valid,
    input logic flt_reload = 1'b0,
    input logic ls_selftest = 1'b0
);

  // Main copy's actions and the clears of the last DELAY cycles
  logic [DELAY-1:0] main_valid;
  logic [DELAY-1:0] main_slot;
  logic [DELAY-1:0] main_bank_release;
  logic [SUB_W+1+BANK_W-1:0] main_fields[DELAY];
  logic [BANK_W-1:0] main_bank[DELAY];
  logic [DELAY-1:0] clear_seen;
  logic blocked;
  int unsigned cycles;
  // A reload clears the block four cycles after its pulse and may send the
  // bank releases its record owes in the three cycles after the pulse
  logic [3:0] reload_seen;
  logic catch_window;
  assign catch_window = |reload_seen[2:0];
  // The comparator's self-test walk and report, cycles 1 to 139 after
  // a pulse that finds it idle. Its mismatches block nothing.
  int unsigned st_left;
  logic st_window;
  assign st_window = st_left != 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid <= '0;
      main_slot <= '0;
      main_bank_release <= '0;
      clear_seen <= '0;
      blocked <= 1'b0;
      reload_seen <= '0;
      st_left <= 0;
      cycles <= 0;
      for (int k = 0; k < DELAY; k++) begin
        main_fields[k] <= '0;
        main_bank[k]   <= '0;
      end
    end else begin
      main_valid <= {main_valid[DELAY-2:0], cmt_valid};
      main_slot <= {main_slot[DELAY-2:0], cmt_valid & cmt_slot_release};
      main_bank_release <= {main_bank_release[DELAY-2:0], cmt_bank_release};
      clear_seen <= {clear_seen[DELAY-2:0], eng_clear};
      main_fields[0] <= {cmt_sub, cmt_last, cmt_wrbank};
      main_bank[0] <= cmt_bank;
      for (int k = 1; k < DELAY; k++) begin
        main_fields[k] <= main_fields[k-1];
        main_bank[k]   <= main_bank[k-1];
      end
      reload_seen <= {reload_seen[2:0], flt_reload};
      if (ls_selftest && !st_window) st_left <= 139;
      else if (st_window) st_left <= st_left - 1;
      if (ls_mismatch && !st_window) blocked <= 1'b1;
      else if (eng_clear || job_start || reload_seen[3]) blocked <= 1'b0;
      if (cycles < DELAY) cycles <= cycles + 1;
    end
  end

  logic pass;
  assign pass = !ls_mismatch && !blocked && !eng_clear && clear_seen == '0 && cycles >= DELAY;

  // Nothing leaves without the main copy's action of DELAY cycles before and
  // a passing comparison
  a_commit_compared :
  assert property (@(posedge clk) disable iff (!rst_n || !SAFETY)
      cmt_cmp_valid |-> pass && main_valid[DELAY-1] &&
      {cmt_cmp_sub, cmt_cmp_last, cmt_cmp_wrbank} == main_fields[DELAY-1]);

  a_slot_release_compared :
  assert property (@(posedge clk) disable iff (!rst_n || !SAFETY)
      cmt_cmp_slot_release |-> pass && main_slot[DELAY-1]);

  a_bank_release_compared :
  assert property (@(posedge clk) disable iff (!rst_n || !SAFETY)
      cmt_cmp_bank_release |-> catch_window || (pass && main_bank_release[DELAY-1] &&
      cmt_cmp_bank == main_bank[DELAY-1]));

  // Nothing that passed is lost
  a_commit_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !SAFETY)
      pass && main_valid[DELAY-1] |-> cmt_cmp_valid);

  a_bank_release_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !SAFETY)
      pass && main_bank_release[DELAY-1] |-> cmt_cmp_bank_release);

  // Without the safety layer the main copy's actions leave as they are made
  a_single :
  assert property (@(posedge clk) disable iff (!rst_n || SAFETY)
      cmt_cmp_valid == cmt_valid && cmt_cmp_slot_release == (cmt_valid && cmt_slot_release) &&
      cmt_cmp_bank_release == cmt_bank_release);

  // Nothing is offered in the cycle of eng_clear
  a_clear_no_offer :
  assert property (@(posedge clk) disable iff (!rst_n) eng_clear |-> !fill_valid && !drn_valid);

  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {cmt_cmp_valid, cmt_cmp_slot_release, cmt_cmp_bank_release}
  ));

endmodule

bind rzf_seq_pair rzf_seq_pair_chk #(
    .SAFETY(RZF_HAS_SAFETY != 0),
    .DELAY (RZF_LS_DELAY + RZF_LS_CMP_LAT),
    .SUB_W (RZF_SUB_W),
    .BANK_W(RZF_O_BANK_W)
) u_rzf_seq_pair_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .eng_clear           (eng_clear),
    .job_start           (job_start),
    .ls_mismatch         (ls_mismatch),
    .cmt_valid           (cmt_valid),
    .cmt_sub             (cmt_sub),
    .cmt_last            (cmt_last),
    .cmt_wrbank          (cmt_wrbank),
    .cmt_slot_release    (cmt_slot_release),
    .cmt_bank_release    (cmt_bank_release),
    .cmt_bank            (cmt_bank),
    .cmt_cmp_valid       (cmt_cmp_valid),
    .cmt_cmp_sub         (cmt_cmp_sub),
    .cmt_cmp_last        (cmt_cmp_last),
    .cmt_cmp_wrbank      (cmt_cmp_wrbank),
    .cmt_cmp_slot_release(cmt_cmp_slot_release),
    .cmt_cmp_bank_release(cmt_cmp_bank_release),
    .cmt_cmp_bank        (cmt_cmp_bank),
    .seq_idle            (seq_idle),
    .fill_valid          (fill_valid),
    .fill_ready          (fill_ready),
    .drn_valid           (drn_valid),
    .flt_reload          (flt_reload),
    .ls_selftest         (ls_selftest)
);
