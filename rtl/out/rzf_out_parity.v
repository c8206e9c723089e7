// Parity check of the P values and alphas of the output array. Each P value is
// checked in the row driver register that feeds its PE row, and each alpha
// where the O base multipliers take it. An error marks the P buffer the value
// came from, and the mark goes out with the slice's write completion, so the
// row check fails that slice. A buffer's mark clears when its next slice is
// granted its first word.
module rzf_out_parity (
    clk,
    rst_n,
    eng_clear,
    flt_flush,
    oa_grp_active,
    oa_grp_pbuf,
    oa_drv_p,
    oa_drv_par,
    oa_mul_valid,
    oa_mul_pbuf,
    oa_alpha,
    oa_alpha_par,
    oa_issue_start,
    oa_issue_buf,
    oa_done_pbuf,
    oa_par_fail
);
  `include "rzf_params.vh"

  localparam BUFS = 3;
  localparam BUF_W = 2;
  localparam ROWS = RZF_SUB_ROWS;
  localparam GROUPS = 4;
  localparam DRV_KEYS = 4;
  localparam DRV_W = DRV_KEYS * RZF_P16_W;
  localparam ELEM_W = RZF_FP32_W;

  input wire clk;
  input wire rst_n;
  input wire eng_clear;
  input wire flt_flush;
  input wire [GROUPS-1:0] oa_grp_active;
  input wire [GROUPS*BUF_W-1:0] oa_grp_pbuf;
  input wire [ROWS*GROUPS*DRV_W-1:0] oa_drv_p;
  input wire [ROWS*GROUPS*DRV_KEYS-1:0] oa_drv_par;
  input wire oa_mul_valid;
  input wire [BUF_W-1:0] oa_mul_pbuf;
  input wire [ROWS*ELEM_W-1:0] oa_alpha;
  input wire [ROWS-1:0] oa_alpha_par;
  input wire oa_issue_start;
  input wire [BUF_W-1:0] oa_issue_buf;
  input wire [BUF_W-1:0] oa_done_pbuf;
  output wire oa_par_fail;

  // Drivers loaded in the cycle before, and their buffers
  reg [GROUPS-1:0] pc_drv_valid;
  reg [ BUF_W-1:0] pc_drv_pbuf  [0:GROUPS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pc_drv_valid <= {GROUPS{1'b0}};
    end else if (eng_clear || flt_flush) begin
      pc_drv_valid <= {GROUPS{1'b0}};
    end else begin
      pc_drv_valid <= oa_grp_active;
    end
  end

  integer group;
  always @(posedge clk) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      pc_drv_pbuf[group] <= oa_grp_pbuf[BUF_W*group+:BUF_W];
    end
  end

  // P values on the row drivers
  wire [GROUPS-1:0] pc_drv_bad;

  genvar drv_group;
  genvar row;
  genvar key;
  generate
    for (drv_group = 0; drv_group < GROUPS; drv_group = drv_group + 1) begin : g_group
      wire [ROWS*DRV_KEYS-1:0] bad;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam DRV = GROUPS * row + drv_group;
        for (key = 0; key < DRV_KEYS; key = key + 1) begin : g_key
          assign bad[DRV_KEYS*row+key] = ^{
            oa_drv_p[DRV_W*DRV+RZF_P16_W*key+:RZF_P16_W], oa_drv_par[DRV_KEYS*DRV+key]
          };
        end
      end
      assign pc_drv_bad[drv_group] = |bad;
    end
  endgenerate

  reg [GROUPS-1:0] pc_p_err_s1;
  reg [ BUF_W-1:0] pc_p_pbuf_s1[0:GROUPS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pc_p_err_s1 <= {GROUPS{1'b0}};
    end else if (eng_clear || flt_flush) begin
      pc_p_err_s1 <= {GROUPS{1'b0}};
    end else begin
      pc_p_err_s1 <= pc_drv_valid & pc_drv_bad;
    end
  end

  always @(posedge clk) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      pc_p_pbuf_s1[group] <= pc_drv_pbuf[group];
    end
  end

  // Alphas at the O base multipliers
  wire [ROWS-1:0] pc_alpha_bad;

  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_alpha
      assign pc_alpha_bad[row] = ^{oa_alpha[ELEM_W*row+:ELEM_W], oa_alpha_par[row]};
    end
  endgenerate

  reg pc_alpha_err_s1;
  reg [BUF_W-1:0] pc_alpha_pbuf_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pc_alpha_err_s1 <= 1'b0;
    end else if (eng_clear || flt_flush) begin
      pc_alpha_err_s1 <= 1'b0;
    end else begin
      pc_alpha_err_s1 <= oa_mul_valid & (|pc_alpha_bad);
    end
  end

  always @(posedge clk) begin
    pc_alpha_pbuf_s1 <= oa_mul_pbuf;
  end

  // Marks per P buffer. The last driver read of a slice is marked five
  // cycles before its write completion, and the buffer takes 16 P rows before
  // its next first word, so a mark is complete when it is read and still holds.
  reg [BUFS-1:0] pc_mark;

  genvar buffer;
  generate
    for (buffer = 0; buffer < BUFS; buffer = buffer + 1) begin : g_mark
      localparam [BUF_W-1:0] BUF = buffer;
      reg hit;

      always @(*) begin
        hit = pc_alpha_err_s1 && pc_alpha_pbuf_s1 == BUF;
        for (group = 0; group < GROUPS; group = group + 1) begin
          hit = hit | (pc_p_err_s1[group] && pc_p_pbuf_s1[group] == BUF);
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pc_mark[buffer] <= 1'b0;
        end else if (eng_clear || flt_flush) begin
          pc_mark[buffer] <= 1'b0;
        end else if (oa_issue_start && oa_issue_buf == BUF) begin
          pc_mark[buffer] <= 1'b0;
        end else if (hit) begin
          pc_mark[buffer] <= 1'b1;
        end
      end
    end
  endgenerate

  assign oa_par_fail = pc_mark[oa_done_pbuf];

endmodule
