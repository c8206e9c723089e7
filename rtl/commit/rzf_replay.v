// Replay unit on the slice and tile-command channels between the sequencer
// and the arrays. Outside a rollback it passes the sequencer's commands
// through and remembers the last two tile commands each array accepted. On
// flt_replay it re-issues the uncommitted slices from the commit queue in tag
// order, each new tile's commands ahead of its first slice, then re-sends the
// remembered tile commands that come after the last re-issued tile.
module rzf_replay #(
    parameter RZF_HAS_SAFETY = 1
) (
    clk,
    rst_n,
    job_start,
    eng_clear,
    flt_hold,
    flt_flush,
    flt_replay,
    flt_reload,
    rp_done,
    seq_slc_valid,
    seq_slc_ready,
    seq_slc_cmd,
    seq_slc_entry,
    seq_slc_tile_end,
    seq_slc_block_end,
    seq_ktile_valid,
    seq_ktile_ready,
    seq_ktile_slot,
    seq_ktile_opset,
    seq_vtile_valid,
    seq_vtile_ready,
    seq_vtile_slot,
    seq_vtile_opset,
    slc_valid,
    slc_ready,
    slc_cmd,
    slc_entry,
    slc_tile_end,
    slc_block_end,
    ktile_valid,
    ktile_ready,
    ktile_slot,
    ktile_opset,
    vtile_valid,
    vtile_ready,
    vtile_slot,
    vtile_opset,
    cmt_replay_valid,
    cmt_replay_cmd,
    cmt_replay_entry,
    cmt_replay_tile_end,
    cmt_replay_block_end
);
  // Shared constants, each module uses a few of them
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_params.vh"
  `include "rzf_seq.vh"
  `include "rzf_commit.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Clock, rollback controls and the queue read port are unused without the
  // safety layer
  /* verilator lint_off UNUSEDSIGNAL */
  input wire clk;
  input wire rst_n;
  input wire job_start;
  input wire eng_clear;
  input wire flt_hold;
  input wire flt_flush;
  input wire flt_replay;
  input wire flt_reload;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire rp_done;
  input wire seq_slc_valid;
  output wire seq_slc_ready;
  input wire [RZF_CMD_W-1:0] seq_slc_cmd;
  input wire [CMT_ENTRY_W-1:0] seq_slc_entry;
  input wire seq_slc_tile_end;
  input wire seq_slc_block_end;
  input wire seq_ktile_valid;
  output wire seq_ktile_ready;
  input wire [RZF_SLOT_W-1:0] seq_ktile_slot;
  input wire seq_ktile_opset;
  input wire seq_vtile_valid;
  output wire seq_vtile_ready;
  input wire [RZF_SLOT_W-1:0] seq_vtile_slot;
  input wire seq_vtile_opset;
  output wire slc_valid;
  input wire slc_ready;
  output wire [RZF_CMD_W-1:0] slc_cmd;
  output wire [CMT_ENTRY_W-1:0] slc_entry;
  output wire slc_tile_end;
  output wire slc_block_end;
  output wire ktile_valid;
  input wire ktile_ready;
  output wire [RZF_SLOT_W-1:0] ktile_slot;
  output wire ktile_opset;
  output wire vtile_valid;
  input wire vtile_ready;
  output wire [RZF_SLOT_W-1:0] vtile_slot;
  output wire vtile_opset;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire cmt_replay_valid;
  input wire [RZF_CMD_W-1:0] cmt_replay_cmd;
  input wire [CMT_ENTRY_W-1:0] cmt_replay_entry;
  input wire cmt_replay_tile_end;
  input wire cmt_replay_block_end;
  /* verilator lint_on UNUSEDSIGNAL */

  localparam TILE_W = RZF_SLOT_W + 1;  // slot and operand set

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_LOOK = 3'd1;
  localparam [2:0] ST_TILE = 3'd2;
  localparam [2:0] ST_SLICE = 3'd3;
  localparam [2:0] ST_RESEND = 3'd4;

  generate
    if (RZF_HAS_SAFETY == 0) begin : g_pass
      assign slc_valid = seq_slc_valid;
      assign seq_slc_ready = slc_ready;
      assign slc_cmd = seq_slc_cmd;
      assign slc_entry = seq_slc_entry;
      assign slc_tile_end = seq_slc_tile_end;
      assign slc_block_end = seq_slc_block_end;
      assign ktile_valid = seq_ktile_valid;
      assign seq_ktile_ready = ktile_ready;
      assign ktile_slot = seq_ktile_slot;
      assign ktile_opset = seq_ktile_opset;
      assign vtile_valid = seq_vtile_valid;
      assign seq_vtile_ready = vtile_ready;
      assign vtile_slot = seq_vtile_slot;
      assign vtile_opset = seq_vtile_opset;
      assign rp_done = 1'b0;
    end else begin : g_replay
      reg [2:0] rp_state;
      reg rp_done_q;

      // Replay's own commands
      reg rp_slc_valid;
      reg [RZF_CMD_W-1:0] rp_slc_cmd;
      reg [CMT_ENTRY_W-1:0] rp_slc_entry;
      reg rp_slc_tile_end;
      reg rp_slc_block_end;
      reg rp_kt_valid;
      reg [TILE_W-1:0] rp_kt_tile;
      reg rp_kt_more;
      reg rp_vt_valid;
      reg [TILE_W-1:0] rp_vt_tile;
      reg rp_vt_more;
      reg rp_any;
      reg [TILE_W-1:0] rp_last_tile;

      // Last two tile commands each array accepted from the sequencer
      reg [1:0] rp_k_seen;
      reg [TILE_W-1:0] rp_k_newer;
      reg [TILE_W-1:0] rp_k_older;
      reg [1:0] rp_v_seen;
      reg [TILE_W-1:0] rp_v_newer;
      reg [TILE_W-1:0] rp_v_older;

      // Pass-through commands still waiting for the array when a hold starts
      reg pass_slc_live;
      reg pass_kt_live;
      reg pass_vt_live;

      wire rp_busy = rp_state != ST_IDLE;

      // The array side drops a waiting command only in the flush cycle, so a
      // command already offered when the hold starts stays offered until then
      wire pass_slc_ok = !rp_busy && !flt_flush && (!flt_hold || pass_slc_live);
      wire pass_kt_ok = !rp_busy && !flt_flush && (!flt_hold || pass_kt_live);
      wire pass_vt_ok = !rp_busy && !flt_flush && (!flt_hold || pass_vt_live);

      assign slc_valid = rp_busy ? rp_slc_valid && !flt_flush : seq_slc_valid && pass_slc_ok;
      assign slc_cmd = rp_busy ? rp_slc_cmd : seq_slc_cmd;
      assign slc_entry = rp_busy ? rp_slc_entry : seq_slc_entry;
      assign slc_tile_end = rp_busy ? rp_slc_tile_end : seq_slc_tile_end;
      assign slc_block_end = rp_busy ? rp_slc_block_end : seq_slc_block_end;
      assign seq_slc_ready = pass_slc_ok && slc_ready;

      assign ktile_valid = rp_busy ? rp_kt_valid && !flt_flush : seq_ktile_valid && pass_kt_ok;
      assign ktile_slot = rp_busy ? rp_kt_tile[RZF_SLOT_W:1] : seq_ktile_slot;
      assign ktile_opset = rp_busy ? rp_kt_tile[0] : seq_ktile_opset;
      assign seq_ktile_ready = pass_kt_ok && ktile_ready;

      assign vtile_valid = rp_busy ? rp_vt_valid && !flt_flush : seq_vtile_valid && pass_vt_ok;
      assign vtile_slot = rp_busy ? rp_vt_tile[RZF_SLOT_W:1] : seq_vtile_slot;
      assign vtile_opset = rp_busy ? rp_vt_tile[0] : seq_vtile_opset;
      assign seq_vtile_ready = pass_vt_ok && vtile_ready;

      assign rp_done = rp_done_q;

      wire seq_kt_fire = seq_ktile_valid && seq_ktile_ready;
      wire seq_vt_fire = seq_vtile_valid && seq_vtile_ready;
      wire rp_slc_fire = rp_slc_valid && slc_ready;
      wire rp_kt_fire = rp_kt_valid && ktile_ready;
      wire rp_vt_fire = rp_vt_valid && vtile_ready;

      // Next stored command
      wire [TILE_W-1:0] look_tile = {
        cmt_replay_cmd[RZF_CMD_SLOT_LSB+:RZF_SLOT_W], cmt_replay_cmd[RZF_CMD_OPSET_BIT]
      };
      wire look_new_tile = !rp_any || (look_tile != rp_last_tile);

      // Tile commands to send again after the slices
      wire k_at_newer = rp_any && rp_k_seen[0] && (rp_last_tile == rp_k_newer);
      wire k_at_older = rp_any && rp_k_seen[1] && (rp_last_tile == rp_k_older);
      wire k_send_older = rp_k_seen[1] && !k_at_newer && !k_at_older;
      wire k_send_newer = rp_k_seen[0] && !k_at_newer;
      wire v_at_newer = rp_any && rp_v_seen[0] && (rp_last_tile == rp_v_newer);
      wire v_at_older = rp_any && rp_v_seen[1] && (rp_last_tile == rp_v_older);
      wire v_send_older = rp_v_seen[1] && !v_at_newer && !v_at_older;
      wire v_send_newer = rp_v_seen[0] && !v_at_newer;

      // Remembered tile commands
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rp_k_seen  <= 2'b00;
          rp_k_newer <= {TILE_W{1'b0}};
          rp_k_older <= {TILE_W{1'b0}};
          rp_v_seen  <= 2'b00;
          rp_v_newer <= {TILE_W{1'b0}};
          rp_v_older <= {TILE_W{1'b0}};
        end else if (eng_clear || job_start || flt_reload) begin
          rp_k_seen <= 2'b00;
          rp_v_seen <= 2'b00;
        end else begin
          if (seq_kt_fire) begin
            rp_k_seen  <= {rp_k_seen[0], 1'b1};
            rp_k_older <= rp_k_newer;
            rp_k_newer <= {seq_ktile_slot, seq_ktile_opset};
          end
          if (seq_vt_fire) begin
            rp_v_seen  <= {rp_v_seen[0], 1'b1};
            rp_v_older <= rp_v_newer;
            rp_v_newer <= {seq_vtile_slot, seq_vtile_opset};
          end
        end
      end

      // Pass-through commands on offer
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pass_slc_live <= 1'b0;
          pass_kt_live  <= 1'b0;
          pass_vt_live  <= 1'b0;
        end else if (eng_clear) begin
          pass_slc_live <= 1'b0;
          pass_kt_live  <= 1'b0;
          pass_vt_live  <= 1'b0;
        end else begin
          pass_slc_live <= !rp_busy && slc_valid && !slc_ready;
          pass_kt_live  <= !rp_busy && ktile_valid && !ktile_ready;
          pass_vt_live  <= !rp_busy && vtile_valid && !vtile_ready;
        end
      end

      // Replay sequence
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rp_state <= ST_IDLE;
          rp_done_q <= 1'b0;
          rp_slc_valid <= 1'b0;
          rp_slc_cmd <= {RZF_CMD_W{1'b0}};
          rp_slc_entry <= {CMT_ENTRY_W{1'b0}};
          rp_slc_tile_end <= 1'b0;
          rp_slc_block_end <= 1'b0;
          rp_kt_valid <= 1'b0;
          rp_kt_tile <= {TILE_W{1'b0}};
          rp_kt_more <= 1'b0;
          rp_vt_valid <= 1'b0;
          rp_vt_tile <= {TILE_W{1'b0}};
          rp_vt_more <= 1'b0;
          rp_any <= 1'b0;
          rp_last_tile <= {TILE_W{1'b0}};
        end else if (eng_clear || flt_flush) begin
          rp_state <= ST_IDLE;
          rp_done_q <= 1'b0;
          rp_slc_valid <= 1'b0;
          rp_kt_valid <= 1'b0;
          rp_kt_more <= 1'b0;
          rp_vt_valid <= 1'b0;
          rp_vt_more <= 1'b0;
          rp_any <= 1'b0;
        end else begin
          rp_done_q <= 1'b0;
          case (rp_state)
            ST_IDLE: begin
              if (flt_replay) begin
                rp_state <= ST_LOOK;
                rp_any   <= 1'b0;
              end
            end

            ST_LOOK: begin
              if (cmt_replay_valid) begin
                rp_slc_cmd <= cmt_replay_cmd;
                rp_slc_entry <= cmt_replay_entry;
                rp_slc_tile_end <= cmt_replay_tile_end;
                rp_slc_block_end <= cmt_replay_block_end;
                rp_any <= 1'b1;
                rp_last_tile <= look_tile;
                if (look_new_tile) begin
                  rp_kt_valid <= 1'b1;
                  rp_kt_tile  <= look_tile;
                  rp_vt_valid <= 1'b1;
                  rp_vt_tile  <= look_tile;
                  rp_state    <= ST_TILE;
                end else begin
                  rp_slc_valid <= 1'b1;
                  rp_state <= ST_SLICE;
                end
              end else begin
                rp_kt_valid <= k_send_older || k_send_newer;
                rp_kt_tile <= k_send_older ? rp_k_older : rp_k_newer;
                rp_kt_more <= k_send_older && k_send_newer;
                rp_vt_valid <= v_send_older || v_send_newer;
                rp_vt_tile <= v_send_older ? rp_v_older : rp_v_newer;
                rp_vt_more <= v_send_older && v_send_newer;
                rp_state <= ST_RESEND;
              end
            end

            ST_TILE: begin
              if (rp_kt_fire) begin
                rp_kt_valid <= 1'b0;
              end
              if (rp_vt_fire) begin
                rp_vt_valid <= 1'b0;
              end
              if (!rp_kt_valid && !rp_vt_valid) begin
                rp_slc_valid <= 1'b1;
                rp_state <= ST_SLICE;
              end
            end

            ST_SLICE: begin
              if (rp_slc_fire) begin
                rp_slc_valid <= 1'b0;
                rp_state <= ST_LOOK;
              end
            end

            ST_RESEND: begin
              if (rp_kt_fire) begin
                rp_kt_valid <= rp_kt_more;
                rp_kt_tile  <= rp_k_newer;
                rp_kt_more  <= 1'b0;
              end
              if (rp_vt_fire) begin
                rp_vt_valid <= rp_vt_more;
                rp_vt_tile  <= rp_v_newer;
                rp_vt_more  <= 1'b0;
              end
              if (!rp_kt_valid && !rp_vt_valid) begin
                rp_done_q <= 1'b1;
                rp_state  <= ST_IDLE;
              end
            end

            default: rp_state <= ST_IDLE;
          endcase
        end
      end
    end
  endgenerate

endmodule
