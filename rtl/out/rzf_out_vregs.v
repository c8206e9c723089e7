// V operand registers of the output array, two sets of one 16-key tile each,
// written one word pair at a time by the tile load. A granted O word copies its
// four V columns of all 16 keys into its group's pair registers, which keep
// them while the group runs the pair, and the column drivers take four keys of
// one column per PE and cycle from there. With the safety layer each set also
// holds the tile's vsum, vabs and flag (non-finite, or a flushed V sum) for
// the checksum column.
module rzf_out_vregs #(
    parameter RZF_HAS_SAFETY = 1
) (
    clk,
    v_rd_data,
    oa_vland_valid,
    oa_vland_set,
    oa_vland_key,
    oa_vland_pair,
    oa_vland_sum,
    oa_vbus_valid,
    oa_vbus_set,
    oa_vbus_word,
    oa_vbus_group,
    oa_vbus_second,
    oa_grp_active,
    oa_grp_step,
    oa_drv_v,
    oa_ck_set,
    oa_ck_vsum,
    oa_ck_vabs,
    oa_ck_flag
);
  `include "rzf_params.vh"

  localparam KEYS = RZF_TILE_KEYS;
  localparam KEY_W = 4;
  localparam PAIR_W = 2;
  localparam WORD_W = 5;
  localparam GROUPS = 4;
  localparam GROUP_W = 2;
  localparam LANES = RZF_O_WORD_COLS;
  localparam STEP_W = 3;
  localparam KEY_GROUP_W = STEP_W - 1;  // step bits above the pair word
  localparam SETS = 2;
  localparam DRV_KEYS = 4;
  localparam ROW_W = RZF_D_MAX * RZF_BF16_W;
  localparam COLS_W = LANES * RZF_BF16_W;  // four columns of one key
  localparam BUS_W = KEYS * COLS_W;
  localparam DRV_W = DRV_KEYS * RZF_BF16_W;
  localparam [PAIR_W-1:0] SUM_INDEX_VSUM = 2'd0;
  localparam [PAIR_W-1:0] SUM_INDEX_VABS = 2'd1;
  localparam [PAIR_W-1:0] SUM_INDEX_FLAG = 2'd2;

  input wire clk;
  input wire [RZF_KV_RD_W-1:0] v_rd_data;
  input wire oa_vland_valid;
  input wire oa_vland_set;
  input wire [KEY_W-1:0] oa_vland_key;
  input wire [PAIR_W-1:0] oa_vland_pair;
  input wire oa_vland_sum;
  input wire oa_vbus_valid;
  input wire oa_vbus_set;
  input wire [WORD_W-1:0] oa_vbus_word;
  input wire [GROUP_W-1:0] oa_vbus_group;
  input wire oa_vbus_second;
  input wire [GROUPS-1:0] oa_grp_active;
  input wire [GROUPS*STEP_W-1:0] oa_grp_step;
  output wire [GROUPS*LANES*DRV_W-1:0] oa_drv_v;
  input wire oa_ck_set;
  output wire [RZF_KV_RD_W-1:0] oa_ck_vsum;
  output wire [RZF_KV_RD_W-1:0] oa_ck_vabs;
  output wire oa_ck_flag;

  reg [ROW_W-1:0] oa_vreg[0:SETS-1][0:KEYS-1];
  reg [BUS_W-1:0] oa_vpair[0:GROUPS-1][0:1];
  reg [DRV_W-1:0] oa_drv_v_r[0:GROUPS*LANES-1];

  // Tile load and the V bus
  wire [BUS_W-1:0] oa_vbus;

  genvar key;
  generate
    for (key = 0; key < KEYS; key = key + 1) begin : g_key
      always @(posedge clk) begin
        if (oa_vland_valid && !oa_vland_sum && oa_vland_key == key) begin
          oa_vreg[oa_vland_set][key][RZF_KV_RD_W*oa_vland_pair+:RZF_KV_RD_W] <= v_rd_data;
        end
      end
      assign oa_vbus[COLS_W*key+:COLS_W] = oa_vreg[oa_vbus_set][key][COLS_W*oa_vbus_word+:COLS_W];
    end
  endgenerate

  // Tile checksums and flag, the flag from the slot's non-finite and V flush bits
  generate
    if (RZF_HAS_SAFETY != 0) begin : g_sums
      reg [RZF_KV_RD_W-1:0] oa_vsum[0:SETS-1];
      reg [RZF_KV_RD_W-1:0] oa_vabs[0:SETS-1];
      reg oa_vflag[0:SETS-1];
      wire oa_flag_in = v_rd_data[RZF_SLOT_FLAG_NONFINITE] | v_rd_data[RZF_SLOT_FLAG_VFLUSH];

      always @(posedge clk) begin
        if (oa_vland_valid && oa_vland_sum) begin
          case (oa_vland_pair)
            SUM_INDEX_VSUM: oa_vsum[oa_vland_set] <= v_rd_data;
            SUM_INDEX_VABS: oa_vabs[oa_vland_set] <= v_rd_data;
            SUM_INDEX_FLAG: oa_vflag[oa_vland_set] <= oa_flag_in;
            default: ;
          endcase
        end
      end

      assign oa_ck_vsum = oa_vsum[oa_ck_set];
      assign oa_ck_vabs = oa_vabs[oa_ck_set];
      assign oa_ck_flag = oa_vflag[oa_ck_set];
    end else begin : g_no_sums
      /* verilator lint_off UNUSEDSIGNAL */
      wire oa_unused = oa_ck_set;
      /* verilator lint_on UNUSEDSIGNAL */
      assign oa_ck_vsum = {RZF_KV_RD_W{1'b0}};
      assign oa_ck_vabs = {RZF_KV_RD_W{1'b0}};
      assign oa_ck_flag = 1'b0;
    end
  endgenerate

  always @(posedge clk) begin
    if (oa_vbus_valid) begin
      oa_vpair[oa_vbus_group][oa_vbus_second] <= oa_vbus;
    end
  end

  // Column drivers
  genvar group;
  genvar lane;
  genvar elem;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      wire second = oa_grp_step[STEP_W*group];
      wire [KEY_GROUP_W-1:0] key_group = oa_grp_step[STEP_W*group+1+:KEY_GROUP_W];
      wire [BUS_W-1:0] words = oa_vpair[group][second];
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        wire [DRV_W-1:0] column;
        for (elem = 0; elem < DRV_KEYS; elem = elem + 1) begin : g_elem
          assign column[RZF_BF16_W*elem+:RZF_BF16_W] =
              words[COLS_W*(DRV_KEYS*key_group+elem)+RZF_BF16_W*lane+:RZF_BF16_W];
        end
        always @(posedge clk) begin
          if (oa_grp_active[group]) begin
            oa_drv_v_r[LANES*group+lane] <= column;
          end
        end
        assign oa_drv_v[DRV_W*(LANES*group+lane)+:DRV_W] = oa_drv_v_r[LANES*group+lane];
      end
    end
  endgenerate

endmodule
