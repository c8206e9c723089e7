// Bound checker for a release queue of the sequencer pair: fills and drains leave only after a
// passing comparison of the cycle they were made in, each exactly once and in order
module rzf_ls_release_chk #(
    parameter bit SAFETY = 1'b1,
    parameter int DELAY  = 4,
    parameter int WIDTH  = 8
) (
    input logic clk,
    input logic rst_n,
    input logic eng_clear,
    input logic job_start,
    input logic ls_mismatch,
    input logic in_valid,
    input logic in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic out_valid,
    input logic out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic flt_reload = 1'b0,
    input logic rel_error = 1'b0,
    input logic ls_selftest = 1'b0
);

  // Commands the main copy handed over, with the cycle each was made in
  logic [WIDTH-1:0] held_data[$];
  longint held_made[$];
  bit held_passed[$];
  bit blocked;
  logic [3:0] reload_seen;
  // The comparator's self-test walk and report, cycles 1 to 139 after
  // a pulse that finds it idle
  int unsigned st_left;
  longint cycles;
  longint offered;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_data.delete();
      held_made.delete();
      held_passed.delete();
      blocked <= 1'b0;
      reload_seen <= '0;
      st_left <= 0;
      cycles <= 0;
      offered <= 0;
    end else if (SAFETY) begin
      bit pass;
      bit dropped;
      bit expect_offer;
      pass = !ls_mismatch && !blocked;
      dropped = 1'b0;

      // Verdict of the command made DELAY cycles ago
      for (int k = 0; k < held_made.size(); k++) begin
        if (!dropped && !held_passed[k] && held_made[k] + longint'(DELAY) == cycles) begin
          if (pass) begin
            held_passed[k] = 1'b1;
          end else begin
            dropped = 1'b1;
            while (held_made.size() > k) begin
              void'(held_data.pop_back());
              void'(held_made.pop_back());
              void'(held_passed.pop_back());
            end
          end
        end
      end
      expect_offer = held_made.size() > 0 && held_passed[0];

      // Nothing leaves without its passing comparison, or out of order
      a_release_compared :
      assert (!out_valid || (expect_offer && out_data == held_data[0]))
      else $error("command offered without a passing comparison of its cycle, or out of order");

      // The fault manager's holds keep the main copy from handing over
      // anything whose verdict would fall between the reload pulse and the
      // end of the reload, where a failing one would drop the reloaded
      // copy's first commands with it
      a_release_reload_quiet :
      assert (!flt_reload || (!(in_valid && in_ready) &&
          (held_made.size() == 0 || held_passed[held_made.size()-1])))
      else $error("command handed over in the four cycles before a reload or in its cycle");

      // The walk's differences hide real ones, so the pair hands over
      // nothing while it runs
      a_release_walk_quiet :
      assert (st_left == 0 || !(in_valid && in_ready))
      else $error("command handed over during the comparator's self-test");

      // Everything that passed is offered
      a_release_kept :
      assert (!expect_offer || out_valid || rel_error || eng_clear)
      else $error("command that passed its comparison not offered");

      // Nothing is offered in the cycle of a clear
      a_release_clear_quiet :
      assert (!(eng_clear && out_valid))
      else $error("command offered in the cycle of eng_clear");

      // The main copy waits only on a consumer that stalls
      a_release_room :
      assert (in_ready || held_made.size() > DELAY)
      else $error("main copy held back with %0d commands queued", held_made.size());

      if (expect_offer && out_valid && out_ready) begin
        void'(held_data.pop_front());
        void'(held_made.pop_front());
        void'(held_passed.pop_front());
        offered <= offered + 1;
      end
      // A check that fails keeps only the command held on offer
      if (eng_clear || (rel_error && !(expect_offer && out_valid && !out_ready))) begin
        held_data.delete();
        held_made.delete();
        held_passed.delete();
      end else if (rel_error) begin
        while (held_made.size() > 1) begin
          void'(held_data.pop_back());
          void'(held_made.pop_back());
          void'(held_passed.pop_back());
        end
      end else if (in_valid && in_ready && !dropped) begin
        held_data.push_back(in_data);
        held_made.push_back(cycles);
        held_passed.push_back(1'b0);
      end
      reload_seen <= {reload_seen[2:0], flt_reload};
      if (ls_selftest && st_left == 0) st_left <= 139;
      else if (st_left != 0) st_left <= st_left - 1;
      if (ls_mismatch && st_left == 0) blocked <= 1'b1;
      else if (eng_clear || job_start || reload_seen[3]) blocked <= 1'b0;
      cycles <= cycles + 1;
    end
  end

  // An offer is withdrawn only by a clear, whatever the queue's checks find
  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n || !SAFETY)
      out_valid && !out_ready |=> out_valid || eng_clear);

  a_release_held_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !SAFETY)
      out_valid && !out_ready && !eng_clear |=> eng_clear || $stable(
      out_data
  ));

  // Without the safety layer the commands leave as they are made, except
  // that nothing is offered or taken in a cycle of eng_clear
  a_single :
  assert property (@(posedge clk) disable iff (!rst_n || SAFETY)
      out_valid == (in_valid && !eng_clear) && in_ready == (out_ready && !eng_clear) &&
      (!out_valid || out_data == in_data));

  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({out_valid, in_ready}));

