// Injection sequencer. Once INJ_CTRL.ARM is seen it waits for the next slice
// issue, then INJ_CTRL's delay in cycles, and then sends the request of the
// target: a one-cycle pulse to a lockstep pair or a checksum comparison, or
// the scratchpad's arm, held until the scratchpad has made the flip. The done
// pulse clears ARM in the register file; clearing ARM first abandons the
// injection without a done.
module rzf_fault_inject (
    clk,
    rst_n,
    reg_inj_ctrl,
    reg_inj_mask,
    reg_inj_addr,
    slc_fire,
    spad_inj_arm,
    spad_inj_region,
    spad_inj_addr,
    spad_inj_group,
    spad_inj_mask,
    spad_inj_done,
    ls_inject_cmp,
    ls_inject_shadow,
    inj_chk_score,
    inj_chk_out,
    inj_done
);
  `include "rzf_params.vh"
  `include "rzf_regs.vh"

  localparam DW = RZF_AXIL_DATA_W;
  localparam PAIR_W = RZF_LS_PAIRS;

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] INJ_IDLE = 3'd0;
  localparam [STATE_W-1:0] INJ_WAIT_SLICE = 3'd1;
  localparam [STATE_W-1:0] INJ_DELAY = 3'd2;
  localparam [STATE_W-1:0] INJ_SPAD = 3'd3;
  localparam [STATE_W-1:0] INJ_DONE = 3'd4;

  input wire clk;
  input wire rst_n;
  // Only the fields are read.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [DW-1:0] reg_inj_ctrl;
  input wire [DW-1:0] reg_inj_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [DW-1:0] reg_inj_mask;
  input wire slc_fire;
  output reg spad_inj_arm;
  output reg [RZF_REGION_W-1:0] spad_inj_region;
  output reg [RZF_INJ_ADDR_WORD_W-1:0] spad_inj_addr;
  output reg [RZF_INJ_ADDR_GROUP_W-1:0] spad_inj_group;
  output reg [DW-1:0] spad_inj_mask;
  input wire spad_inj_done;
  output reg [PAIR_W-1:0] ls_inject_cmp;
  output reg [PAIR_W-1:0] ls_inject_shadow;
  output reg inj_chk_score;
  output reg inj_chk_out;
  output reg inj_done;

  reg [STATE_W-1:0] inj_state;
  reg [RZF_INJ_DELAY_W-1:0] inj_count;

  wire inj_arm = reg_inj_ctrl[RZF_INJ_ARM_BIT];
  wire [RZF_INJ_TARGET_W-1:0] inj_target = reg_inj_ctrl[RZF_INJ_TARGET_LSB+:RZF_INJ_TARGET_W];
  wire [RZF_INJ_UNIT_W-1:0] inj_unit = reg_inj_ctrl[RZF_INJ_UNIT_LSB+:RZF_INJ_UNIT_W];
  wire [RZF_INJ_DELAY_W-1:0] inj_delay = reg_inj_ctrl[RZF_INJ_DELAY_LSB+:RZF_INJ_DELAY_W];

  // Pair select, unit u driving bit u - 1
  wire inj_unit_pair = (inj_unit >= RZF_INJ_U_SEQ) & (inj_unit <= RZF_INJ_U_NORM);
  wire [RZF_INJ_UNIT_W-1:0] inj_pair_index = inj_unit - RZF_INJ_U_SEQ;
  wire [PAIR_W-1:0] inj_pair_onehot = inj_unit_pair ? ({{(PAIR_W - 1) {1'b0}}, 1'b1} << inj_pair_index) : {PAIR_W{1'b0}};

  // The request leaves 1 + delay cycles after the slice issue.
  localparam [RZF_INJ_DELAY_W-1:0] DELAY_LAST = 1;
  wire inj_send = ((inj_state == INJ_WAIT_SLICE) & slc_fire & (inj_delay == {RZF_INJ_DELAY_W{1'b0}})) |
      ((inj_state == INJ_DELAY) & (inj_count == DELAY_LAST));
  wire inj_to_spad = inj_send & (inj_target == RZF_INJ_T_SPAD);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inj_state <= INJ_IDLE;
      inj_count <= {RZF_INJ_DELAY_W{1'b0}};
    end else if (~inj_arm & (inj_state != INJ_DONE)) begin
      inj_state <= INJ_IDLE;
    end else begin
      case (inj_state)
        INJ_IDLE: inj_state <= INJ_WAIT_SLICE;
        INJ_WAIT_SLICE: begin
          inj_count <= inj_delay;
          if (inj_send) begin
            inj_state <= inj_to_spad ? INJ_SPAD : INJ_DONE;
          end else if (slc_fire) begin
            inj_state <= INJ_DELAY;
          end
        end
        INJ_DELAY: begin
          inj_count <= inj_count - 1'b1;
          if (inj_send) begin
            inj_state <= inj_to_spad ? INJ_SPAD : INJ_DONE;
          end
        end
        INJ_SPAD: begin
          if (spad_inj_done) begin
            inj_state <= INJ_DONE;
          end
        end
        default:  inj_state <= INJ_IDLE;
      endcase
    end
  end

  // Requests
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_inj_arm <= 1'b0;
      spad_inj_region <= RZF_REGION_Q;
      spad_inj_addr <= {RZF_INJ_ADDR_WORD_W{1'b0}};
      spad_inj_group <= {RZF_INJ_ADDR_GROUP_W{1'b0}};
      spad_inj_mask <= {DW{1'b0}};
      ls_inject_cmp <= {PAIR_W{1'b0}};
      ls_inject_shadow <= {PAIR_W{1'b0}};
      inj_chk_score <= 1'b0;
      inj_chk_out <= 1'b0;
      inj_done <= 1'b0;
    end else begin
      if (inj_to_spad) begin
        spad_inj_region <= reg_inj_addr[RZF_INJ_ADDR_REGION_LSB+:RZF_REGION_W];
        spad_inj_addr   <= reg_inj_addr[RZF_INJ_ADDR_WORD_LSB+:RZF_INJ_ADDR_WORD_W];
        spad_inj_group  <= reg_inj_addr[RZF_INJ_ADDR_GROUP_LSB+:RZF_INJ_ADDR_GROUP_W];
        spad_inj_mask   <= reg_inj_mask;
      end
      spad_inj_arm <= inj_arm & (inj_to_spad | ((inj_state == INJ_SPAD) & ~spad_inj_done));
      ls_inject_cmp <= (inj_send & (inj_target == RZF_INJ_T_CMP)) ? inj_pair_onehot : {PAIR_W{1'b0}};
      ls_inject_shadow <= (inj_send & (inj_target == RZF_INJ_T_SHADOW)) ? inj_pair_onehot : {PAIR_W{1'b0}};
      inj_chk_score <= inj_send & (inj_target == RZF_INJ_T_CHECK) & (inj_unit == RZF_INJ_U_SCORE);
      inj_chk_out <= inj_send & (inj_target == RZF_INJ_T_CHECK) & (inj_unit == RZF_INJ_U_OUT);
      inj_done <= inj_arm & ((inj_send & (inj_target != RZF_INJ_T_SPAD)) | ((inj_state == INJ_SPAD) & spad_inj_done));
    end
  end

endmodule
