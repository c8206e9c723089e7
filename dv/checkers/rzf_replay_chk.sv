// Bound checker for rzf_replay: array-side handshakes with the flush
// exception, the hold on the sequencer side, re-issued slices against the
// commands first issued, tile commands ahead of their slices, and rp_done.
module rzf_replay_chk (
    input logic clk,
    input logic rst_n,
    input logic eng_clear,
    input logic job_start,
    input logic flt_hold,
    input logic flt_flush,
    input logic flt_replay,
    input logic rp_done,
    input logic seq_slc_valid,
    input logic seq_slc_ready,
    input logic seq_ktile_valid,
    input logic seq_ktile_ready,
    input logic seq_vtile_valid,
    input logic seq_vtile_ready,
    input logic slc_valid,
    input logic slc_ready,
    input logic [80:0] slc_cmd,
    input logic [1:0] slc_entry,
    input logic slc_tile_end,
    input logic slc_block_end,
    input logic ktile_valid,
    input logic ktile_ready,
    input logic [1:0] ktile_slot,
    input logic ktile_opset,
    input logic vtile_valid,
    input logic vtile_ready,
    input logic [1:0] vtile_slot,
    input logic vtile_opset,
    input logic cmt_valid,
    input logic [3:0] cmt_tag,
    input logic flt_reload = 1'b0
);

  localparam int TAGS = 16;
  localparam int SLOT_LSB = 10;
  localparam int OPSET_BIT = 12;

  typedef struct packed {
    logic [80:0] cmd;
    logic [1:0] entry;
    logic tile_end;
    logic block_end;
  } stored_t;

  logic slc_fire;
  logic kt_fire;
  logic vt_fire;
  logic [3:0] slc_tag;
  logic [2:0] slc_tile;
  stored_t slc_now;
  assign slc_fire = slc_valid && slc_ready;
  assign kt_fire = ktile_valid && ktile_ready;
  assign vt_fire = vtile_valid && vtile_ready;
  assign slc_tag = slc_cmd[3:0];
  assign slc_tile = {slc_cmd[SLOT_LSB+:2], slc_cmd[OPSET_BIT]};
  assign slc_now = '{
          cmd: slc_cmd,
          entry: slc_entry,
          tile_end: slc_tile_end,
          block_end: slc_block_end
      };

  // Commands first issued and not yet committed
  stored_t stored[TAGS];
  logic [TAGS-1:0] kept;
  logic [TAGS-1:0] refired;
  logic [3:0] head_tag;
  logic [3:0] tail_tag;
  logic [3:0] expect_tag;
  logic replaying;

  // Tile commands accepted by each array since the last flush
  logic k_any;
  logic v_any;
  logic [2:0] k_last;
  logic [2:0] v_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept <= '0;
      refired <= '0;
      head_tag <= '0;
      tail_tag <= '0;
      expect_tag <= '0;
      replaying <= 1'b0;
      k_any <= 1'b0;
      v_any <= 1'b0;
      k_last <= '0;
      v_last <= '0;
      for (int t = 0; t < TAGS; t++) stored[t] <= '0;
    end else if (eng_clear || job_start || flt_reload) begin
      // A reload drops the uncommitted slices and starts the tags from 0
      kept <= '0;
      refired <= '0;
      head_tag <= (eng_clear || flt_reload) ? 4'd0 : tail_tag;
      tail_tag <= (eng_clear || flt_reload) ? 4'd0 : tail_tag;
      replaying <= 1'b0;
      k_any <= 1'b0;
      v_any <= 1'b0;
    end else begin
      if (cmt_valid) begin
        kept[cmt_tag] <= 1'b0;
        head_tag <= cmt_tag + 1'b1;
      end
      if (slc_fire && !replaying) begin
        stored[slc_tag] <= slc_now;
        kept[slc_tag]   <= 1'b1;
        if (!kept[slc_tag]) tail_tag <= slc_tag + 1'b1;
      end
      if (slc_fire && replaying) begin
        refired[slc_tag] <= 1'b1;
        expect_tag <= slc_tag + 1'b1;
      end
      if (kt_fire) begin
        k_any  <= 1'b1;
        k_last <= {ktile_slot, ktile_opset};
      end
      if (vt_fire) begin
        v_any  <= 1'b1;
        v_last <= {vtile_slot, vtile_opset};
      end
      if (flt_flush) begin
        replaying <= 1'b0;
        k_any <= 1'b0;
        v_any <= 1'b0;
      end else if (flt_replay) begin
        replaying <= 1'b1;
        refired <= '0;
        expect_tag <= head_tag;
      end else if (rp_done) begin
        replaying <= 1'b0;
      end
    end
  end

  // Array side: valid and payload hold until ready, except through a flush
  a_slc_hold :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || flt_reload)
    slc_valid && !slc_ready |=> flt_flush || (slc_valid && $stable(
      slc_now
  )));
  a_ktile_hold :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || flt_reload)
    ktile_valid && !ktile_ready |=> flt_flush || (ktile_valid && $stable(
      {ktile_slot, ktile_opset}
  )));
  a_vtile_hold :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || flt_reload)
    vtile_valid && !vtile_ready |=> flt_flush || (vtile_valid && $stable(
      {vtile_slot, vtile_opset}
  )));
  a_flush_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || flt_reload)
    flt_flush |-> !slc_valid && !ktile_valid && !vtile_valid);

  // Sequencer side: nothing accepted in a flush or a replay, and during the
  // hold only a command that was already on offer to the array
  a_seq_flush :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || flt_reload)
    flt_flush || replaying |-> !seq_slc_ready && !seq_ktile_ready && !seq_vtile_ready);
  a_seq_slc_hold :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || flt_reload)
    flt_hold && seq_slc_valid && seq_slc_ready |-> $past(
      slc_valid && !slc_ready
  ));
  a_seq_ktile_hold :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || flt_reload)
    flt_hold && seq_ktile_valid && seq_ktile_ready |-> $past(
      ktile_valid && !ktile_ready
  ));
  a_seq_vtile_hold :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || flt_reload)
    flt_hold && seq_vtile_valid && seq_vtile_ready |-> $past(
      vtile_valid && !vtile_ready
  ));

  // Re-issued slices: uncommitted ones, in tag order, with their first
  // command, and each after its tile's commands
  a_replay_order :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || flt_reload)
    slc_fire && replaying |-> kept[slc_tag] && slc_tag == expect_tag);
  a_replay_same :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || flt_reload)
    slc_fire && replaying |-> slc_now == stored[slc_tag]);
  a_replay_tile_first :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || flt_reload)
    slc_fire && replaying |-> k_any && v_any && k_last == slc_tile && v_last == slc_tile);

  // Consecutive tiles of an array use different operand sets
  a_ktile_opset :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || job_start)
    kt_fire && k_any |-> ktile_opset != k_last[0]);
  a_vtile_opset :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || job_start)
    vt_fire && v_any |-> vtile_opset != v_last[0]);

  // rp_done once every uncommitted slice went out again and nothing waits
  a_done_complete :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || flt_reload)
    rp_done |-> replaying && (kept & ~refired) == '0);
  a_done_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || flt_reload)
    rp_done && flt_hold |-> !slc_valid && !ktile_valid && !vtile_valid);

endmodule
