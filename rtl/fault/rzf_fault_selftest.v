// Comparator self-test. Once SELFTEST.START is set and the queue is idle we
// visit the lockstep pairs in order, pulse ls_selftest of each built one and
// watch its ls_mismatch for eight cycles, then leave three more cycles for the
// mismatch to fall before the next pair. The pair under test is masked from
// the error path for the whole visit.
module rzf_fault_selftest #(
    parameter [4:0] LS_BUILT = 5'b01000
) (
    clk,
    rst_n,
    reg_selftest_run,
    jq_busy,
    ls_mismatch,
    ls_selftest,
    st_mask,
    st_fired,
    st_pass,
    st_fail,
    st_done
);
  `include "rzf_params.vh"

  localparam PAIR_W = RZF_LS_PAIRS;
  localparam PAIR_INDEX_W = 3;
  localparam COUNT_W = 4;
  localparam [COUNT_W-1:0] WATCH_LAST = 4'd8;
  localparam [COUNT_W-1:0] VISIT_LAST = 4'd11;
  localparam [PAIR_INDEX_W-1:0] PAIR_LAST = PAIR_W - 1;

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_RUN = 2'd1;
  localparam [STATE_W-1:0] ST_DONE = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire reg_selftest_run;
  input wire jq_busy;
  input wire [PAIR_W-1:0] ls_mismatch;
  output wire [PAIR_W-1:0] ls_selftest;
  output wire [PAIR_W-1:0] st_mask;
  output reg st_fired;
  output reg st_pass;
  output reg st_fail;
  output reg st_done;

  reg [STATE_W-1:0] st_state;
  reg [PAIR_INDEX_W-1:0] st_pair;
  reg [COUNT_W-1:0] st_count;
  reg st_pair_fired;
  reg st_all_fired;

  wire [PAIR_W-1:0] st_pair_onehot = {{(PAIR_W - 1) {1'b0}}, 1'b1} << st_pair;
  wire st_running = st_state == ST_RUN;
  wire st_built = |(st_pair_onehot & LS_BUILT);
  wire st_watch = (st_count != {COUNT_W{1'b0}}) & (st_count <= WATCH_LAST);
  wire st_hit = st_running & st_built & st_watch & ~st_pair_fired & (|(ls_mismatch & st_pair_onehot));
  wire st_visit_end = st_running & (~st_built | (st_count == VISIT_LAST));
  wire st_all_nxt = st_all_fired & (~st_built | st_pair_fired | st_hit);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_state <= ST_IDLE;
      st_pair <= {PAIR_INDEX_W{1'b0}};
      st_count <= {COUNT_W{1'b0}};
      st_pair_fired <= 1'b0;
      st_all_fired <= 1'b0;
      st_fired <= 1'b0;
      st_pass <= 1'b0;
      st_fail <= 1'b0;
      st_done <= 1'b0;
    end else begin
      st_fired <= st_hit;
      st_pass  <= 1'b0;
      st_fail  <= 1'b0;
      st_done  <= 1'b0;
      case (st_state)
        ST_IDLE: begin
          st_pair <= {PAIR_INDEX_W{1'b0}};
          st_count <= {COUNT_W{1'b0}};
          st_pair_fired <= 1'b0;
          st_all_fired <= 1'b1;
          if (reg_selftest_run & ~jq_busy) begin
            st_state <= ST_RUN;
          end
        end
        ST_RUN: begin
          st_count <= st_count + 1'b1;
          st_pair_fired <= st_pair_fired | st_hit;
          if (st_visit_end) begin
            st_count <= {COUNT_W{1'b0}};
            st_pair_fired <= 1'b0;
            st_all_fired <= st_all_nxt;
            st_pair <= st_pair + 1'b1;
            if (st_pair == PAIR_LAST) begin
              st_state <= ST_DONE;
              st_pass  <= st_all_nxt;
              st_fail  <= ~st_all_nxt;
              st_done  <= 1'b1;
            end
          end
        end
        // START still reads 1 in this cycle, so we wait one cycle here.
        default: st_state <= ST_IDLE;
      endcase
    end
  end

  assign ls_selftest = (st_running & (st_count == {COUNT_W{1'b0}})) ? (st_pair_onehot & LS_BUILT) : {PAIR_W{1'b0}};
  assign st_mask = st_running ? st_pair_onehot : {PAIR_W{1'b0}};

endmodule
