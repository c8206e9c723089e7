// Score buffer and drain. Each of the two banks holds both partial sums of
// all 256 PEs for one slice. A bank is claimed when its slice starts the last
// chunk, filled by the two capture cycles, and drained one row a cycle
// through sixteen adders that add the two partial sums. Rows wait for the
// softmax in a FIFO, and a row is only read from its bank when the FIFO is
// sure to have room for it.
module rzf_score_drain (
    clk,
    rst_n,
    eng_clear,
    sa_pe_acc,
    sa_cap_first,
    sa_cap_second,
    sa_cap_bank,
    sa_alloc_valid,
    sa_alloc_bank,
    sa_alloc_cmd,
    sa_bank_free,
    sc_valid,
    sc_ready,
    sc_row,
    sc_data,
    sc_cmd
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
  localparam OUT_W = RZF_CMD_W + RZF_ROW_W + ROW_BITS;
  localparam BANKS = 2;
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] BANK_FREE = 2'd0;
  localparam [STATE_W-1:0] BANK_CLAIMED = 2'd1;
  localparam [STATE_W-1:0] BANK_FULL = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire eng_clear;
  input wire [ALL_BITS-1:0] sa_pe_acc;
  input wire sa_cap_first;
  input wire sa_cap_second;
  input wire sa_cap_bank;
  input wire sa_alloc_valid;
  input wire sa_alloc_bank;
  input wire [RZF_CMD_W-1:0] sa_alloc_cmd;
  output wire [BANKS-1:0] sa_bank_free;
  output wire sc_valid;
  input wire sc_ready;
  output wire [RZF_ROW_W-1:0] sc_row;
  output wire [ROW_BITS-1:0] sc_data;
  output wire [RZF_CMD_W-1:0] sc_cmd;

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
  wire sa_out_pop = sc_valid & sc_ready;
  wire sa_dr_go = (sa_bank_state[sa_dr_bank] == BANK_FULL) & (sa_dr_owed != CREDITS);
  wire sa_dr_last = sa_dr_row == {RZF_ROW_W{1'b1}};

  integer bank;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sa_bank_state[0] <= BANK_FREE;
      sa_bank_state[1] <= BANK_FREE;
      sa_dr_bank <= 1'b0;
      sa_dr_row <= {RZF_ROW_W{1'b0}};
      sa_dr_owed <= {CREDIT_W{1'b0}};
    end else if (eng_clear) begin
      sa_bank_state[0] <= BANK_FREE;
      sa_bank_state[1] <= BANK_FREE;
      sa_dr_bank <= 1'b0;
      sa_dr_row <= {RZF_ROW_W{1'b0}};
      sa_dr_owed <= {CREDIT_W{1'b0}};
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
    end else if (eng_clear) begin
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

  // Rows waiting for the softmax
  wire [OUT_W-1:0] sa_out_data;
  // The credit count above keeps the FIFO from filling, so in_ready and the
  // occupancy count are only watched by the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire sa_out_in_ready;
  wire [$clog2(OUT_DEPTH):0] sa_out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  rzf_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(sa_dr_valid_pipe[ADD_STAGES-1]),
      .in_ready(sa_out_in_ready),
      .in_data({
        sa_dr_cmd_pipe[ADD_STAGES-1], sa_dr_row_pipe[RZF_ROW_W*ADD_STAGES-1-:RZF_ROW_W], sa_dr_sum
      }),
      .out_valid(sc_valid),
      .out_ready(sc_ready),
      .out_data(sa_out_data),
      .count(sa_out_count)
  );

  assign sc_cmd  = sa_out_data[OUT_W-1-:RZF_CMD_W];
  assign sc_row  = sa_out_data[ROW_BITS+:RZF_ROW_W];
  assign sc_data = sa_out_data[ROW_BITS-1:0];

endmodule
