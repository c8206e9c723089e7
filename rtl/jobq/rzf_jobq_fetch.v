// Descriptor fetch of the job queue: one 128-byte read at a time, and the
// prefetch buffer's flags until the descriptor is taken. A descriptor that
// arrives while the queue is closed is dropped.
module rzf_jobq_fetch (
    clk,
    rst_n,
    reg_ring_base,
    fetch_slot,
    fetch_start,
    queue_open,
    take,
    dsc_req_valid,
    dsc_req_ready,
    dsc_req_addr,
    dsc_rsp_valid,
    dsc_rsp_last,
    dsc_rsp_err,
    fetch_busy,
    next_valid,
    next_rd_err,
    next_checked,
    fetch_state
);
  `include "rzf_params.vh"
  `include "rzf_regs.vh"

  localparam IDX_W = RZF_RING_IDX_W;
  localparam DESC_SHIFT = 7;
  localparam CHECK_STAGES = 2;
  localparam STATE_W = 7 + CHECK_STAGES + RZF_ADDR_W;

  input wire clk;
  input wire rst_n;
  input wire [RZF_ADDR_W-1:0] reg_ring_base;
  input wire [IDX_W-1:0] fetch_slot;
  input wire fetch_start;
  input wire queue_open;
  input wire take;
  output wire dsc_req_valid;
  input wire dsc_req_ready;
  output wire [RZF_ADDR_W-1:0] dsc_req_addr;
  input wire dsc_rsp_valid;
  input wire dsc_rsp_last;
  input wire dsc_rsp_err;
  output reg fetch_busy;
  output reg next_valid;
  output reg next_rd_err;
  output reg next_checked;
  output wire [STATE_W-1:0] fetch_state;

  reg fetch_drop;
  reg fetch_err;
  reg dsc_req_valid_q;
  reg [RZF_ADDR_W-1:0] dsc_req_addr_q;
  reg [CHECK_STAGES-1:0] next_check_wait;

  wire dsc_req_fire = dsc_req_valid_q & dsc_req_ready;
  wire dsc_rsp_end = dsc_rsp_valid & dsc_rsp_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_busy <= 1'b0;
      fetch_drop <= 1'b0;
      fetch_err <= 1'b0;
      dsc_req_valid_q <= 1'b0;
      dsc_req_addr_q <= {RZF_ADDR_W{1'b0}};
      next_valid <= 1'b0;
      next_rd_err <= 1'b0;
      next_check_wait <= {CHECK_STAGES{1'b0}};
      next_checked <= 1'b0;
    end else begin
      if (fetch_start) begin
        fetch_busy <= 1'b1;
        fetch_drop <= 1'b0;
        fetch_err <= 1'b0;
        dsc_req_valid_q <= 1'b1;
        dsc_req_addr_q <= reg_ring_base + ({{(RZF_ADDR_W - IDX_W) {1'b0}}, fetch_slot} << DESC_SHIFT);
      end else if (dsc_req_fire) begin
        dsc_req_valid_q <= 1'b0;
      end

      if (fetch_busy & dsc_rsp_valid) begin
        fetch_err <= fetch_err | dsc_rsp_err;
      end
      if (fetch_busy & dsc_rsp_end) begin
        fetch_busy <= 1'b0;
      end

      // A dropped descriptor is fetched again when the queue opens.
      next_check_wait <= {next_check_wait[CHECK_STAGES-2:0], 1'b0};
      if (~queue_open) begin
        next_valid <= 1'b0;
        next_checked <= 1'b0;
        next_check_wait <= {CHECK_STAGES{1'b0}};
        if (fetch_busy) begin
          fetch_drop <= 1'b1;
        end
      end else if (take) begin
        next_valid   <= 1'b0;
        next_checked <= 1'b0;
      end else if (fetch_busy & dsc_rsp_end & ~fetch_drop) begin
        next_valid <= 1'b1;
        next_rd_err <= fetch_err | dsc_rsp_err;
        next_check_wait <= {{(CHECK_STAGES - 1) {1'b0}}, 1'b1};
      end else if (next_check_wait[CHECK_STAGES-1]) begin
        next_checked <= 1'b1;
      end
    end
  end

  assign dsc_req_valid = dsc_req_valid_q;
  assign dsc_req_addr = dsc_req_addr_q;

  assign fetch_state = {
    fetch_busy,
    fetch_drop,
    fetch_err,
    dsc_req_valid_q,
    next_valid,
    next_rd_err,
    next_checked,
    next_check_wait,
    dsc_req_addr_q
  };

endmodule
