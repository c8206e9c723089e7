// Mutant row 29 against the replay unit as written: pass_kt_live set instead
// of cleared by eng_clear. Both copies take the same inputs, and the proof
// script ties the eng_clear value of that flop in u_mutant to 1 after
// elaboration.
module rzf_formal_replay_kt (
    clk,
    rst_n,
    job_start,
    eng_clear,
    flt_hold,
    flt_flush,
    flt_replay,
    flt_reload,
    seq_slc_valid,
    seq_slc_cmd,
    seq_slc_entry,
    seq_slc_tile_end,
    seq_slc_block_end,
    seq_ktile_valid,
    seq_ktile_slot,
    seq_ktile_opset,
    seq_vtile_valid,
    seq_vtile_slot,
    seq_vtile_opset,
    slc_ready,
    ktile_ready,
    vtile_ready,
    cmt_replay_valid,
    cmt_replay_cmd,
    cmt_replay_entry,
    cmt_replay_tile_end,
    cmt_replay_block_end
);
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_params.vh"
  `include "rzf_seq.vh"
  `include "rzf_commit.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire job_start;
  input wire eng_clear;
  input wire flt_hold;
  input wire flt_flush;
  input wire flt_replay;
  input wire flt_reload;
  input wire seq_slc_valid;
  input wire [RZF_CMD_W-1:0] seq_slc_cmd;
  input wire [CMT_ENTRY_W-1:0] seq_slc_entry;
  input wire seq_slc_tile_end;
  input wire seq_slc_block_end;
  input wire seq_ktile_valid;
  input wire [RZF_SLOT_W-1:0] seq_ktile_slot;
  input wire seq_ktile_opset;
  input wire seq_vtile_valid;
  input wire [RZF_SLOT_W-1:0] seq_vtile_slot;
  input wire seq_vtile_opset;
  input wire slc_ready;
  input wire ktile_ready;
  input wire vtile_ready;
  input wire cmt_replay_valid;
  input wire [RZF_CMD_W-1:0] cmt_replay_cmd;
  input wire [CMT_ENTRY_W-1:0] cmt_replay_entry;
  input wire cmt_replay_tile_end;
  input wire cmt_replay_block_end;

  // Reset in the first cycle
  reg first_cycle = 1'b1;
  always @(posedge clk) first_cycle <= 1'b0;
  always @(*) if (first_cycle) assume (!rst_n);

  // The sequencer clears its K tile command on eng_clear, so none is offered
  // in the next cycle (the proof seq_ktile_clear shows it for rzf_seq_issue)
  reg clear_seen = 1'b0;
  always @(posedge clk) clear_seen <= eng_clear;
  always @(*) if (clear_seen) assume (!seq_ktile_valid);

  // Outputs of the replay unit as written
  wire gold_rp_done;
  wire gold_seq_slc_ready;
  wire gold_seq_ktile_ready;
  wire gold_seq_vtile_ready;
  wire gold_slc_valid;
  wire [RZF_CMD_W-1:0] gold_slc_cmd;
  wire [CMT_ENTRY_W-1:0] gold_slc_entry;
  wire gold_slc_tile_end;
  wire gold_slc_block_end;
  wire gold_ktile_valid;
  wire [RZF_SLOT_W-1:0] gold_ktile_slot;
  wire gold_ktile_opset;
  wire gold_vtile_valid;
  wire [RZF_SLOT_W-1:0] gold_vtile_slot;
  wire gold_vtile_opset;

  // Outputs of the mutant
  wire mutant_rp_done;
  wire mutant_seq_slc_ready;
  wire mutant_seq_ktile_ready;
  wire mutant_seq_vtile_ready;
  wire mutant_slc_valid;
  wire [RZF_CMD_W-1:0] mutant_slc_cmd;
  wire [CMT_ENTRY_W-1:0] mutant_slc_entry;
  wire mutant_slc_tile_end;
  wire mutant_slc_block_end;
  wire mutant_ktile_valid;
  wire [RZF_SLOT_W-1:0] mutant_ktile_slot;
  wire mutant_ktile_opset;
  wire mutant_vtile_valid;
  wire [RZF_SLOT_W-1:0] mutant_vtile_slot;
  wire mutant_vtile_opset;

  rzf_replay u_gold (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_start           (job_start),
      .eng_clear           (eng_clear),
      .flt_hold            (flt_hold),
      .flt_flush           (flt_flush),
      .flt_replay          (flt_replay),
      .flt_reload          (flt_reload),
      .rp_done             (gold_rp_done),
      .seq_slc_valid       (seq_slc_valid),
      .seq_slc_ready       (gold_seq_slc_ready),
      .seq_slc_cmd         (seq_slc_cmd),
      .seq_slc_entry       (seq_slc_entry),
      .seq_slc_tile_end    (seq_slc_tile_end),
      .seq_slc_block_end   (seq_slc_block_end),
      .seq_ktile_valid     (seq_ktile_valid),
      .seq_ktile_ready     (gold_seq_ktile_ready),
      .seq_ktile_slot      (seq_ktile_slot),
      .seq_ktile_opset     (seq_ktile_opset),
      .seq_vtile_valid     (seq_vtile_valid),
      .seq_vtile_ready     (gold_seq_vtile_ready),
      .seq_vtile_slot      (seq_vtile_slot),
      .seq_vtile_opset     (seq_vtile_opset),
      .slc_valid           (gold_slc_valid),
      .slc_ready           (slc_ready),
      .slc_cmd             (gold_slc_cmd),
      .slc_entry           (gold_slc_entry),
      .slc_tile_end        (gold_slc_tile_end),
      .slc_block_end       (gold_slc_block_end),
      .ktile_valid         (gold_ktile_valid),
      .ktile_ready         (ktile_ready),
      .ktile_slot          (gold_ktile_slot),
      .ktile_opset         (gold_ktile_opset),
      .vtile_valid         (gold_vtile_valid),
      .vtile_ready         (vtile_ready),
      .vtile_slot          (gold_vtile_slot),
      .vtile_opset         (gold_vtile_opset),
      .cmt_replay_valid    (cmt_replay_valid),
      .cmt_replay_cmd      (cmt_replay_cmd),
      .cmt_replay_entry    (cmt_replay_entry),
      .cmt_replay_tile_end (cmt_replay_tile_end),
      .cmt_replay_block_end(cmt_replay_block_end)
  );

  rzf_replay u_mutant (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_start           (job_start),
      .eng_clear           (eng_clear),
      .flt_hold            (flt_hold),
      .flt_flush           (flt_flush),
      .flt_replay          (flt_replay),
      .flt_reload          (flt_reload),
      .rp_done             (mutant_rp_done),
      .seq_slc_valid       (seq_slc_valid),
      .seq_slc_ready       (mutant_seq_slc_ready),
      .seq_slc_cmd         (seq_slc_cmd),
      .seq_slc_entry       (seq_slc_entry),
      .seq_slc_tile_end    (seq_slc_tile_end),
      .seq_slc_block_end   (seq_slc_block_end),
      .seq_ktile_valid     (seq_ktile_valid),
      .seq_ktile_ready     (mutant_seq_ktile_ready),
      .seq_ktile_slot      (seq_ktile_slot),
      .seq_ktile_opset     (seq_ktile_opset),
      .seq_vtile_valid     (seq_vtile_valid),
      .seq_vtile_ready     (mutant_seq_vtile_ready),
      .seq_vtile_slot      (seq_vtile_slot),
      .seq_vtile_opset     (seq_vtile_opset),
      .slc_valid           (mutant_slc_valid),
      .slc_ready           (slc_ready),
      .slc_cmd             (mutant_slc_cmd),
      .slc_entry           (mutant_slc_entry),
      .slc_tile_end        (mutant_slc_tile_end),
      .slc_block_end       (mutant_slc_block_end),
      .ktile_valid         (mutant_ktile_valid),
      .ktile_ready         (ktile_ready),
      .ktile_slot          (mutant_ktile_slot),
      .ktile_opset         (mutant_ktile_opset),
      .vtile_valid         (mutant_vtile_valid),
      .vtile_ready         (vtile_ready),
      .vtile_slot          (mutant_vtile_slot),
      .vtile_opset         (mutant_vtile_opset),
      .cmt_replay_valid    (cmt_replay_valid),
      .cmt_replay_cmd      (cmt_replay_cmd),
      .cmt_replay_entry    (cmt_replay_entry),
      .cmt_replay_tile_end (cmt_replay_tile_end),
      .cmt_replay_block_end(cmt_replay_block_end)
  );

  // State of the two copies, which makes the output equality inductive.
  // pass_kt_live differs only in the cycle after eng_clear.
  always @(posedge clk) begin
    if (!first_cycle) begin
      f_rp_state : assert (u_gold.g_replay.rp_state == u_mutant.g_replay.rp_state);
      f_rp_done_q : assert (u_gold.g_replay.rp_done_q == u_mutant.g_replay.rp_done_q);
      f_rp_slc_valid : assert (u_gold.g_replay.rp_slc_valid == u_mutant.g_replay.rp_slc_valid);
      f_rp_slc_cmd : assert (u_gold.g_replay.rp_slc_cmd == u_mutant.g_replay.rp_slc_cmd);
      f_rp_slc_entry : assert (u_gold.g_replay.rp_slc_entry == u_mutant.g_replay.rp_slc_entry);
      f_rp_slc_tile_end :
      assert (u_gold.g_replay.rp_slc_tile_end == u_mutant.g_replay.rp_slc_tile_end);
      f_rp_slc_block_end :
      assert (u_gold.g_replay.rp_slc_block_end == u_mutant.g_replay.rp_slc_block_end);
      f_rp_kt_valid : assert (u_gold.g_replay.rp_kt_valid == u_mutant.g_replay.rp_kt_valid);
      f_rp_kt_tile : assert (u_gold.g_replay.rp_kt_tile == u_mutant.g_replay.rp_kt_tile);
      f_rp_kt_more : assert (u_gold.g_replay.rp_kt_more == u_mutant.g_replay.rp_kt_more);
      f_rp_vt_valid : assert (u_gold.g_replay.rp_vt_valid == u_mutant.g_replay.rp_vt_valid);
      f_rp_vt_tile : assert (u_gold.g_replay.rp_vt_tile == u_mutant.g_replay.rp_vt_tile);
      f_rp_vt_more : assert (u_gold.g_replay.rp_vt_more == u_mutant.g_replay.rp_vt_more);
      f_rp_any : assert (u_gold.g_replay.rp_any == u_mutant.g_replay.rp_any);
      f_rp_last_tile : assert (u_gold.g_replay.rp_last_tile == u_mutant.g_replay.rp_last_tile);
      f_rp_k_seen : assert (u_gold.g_replay.rp_k_seen == u_mutant.g_replay.rp_k_seen);
      f_rp_k_newer : assert (u_gold.g_replay.rp_k_newer == u_mutant.g_replay.rp_k_newer);
      f_rp_k_older : assert (u_gold.g_replay.rp_k_older == u_mutant.g_replay.rp_k_older);
      f_rp_v_seen : assert (u_gold.g_replay.rp_v_seen == u_mutant.g_replay.rp_v_seen);
      f_rp_v_newer : assert (u_gold.g_replay.rp_v_newer == u_mutant.g_replay.rp_v_newer);
      f_rp_v_older : assert (u_gold.g_replay.rp_v_older == u_mutant.g_replay.rp_v_older);
      f_pass_slc_live : assert (u_gold.g_replay.pass_slc_live == u_mutant.g_replay.pass_slc_live);
      f_pass_vt_live : assert (u_gold.g_replay.pass_vt_live == u_mutant.g_replay.pass_vt_live);
      f_pass_kt_live :
      assert (clear_seen || u_gold.g_replay.pass_kt_live == u_mutant.g_replay.pass_kt_live);
    end
  end

  // Every output equal in every cycle after reset. The sequencer reads
  // seq_ktile_ready only together with its own seq_ktile_valid.
  always @(posedge clk) begin
    if (!first_cycle) begin
      f_rp_done : assert (gold_rp_done == mutant_rp_done);
      f_seq_slc_ready : assert (gold_seq_slc_ready == mutant_seq_slc_ready);
      f_seq_ktile_ready :
      assert (!seq_ktile_valid || gold_seq_ktile_ready == mutant_seq_ktile_ready);
      f_seq_vtile_ready : assert (gold_seq_vtile_ready == mutant_seq_vtile_ready);
      f_slc_valid : assert (gold_slc_valid == mutant_slc_valid);
      f_slc_cmd : assert (gold_slc_cmd == mutant_slc_cmd);
      f_slc_entry : assert (gold_slc_entry == mutant_slc_entry);
      f_slc_tile_end : assert (gold_slc_tile_end == mutant_slc_tile_end);
      f_slc_block_end : assert (gold_slc_block_end == mutant_slc_block_end);
      f_ktile_valid : assert (gold_ktile_valid == mutant_ktile_valid);
      f_ktile_slot : assert (gold_ktile_slot == mutant_ktile_slot);
      f_ktile_opset : assert (gold_ktile_opset == mutant_ktile_opset);
      f_vtile_valid : assert (gold_vtile_valid == mutant_vtile_valid);
      f_vtile_slot : assert (gold_vtile_slot == mutant_vtile_slot);
      f_vtile_opset : assert (gold_vtile_opset == mutant_vtile_opset);
    end
  end

endmodule
