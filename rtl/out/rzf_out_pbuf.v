// P buffers of the output array, three slices of 16 rows of 16 P16 values with
// each row's alpha. The row drivers give each PE group four P values of every
// row per cycle, the four keys of the pair step it is on, and the multipliers
// read the alphas of the slice whose O word has just arrived. The checksum
// column reads one whole row with its alpha a cycle. With the safety layer
// each row keeps its parity bits, which follow the P values to the drivers and
// alpha to the multipliers.
module rzf_out_pbuf #(
    parameter RZF_HAS_SAFETY = 1
) (
    clk,
    p_row,
    p_data,
    p_alpha,
    p_par,
    oa_fill_valid,
    oa_fill_buf,
    oa_mul_pbuf,
    oa_alpha,
    oa_alpha_par,
    oa_grp_active,
    oa_grp_step,
    oa_grp_pbuf,
    oa_drv_p,
    oa_drv_par,
    oa_ck_buf,
    oa_ck_row,
    oa_ck_p,
    oa_ck_alpha
);
  `include "rzf_params.vh"

  localparam BUFS = 3;
  localparam BUF_W = 2;
  localparam ROWS = RZF_SUB_ROWS;
  localparam GROUPS = 4;
  localparam STEP_W = 3;
  localparam KEY_GROUP_W = STEP_W - 1;  // step bits above the pair word
  localparam ROW_P_W = RZF_TILE_KEYS * RZF_P16_W;
  localparam DRV_W = 4 * RZF_P16_W;
  localparam DRV_KEYS = 4;
  localparam PAR_W = RZF_TILE_KEYS + 1;

  input wire clk;
  input wire [RZF_ROW_W-1:0] p_row;
  input wire [ROW_P_W-1:0] p_data;
  input wire [RZF_FP32_W-1:0] p_alpha;
  // Stored only with the safety layer
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PAR_W-1:0] p_par;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire oa_fill_valid;
  input wire [BUF_W-1:0] oa_fill_buf;
  input wire [BUF_W-1:0] oa_mul_pbuf;
  output wire [ROWS*RZF_FP32_W-1:0] oa_alpha;
  output wire [ROWS-1:0] oa_alpha_par;
  input wire [GROUPS-1:0] oa_grp_active;
  // P is the same for both words of a pair, so the low step bit is not used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [GROUPS*STEP_W-1:0] oa_grp_step;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [GROUPS*BUF_W-1:0] oa_grp_pbuf;
  output wire [ROWS*GROUPS*DRV_W-1:0] oa_drv_p;
  output wire [ROWS*GROUPS*DRV_KEYS-1:0] oa_drv_par;
  input wire [BUF_W-1:0] oa_ck_buf;
  input wire [RZF_ROW_W-1:0] oa_ck_row;
  output wire [ROW_P_W-1:0] oa_ck_p;
  output wire [RZF_FP32_W-1:0] oa_ck_alpha;

  reg [ROW_P_W-1:0] oa_pb_data[0:BUFS-1][0:ROWS-1];
  reg [RZF_FP32_W-1:0] oa_pb_alpha[0:BUFS-1][0:ROWS-1];
  reg [DRV_W-1:0] oa_drv_p_r[0:ROWS-1][0:GROUPS-1];

  always @(posedge clk) begin
    if (oa_fill_valid) begin
      oa_pb_data[oa_fill_buf][p_row]  <= p_data;
      oa_pb_alpha[oa_fill_buf][p_row] <= p_alpha;
    end
  end

  assign oa_ck_p = oa_pb_data[oa_ck_buf][oa_ck_row];
  assign oa_ck_alpha = oa_pb_alpha[oa_ck_buf][oa_ck_row];

  genvar row;
  genvar group;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      assign oa_alpha[RZF_FP32_W*row+:RZF_FP32_W] = oa_pb_alpha[oa_mul_pbuf][row];

      // Row drivers, one per group
      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        wire [BUF_W-1:0] pbuf = oa_grp_pbuf[BUF_W*group+:BUF_W];
        wire [KEY_GROUP_W-1:0] key_group = oa_grp_step[STEP_W*group+1+:KEY_GROUP_W];
        always @(posedge clk) begin
          if (oa_grp_active[group]) begin
            oa_drv_p_r[row][group] <= oa_pb_data[pbuf][row][DRV_W*key_group+:DRV_W];
          end
        end
        assign oa_drv_p[DRV_W*(GROUPS*row+group)+:DRV_W] = oa_drv_p_r[row][group];
      end
    end

    // Parity beside the values, from the fill to the row drivers
    if (RZF_HAS_SAFETY != 0) begin : g_parity
      reg [PAR_W-1:0] oa_pb_par[0:BUFS-1][0:ROWS-1];
      reg [DRV_KEYS-1:0] oa_drv_par_r[0:ROWS-1][0:GROUPS-1];

      always @(posedge clk) begin
        if (oa_fill_valid) begin
          oa_pb_par[oa_fill_buf][p_row] <= p_par;
        end
      end

      for (row = 0; row < ROWS; row = row + 1) begin : g_par_row
        assign oa_alpha_par[row] = oa_pb_par[oa_mul_pbuf][row][RZF_TILE_KEYS];

        for (group = 0; group < GROUPS; group = group + 1) begin : g_par_group
          wire [BUF_W-1:0] pbuf = oa_grp_pbuf[BUF_W*group+:BUF_W];
          wire [KEY_GROUP_W-1:0] key_group = oa_grp_step[STEP_W*group+1+:KEY_GROUP_W];
          always @(posedge clk) begin
            if (oa_grp_active[group]) begin
              oa_drv_par_r[row][group] <= oa_pb_par[pbuf][row][DRV_KEYS*key_group+:DRV_KEYS];
            end
          end
          assign oa_drv_par[DRV_KEYS*(GROUPS*row+group)+:DRV_KEYS] = oa_drv_par_r[row][group];
        end
      end

    end else begin : g_no_parity
      assign oa_alpha_par = {ROWS{1'b0}};
      assign oa_drv_par   = {ROWS * GROUPS * DRV_KEYS{1'b0}};
    end
  endgenerate

endmodule
