// Comparator self-test. Once SELFTEST.START is set and the queue is idle we
// visit the five lockstep pairs and then the job queue's controller
// comparator, and pulse the self-test of each built one. Its comparator walks
// a difference through every node of its tree and reports a failed step by
// holding its output high in a report window. A comparator passes when its
// unit reports the walk's first mismatch within eight cycles and nothing in
// the report window. The unit under test is masked from the error path only
// in its comparator's walk and report, as the sequencer pair counts them.
module rzf_fault_selftest #(
    parameter [4:0] LS_BUILT = 5'b01000,
    parameter JQ_BUILT = 1
) (
    clk,
    rst_n,
    reg_selftest_run,
    jq_busy,
    ls_mismatch,
    jq_st_mismatch,
    ls_selftest,
    jq_selftest,
    st_mask,
    st_active,
    st_fired,
    st_pass,
    st_fail,
    st_done,
    st_unit_pass,
    st_unit_fail
);
  `include "rzf_params.vh"

  localparam PAIR_W = RZF_LS_PAIRS;
  localparam UNITS = RZF_LS_ST_UNITS;
  localparam UNIT_INDEX_W = 3;
  localparam COUNT_W = 8;
  localparam [COUNT_W-1:0] WATCH_LAST = 8'd8;
  localparam [COUNT_W-1:0] REPORT_FIRST = RZF_LS_ST_REPORT;
  localparam [COUNT_W-1:0] REPORT_LAST = RZF_LS_ST_REPORT + RZF_LS_ST_REPORT_LEN + 2;
  localparam [COUNT_W-1:0] VISIT_LAST = RZF_LS_ST_CYCLES + 8;
  localparam [COUNT_W-1:0] WINDOW_LAST = RZF_LS_ST_CYCLES - 1;
  localparam [UNIT_INDEX_W-1:0] UNIT_LAST = UNITS - 1;
  localparam [UNITS-1:0] BUILT = {JQ_BUILT != 0, LS_BUILT};

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_RUN = 2'd1;
  localparam [STATE_W-1:0] ST_DONE = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire reg_selftest_run;
  input wire jq_busy;
  input wire [PAIR_W-1:0] ls_mismatch;
  input wire jq_st_mismatch;
  output wire [PAIR_W-1:0] ls_selftest;
  output wire jq_selftest;
  output reg [PAIR_W-1:0] st_mask;
  output wire st_active;
  output reg st_fired;
  output reg st_pass;
  output reg st_fail;
  output reg st_done;
  output reg [UNITS-1:0] st_unit_pass;
  output reg [UNITS-1:0] st_unit_fail;

  reg [STATE_W-1:0] st_state;
  reg [UNIT_INDEX_W-1:0] st_unit;
  reg [COUNT_W-1:0] st_count;
  reg st_seen;
  reg st_reported;
  reg st_all_passed;

  wire [UNITS-1:0] st_unit_onehot = {{(UNITS - 1) {1'b0}}, 1'b1} << st_unit;
  wire st_running = st_state == ST_RUN;
  wire st_built = |(st_unit_onehot & BUILT);
  wire [UNITS-1:0] st_reports = {jq_st_mismatch, ls_mismatch};
  wire st_high = |(st_reports & st_unit_onehot);
  wire st_watch = (st_count != {COUNT_W{1'b0}}) & (st_count <= WATCH_LAST);
  wire st_in_report = (st_count >= REPORT_FIRST) & (st_count <= REPORT_LAST);
  wire st_visit_end = st_running & (~st_built | (st_count == VISIT_LAST));
  wire st_seen_nxt = st_seen | (st_watch & st_high);
  wire st_reported_nxt = st_reported | (st_in_report & st_high);
  wire st_unit_ok = st_seen_nxt & ~st_reported_nxt;
  wire st_all_nxt = st_all_passed & (~st_built | st_unit_ok);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_state <= ST_IDLE;
      st_unit <= {UNIT_INDEX_W{1'b0}};
      st_count <= {COUNT_W{1'b0}};
      st_seen <= 1'b0;
      st_reported <= 1'b0;
      st_all_passed <= 1'b0;
      st_fired <= 1'b0;
      st_pass <= 1'b0;
      st_fail <= 1'b0;
      st_done <= 1'b0;
      st_unit_pass <= {UNITS{1'b0}};
      st_unit_fail <= {UNITS{1'b0}};
    end else begin
      st_fired <= 1'b0;
      st_pass  <= 1'b0;
      st_fail  <= 1'b0;
      st_done  <= 1'b0;
      case (st_state)
        ST_IDLE: begin
          st_unit <= {UNIT_INDEX_W{1'b0}};
          st_count <= {COUNT_W{1'b0}};
          st_seen <= 1'b0;
          st_reported <= 1'b0;
          st_all_passed <= 1'b1;
          if (reg_selftest_run & ~jq_busy) begin
            st_state <= ST_RUN;
            st_unit_pass <= {UNITS{1'b0}};
            st_unit_fail <= {UNITS{1'b0}};
          end
        end
        ST_RUN: begin
          st_count <= st_count + 1'b1;
          st_seen <= st_seen_nxt;
          st_reported <= st_reported_nxt;
          if (st_visit_end) begin
            st_count <= {COUNT_W{1'b0}};
            st_seen <= 1'b0;
            st_reported <= 1'b0;
            st_all_passed <= st_all_nxt;
            st_unit <= st_unit + 1'b1;
            st_fired <= st_built & st_unit_ok;
            st_unit_pass <= st_unit_pass | (st_built & st_unit_ok ? st_unit_onehot : {UNITS{1'b0}});
            st_unit_fail <= st_unit_fail | (st_built & ~st_unit_ok ? st_unit_onehot : {UNITS{1'b0}});
            if (st_unit == UNIT_LAST) begin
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

  wire st_pulse = st_running & st_built & (st_count == {COUNT_W{1'b0}});

  // Mask of the pair under test, from the cycle after its pulse to the last
  // cycle of its comparator's window. A real mismatch after that must reach
  // the error path, because the pair itself takes it as a fault again.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_mask <= {PAIR_W{1'b0}};
    end else if (st_pulse) begin
      st_mask <= st_unit_onehot[PAIR_W-1:0];
    end else if (~st_running | (st_count == WINDOW_LAST)) begin
      st_mask <= {PAIR_W{1'b0}};
    end
  end

  assign st_active = st_state != ST_IDLE;
  assign ls_selftest = st_pulse ? st_unit_onehot[PAIR_W-1:0] : {PAIR_W{1'b0}};
  assign jq_selftest = st_pulse & st_unit_onehot[UNITS-1];

endmodule
