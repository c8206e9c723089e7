// Score buffer and drain. Each of the two banks holds both partial sums of
// all 256 PEs for one slice. A bank is claimed when its slice starts the last
// chunk, filled by the two capture cycles, and drained one row a cycle
// through sixteen adders that add the two partial sums. Rows wait for the
// softmax in a FIFO, and a row is only read from its bank when the FIFO is
// sure to have room for it. With the safety layer the banks also hold the
// checksum partial sums and flags of every row, and each drained row goes to
// the row check beside the FIFO. With bias rows a slice drains only once its
// bias rows have landed, and each row carries its bias through the FIFO.
module rzf_score_drain #(
    parameter RZF_HAS_BIAS   = 1,
    parameter RZF_HAS_SAFETY = 1
) (
    clk,
    rst_n,
    eng_clear,
    flt_flush,
    sa_pe_acc,
    sa_cs_acc,
    sa_ca_acc,
    sa_row_qflag,
    sa_row_perr,
    sa_set_kflag,
    sa_cap_first,
    sa_cap_second,
    sa_cap_bank,
    sa_cap_flag,
    sa_cap_flag_bank,
    sa_alloc_valid,
    sa_alloc_bank,
    sa_alloc_cmd,
    sa_bank_free,
    sa_bias_ready,
    sa_bias_row,
    sa_dr_take,
    sa_dr_take_row,
    sc_valid,
    sc_ready,
    sc_row,
    sc_data,
    sc_cmd,
    sc_bias,
    ck_valid,
    ck_row,
    ck_tag,
    ck_scores,
    ck_cs,
    ck_ca,
    ck_qflag,
    ck_kflag,
    ck_perr
);
  `include "rzf_params.vh"

  localparam ROWS = RZF_SUB_ROWS;
  localparam KEYS = RZF_TILE_KEYS;
  localparam ROW_BITS = KEYS * RZF_FP32_W;
  localparam ALL_BITS = ROWS * ROW_BITS;
  localparam OUT_DEPTH = 8;
  localparam CREDIT_W = 4;
  localparam [CREDIT_W-1:0] CREDITS = OUT_DEPTH;
  localparam ADD_STAGES = 2;
  localparam BIAS_BITS = KEYS * RZF_BF16_W;
  localparam BASE_W = RZF_CMD_W + RZF_ROW_W + ROW_BITS;
  localparam OUT_W = BASE_W + ((RZF_HAS_BIAS != 0) ? BIAS_BITS : 0);
  localparam BANKS = 2;
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] BANK_FREE = 2'd0;
  localparam [STATE_W-1:0] BANK_CLAIMED = 2'd1;
  localparam [STATE_W-1:0] BANK_FULL = 2'd2;
  localparam SETS = 2;
  localparam COL_BITS = ROWS * RZF_FP32_W;
  localparam COUNT_W = $clog2(OUT_DEPTH) + 1;

  input wire clk;
  input wire rst_n;
  input wire eng_clear;
  input wire flt_flush;
  input wire [ALL_BITS-1:0] sa_pe_acc;
  input wire [COL_BITS-1:0] sa_cs_acc;
  input wire [COL_BITS-1:0] sa_ca_acc;
  input wire [ROWS-1:0] sa_row_qflag;
  input wire [ROWS-1:0] sa_row_perr;
  input wire [SETS-1:0] sa_set_kflag;
  input wire sa_cap_first;
  input wire sa_cap_second;
  input wire sa_cap_bank;
  input wire sa_cap_flag;
  input wire sa_cap_flag_bank;
  input wire sa_alloc_valid;
  input wire sa_alloc_bank;
  input wire [RZF_CMD_W-1:0] sa_alloc_cmd;
  output wire [BANKS-1:0] sa_bank_free;
  input wire sa_bias_ready;
  input wire [BIAS_BITS-1:0] sa_bias_row;
  output wire sa_dr_take;
  output wire [RZF_ROW_W-1:0] sa_dr_take_row;
  output wire sc_valid;
  input wire sc_ready;
  output wire [RZF_ROW_W-1:0] sc_row;
  output wire [ROW_BITS-1:0] sc_data;
  output wire [RZF_CMD_W-1:0] sc_cmd;
  output wire [BIAS_BITS-1:0] sc_bias;
  output wire ck_valid;
  output wire [RZF_ROW_W-1:0] ck_row;
  output wire [RZF_TAG_W-1:0] ck_tag;
  output wire [ROW_BITS-1:0] ck_scores;
  output wire [RZF_FP32_W-1:0] ck_cs;
  output wire [RZF_FP32_W-1:0] ck_ca;
  output wire ck_qflag;
  output wire ck_kflag;
  output wire ck_perr;

  // Banks
  reg [ ALL_BITS-1:0] sa_bank_even [0:BANKS-1];
  reg [ ALL_BITS-1:0] sa_bank_odd  [0:BANKS-1];
  reg [RZF_CMD_W-1:0] sa_bank_cmd  [0:BANKS-1];
  reg [  STATE_W-1:0] sa_bank_state[0:BANKS-1];

  always @(posedge clk) begin
    if (sa_cap_first) begin
      sa_bank_even[sa_cap_bank] <= sa_pe_acc;
    end
    if (sa_cap_second) begin
      sa_bank_odd[sa_cap_bank] <= sa_pe_acc;
    end
    if (sa_alloc_valid) begin
      sa_bank_cmd[sa_alloc_bank] <= sa_alloc_cmd;
    end
  end

  assign sa_bank_free[0] = sa_bank_state[0] == BANK_FREE;
  assign sa_bank_free[1] = sa_bank_state[1] == BANK_FREE;

  // Row issue against FIFO credits
  reg sa_dr_bank;
  reg [RZF_ROW_W-1:0] sa_dr_row;
  reg [CREDIT_W-1:0] sa_dr_owed;
  reg [CREDIT_W-1:0] sa_out_drop;
  wire sa_out_valid;
  wire sa_out_dropping = sa_out_drop != {CREDIT_W{1'b0}};
  wire sa_out_ready = (sc_ready & ~flt_flush) | sa_out_dropping;
  wire sa_out_pop = sa_out_valid & sa_out_ready;
  wire [COUNT_W-1:0] sa_out_count;
  wire sa_dr_go = (sa_bank_state[sa_dr_bank] == BANK_FULL) & (sa_dr_owed != CREDITS) & sa_bias_ready;
  wire sa_dr_last = sa_dr_row == {RZF_ROW_W{1'b1}};

  assign sa_dr_take = sa_dr_go;
  assign sa_dr_take_row = sa_dr_row;

  integer bank;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sa_bank_state[0] <= BANK_FREE;
      sa_bank_state[1] <= BANK_FREE;
      sa_dr_bank <= 1'b0;
      sa_dr_row <= {RZF_ROW_W{1'b0}};
      sa_dr_owed <= {CREDIT_W{1'b0}};
      sa_out_drop <= {CREDIT_W{1'b0}};
    end else if (eng_clear) begin
      sa_bank_state[0] <= BANK_FREE;
      sa_bank_state[1] <= BANK_FREE;
      sa_dr_bank <= 1'b0;
      sa_dr_row <= {RZF_ROW_W{1'b0}};
      sa_dr_owed <= {CREDIT_W{1'b0}};
      sa_out_drop <= {CREDIT_W{1'b0}};
    end else if (flt_flush) begin
      // Rows already in the FIFO are popped unseen, and the push of this
      // cycle is refused
      sa_bank_state[0] <= BANK_FREE;
      sa_bank_state[1] <= BANK_FREE;
      sa_dr_bank <= 1'b0;
      sa_dr_row <= {RZF_ROW_W{1'b0}};
      sa_dr_owed <= sa_out_count - {{(COUNT_W - 1) {1'b0}}, sa_out_pop};
      sa_out_drop <= sa_out_count - {{(COUNT_W - 1) {1'b0}}, sa_out_pop};
    end else begin
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        if (sa_alloc_valid && sa_alloc_bank == bank[0]) begin
          sa_bank_state[bank] <= BANK_CLAIMED;
        end else if (sa_cap_second && sa_cap_bank == bank[0]) begin
          sa_bank_state[bank] <= BANK_FULL;
        end else if (sa_dr_go && sa_dr_last && sa_dr_bank == bank[0]) begin
          sa_bank_state[bank] <= BANK_FREE;
        end
      end

      if (sa_dr_go) begin
        sa_dr_row  <= sa_dr_row + 1'b1;
        sa_dr_bank <= sa_dr_bank ^ sa_dr_last;
      end
      sa_dr_owed <= sa_dr_owed + {{(CREDIT_W - 1) {1'b0}}, sa_dr_go} - {{(CREDIT_W - 1) {1'b0}}, sa_out_pop};
      sa_out_drop <= sa_out_drop - {{(CREDIT_W - 1) {1'b0}}, sa_out_pop & sa_out_dropping};
    end
  end

  // Row read
  reg [ROW_BITS-1:0] sa_dr_even_s1;
  reg [ROW_BITS-1:0] sa_dr_odd_s1;
  reg [RZF_ROW_W-1:0] sa_dr_row_s1;
  reg [RZF_CMD_W-1:0] sa_dr_cmd_s1;
  reg sa_dr_valid_s1;

  always @(posedge clk) begin
    sa_dr_even_s1 <= sa_bank_even[sa_dr_bank][ROW_BITS*sa_dr_row+:ROW_BITS];
    sa_dr_odd_s1  <= sa_bank_odd[sa_dr_bank][ROW_BITS*sa_dr_row+:ROW_BITS];
    sa_dr_row_s1  <= sa_dr_row;
    sa_dr_cmd_s1  <= sa_bank_cmd[sa_dr_bank];
  end

  // Final add of the two partial sums
  wire [ROW_BITS-1:0] sa_dr_sum;
  genvar key;
  generate
    for (key = 0; key < KEYS; key = key + 1) begin : g_final
      rzf_acc_add u_final (
          .clk    (clk),
          .in_a   (sa_dr_even_s1[RZF_FP32_W*key+:RZF_FP32_W]),
          .in_b   (sa_dr_odd_s1[RZF_FP32_W*key+:RZF_FP32_W]),
          .out_sum(sa_dr_sum[RZF_FP32_W*key+:RZF_FP32_W])
      );
    end
  endgenerate

  reg [ADD_STAGES-1:0] sa_dr_valid_pipe;
  reg [RZF_ROW_W*ADD_STAGES-1:0] sa_dr_row_pipe;
  reg [RZF_CMD_W-1:0] sa_dr_cmd_pipe[0:ADD_STAGES-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sa_dr_valid_s1   <= 1'b0;
      sa_dr_valid_pipe <= {ADD_STAGES{1'b0}};
    end else if (eng_clear || flt_flush) begin
      sa_dr_valid_s1   <= 1'b0;
      sa_dr_valid_pipe <= {ADD_STAGES{1'b0}};
    end else begin
      sa_dr_valid_s1   <= sa_dr_go;
      sa_dr_valid_pipe <= {sa_dr_valid_pipe[ADD_STAGES-2:0], sa_dr_valid_s1};
    end
  end

  always @(posedge clk) begin
    sa_dr_row_pipe <= {sa_dr_row_pipe[RZF_ROW_W*(ADD_STAGES-1)-1:0], sa_dr_row_s1};
    sa_dr_cmd_pipe[0] <= sa_dr_cmd_s1;
    sa_dr_cmd_pipe[1] <= sa_dr_cmd_pipe[0];
  end

  // Rows waiting for the softmax, bias on top
  wire [OUT_W-1:0] sa_out_in;
  wire [OUT_W-1:0] sa_out_data;
  wire [BASE_W-1:0] sa_out_base = {
    sa_dr_cmd_pipe[ADD_STAGES-1], sa_dr_row_pipe[RZF_ROW_W*ADD_STAGES-1-:RZF_ROW_W], sa_dr_sum
  };

  generate
    if (RZF_HAS_BIAS != 0) begin : g_bias
      reg [BIAS_BITS-1:0] sa_dr_bias_pipe[0:ADD_STAGES-1];

      always @(posedge clk) begin
        sa_dr_bias_pipe[0] <= sa_bias_row;
        sa_dr_bias_pipe[1] <= sa_dr_bias_pipe[0];
      end

      assign sa_out_in = {sa_dr_bias_pipe[ADD_STAGES-1], sa_out_base};
      assign sc_bias   = sa_out_data[OUT_W-1-:BIAS_BITS];
    end else begin : g_no_bias
      /* verilator lint_off UNUSEDSIGNAL */
      wire sa_unused_bias = ^sa_bias_row;
      /* verilator lint_on UNUSEDSIGNAL */

      assign sa_out_in = sa_out_base;
      assign sc_bias   = {BIAS_BITS{1'b0}};
    end
  endgenerate
  wire sa_out_push = sa_dr_valid_pipe[ADD_STAGES-1] & ~flt_flush;
  // The credit count above keeps the FIFO from filling, so in_ready is only
  // watched by the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire sa_out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  rzf_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(sa_out_push),
      .in_ready(sa_out_in_ready),
      .in_data(sa_out_in),
      .out_valid(sa_out_valid),
      .out_ready(sa_out_ready),
      .out_data(sa_out_data),
      .count(sa_out_count)
  );

  assign sc_valid = sa_out_valid & ~sa_out_dropping & ~flt_flush;

  assign sc_cmd   = sa_out_data[BASE_W-1-:RZF_CMD_W];
  assign sc_row   = sa_out_data[ROW_BITS+:RZF_ROW_W];
  assign sc_data  = sa_out_data[ROW_BITS-1:0];

  // Checksum columns and flags beside the banks
  generate
    if (RZF_HAS_SAFETY != 0) begin : g_safety
      reg [2*COL_BITS-1:0] sa_bank_sum_even[0:BANKS-1];
      reg [2*COL_BITS-1:0] sa_bank_sum_odd [0:BANKS-1];
      reg [      ROWS-1:0] sa_bank_qflag   [0:BANKS-1];
      reg [      ROWS-1:0] sa_bank_perr    [0:BANKS-1];
      reg [     BANKS-1:0] sa_bank_kflag;

      always @(posedge clk) begin
        if (sa_cap_first) begin
          sa_bank_sum_even[sa_cap_bank] <= {sa_ca_acc, sa_cs_acc};
        end
        if (sa_cap_second) begin
          sa_bank_sum_odd[sa_cap_bank] <= {sa_ca_acc, sa_cs_acc};
        end
        if (sa_cap_flag) begin
          sa_bank_qflag[sa_cap_flag_bank] <= sa_row_qflag;
          sa_bank_perr[sa_cap_flag_bank]  <= sa_row_perr;
        end
        if (sa_alloc_valid) begin
          sa_bank_kflag[sa_alloc_bank] <= sa_set_kflag[sa_alloc_cmd[RZF_CMD_OPSET_BIT]];
        end
      end

      // Row read beside the scores
      reg [RZF_FP32_W-1:0] sa_dr_cs_even_s1;
      reg [RZF_FP32_W-1:0] sa_dr_cs_odd_s1;
      reg [RZF_FP32_W-1:0] sa_dr_ca_even_s1;
      reg [RZF_FP32_W-1:0] sa_dr_ca_odd_s1;
      reg [  ADD_STAGES:0] sa_dr_qflag_pipe;
      reg [  ADD_STAGES:0] sa_dr_kflag_pipe;
      reg [  ADD_STAGES:0] sa_dr_perr_pipe;

      always @(posedge clk) begin
        sa_dr_cs_even_s1 <= sa_bank_sum_even[sa_dr_bank][RZF_FP32_W*sa_dr_row+:RZF_FP32_W];
        sa_dr_cs_odd_s1 <= sa_bank_sum_odd[sa_dr_bank][RZF_FP32_W*sa_dr_row+:RZF_FP32_W];
        sa_dr_ca_even_s1 <= sa_bank_sum_even[sa_dr_bank][COL_BITS+RZF_FP32_W*sa_dr_row+:RZF_FP32_W];
        sa_dr_ca_odd_s1 <= sa_bank_sum_odd[sa_dr_bank][COL_BITS+RZF_FP32_W*sa_dr_row+:RZF_FP32_W];
        sa_dr_qflag_pipe <= {
          sa_dr_qflag_pipe[ADD_STAGES-1:0], sa_bank_qflag[sa_dr_bank][sa_dr_row]
        };
        sa_dr_kflag_pipe <= {sa_dr_kflag_pipe[ADD_STAGES-1:0], sa_bank_kflag[sa_dr_bank]};
        sa_dr_perr_pipe <= {sa_dr_perr_pipe[ADD_STAGES-1:0], sa_bank_perr[sa_dr_bank][sa_dr_row]};
      end

      // Final adds of the two checksum columns
      rzf_acc_add u_final_cs (
          .clk    (clk),
          .in_a   (sa_dr_cs_even_s1),
          .in_b   (sa_dr_cs_odd_s1),
          .out_sum(ck_cs)
      );

      rzf_acc_add u_final_ca (
          .clk    (clk),
          .in_a   (sa_dr_ca_even_s1),
          .in_b   (sa_dr_ca_odd_s1),
          .out_sum(ck_ca)
      );

      assign ck_valid = sa_out_push;
      assign ck_qflag = sa_dr_qflag_pipe[ADD_STAGES];
      assign ck_kflag = sa_dr_kflag_pipe[ADD_STAGES];
      assign ck_perr  = sa_dr_perr_pipe[ADD_STAGES];
    end else begin : g_plain
      /* verilator lint_off UNUSEDSIGNAL */
      wire sa_unused = ^{
        sa_cs_acc, sa_ca_acc, sa_row_qflag, sa_row_perr, sa_set_kflag, sa_cap_flag, sa_cap_flag_bank
      };
      /* verilator lint_on UNUSEDSIGNAL */

      assign ck_valid = 1'b0;
      assign ck_cs = {RZF_FP32_W{1'b0}};
      assign ck_ca = {RZF_FP32_W{1'b0}};
      assign ck_qflag = 1'b0;
      assign ck_kflag = 1'b0;
      assign ck_perr = 1'b0;
    end
  endgenerate

  assign ck_row = sa_dr_row_pipe[RZF_ROW_W*ADD_STAGES-1-:RZF_ROW_W];
  assign ck_tag = sa_dr_cmd_pipe[ADD_STAGES-1][RZF_CMD_TAG_LSB+:RZF_TAG_W];
  assign ck_scores = sa_dr_sum;

endmodule