endmodule

bind rzf_seq_pair rzf_ls_release_chk #(
    .SAFETY(RZF_HAS_SAFETY != 0),
    .DELAY(RZF_LS_DELAY + RZF_LS_CMP_LAT),
    .WIDTH (SEQ_FILL_KIND_W + SEQ_FILL_BUF_W + RZF_HEAD_W + RZF_POS_W + SEQ_FILL_TILE_W + SEQ_EPOCH_W)
) u_rzf_fill_release_chk (
    .clk(clk),
    .rst_n(rst_n),
    .eng_clear(eng_clear),
    .job_start(job_start),
    .ls_mismatch(ls_mismatch),
    .in_valid(main_fill_valid),
    .in_ready(main_fill_ready),
    .in_data({
      main_fill_kind,
      main_fill_buf,
      main_fill_kv_head,
      main_fill_block,
      main_fill_tile,
      main_fill_epoch
    }),
    .out_valid(fill_valid),
    .out_ready(fill_ready),
    .out_data({fill_kind, fill_buf, fill_kv_head, fill_block, fill_tile, fill_epoch}),
    .flt_reload(flt_reload),
    .rel_error(fill_rel_error),
    .ls_selftest(ls_selftest)
);

bind rzf_seq_pair rzf_ls_release_chk #(
    .SAFETY(RZF_HAS_SAFETY != 0),
    .DELAY (RZF_LS_DELAY + RZF_LS_CMP_LAT),
    .WIDTH (RZF_O_BANK_W + RZF_SUB_W + RZF_HEAD_W + RZF_POS_W + SEQ_ROWS_W + 2)
) u_rzf_drn_release_chk (
    .clk(clk),
    .rst_n(rst_n),
    .eng_clear(eng_clear),
    .job_start(job_start),
    .ls_mismatch(ls_mismatch),
    .in_valid(main_drn_valid),
    .in_ready(main_drn_ready),
    .in_data({
      main_drn_bank,
      main_drn_sub,
      main_drn_head,
      main_drn_row_pos,
      main_drn_rows,
      main_drn_empty,
      main_drn_block_last
    }),
    .out_valid(drn_valid),
    .out_ready(drn_ready),
    .out_data({drn_bank, drn_sub, drn_head, drn_row_pos, drn_rows, drn_empty, drn_block_last}),
    .flt_reload(flt_reload),
    .rel_error(drn_rel_error),
    .ls_selftest(ls_selftest)
);
