// Fault-collector event queue. Every class keeps a saturating count of the
// events it still owes, and each cycle the highest-ranked class with an event
// owed, counting the ones arriving in that cycle, sends one. The rank is the
// order of the class list: corrected ECC, score and output checks, lockstep,
// deadline, refetch, uncorrectable data, self-test and fatal last.
module rzf_fault_events (
    clk,
    rst_n,
    arr_corrected,
    arr_score,
    arr_out,
    arr_lockstep,
    arr_deadline,
    arr_refetch,
    arr_uncorrectable,
    arr_selftest,
    arr_fatal,
    ev_valid,
    ev_class
);
  `include "rzf_status.vh"

  localparam CORR_ARR_W = 6;
  localparam CORR_CNT_W = 10;
  localparam CNT_W = 3;
  localparam REFETCH_ARR_W = 2;
  localparam LOCKSTEP_ARR_W = 3;
  localparam CLASSES = 9;
  localparam [CORR_CNT_W-1:0] CORR_MAX = {CORR_CNT_W{1'b1}};
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};

  // Class of each rank
  localparam [CLASSES*RZF_FCLASS_W-1:0] RANK_CLASS = {
    RZF_FC_FATAL,
    RZF_FC_SELFTEST,
    RZF_FC_UNCORRECTABLE,
    RZF_FC_REFETCH,
    RZF_FC_DEADLINE,
    RZF_FC_LOCKSTEP,
    RZF_FC_OUT_CHECKSUM,
    RZF_FC_SCORE_CHECKSUM,
    RZF_FC_ECC_CORRECTED
  };

  input wire clk;
  input wire rst_n;
  input wire [CORR_ARR_W-1:0] arr_corrected;
  input wire arr_score;
  input wire [1:0] arr_out;
  input wire [LOCKSTEP_ARR_W-1:0] arr_lockstep;
  input wire arr_deadline;
  input wire [REFETCH_ARR_W-1:0] arr_refetch;
  input wire arr_uncorrectable;
  input wire arr_selftest;
  input wire arr_fatal;
  output reg ev_valid;
  output reg [RZF_FCLASS_W-1:0] ev_class;

  reg [CORR_CNT_W-1:0] evq_corr_cnt;
  reg [(CLASSES-1)*CNT_W-1:0] evq_cnt;

  // Arrivals of the one-count classes, rank 1 upwards
  wire [(CLASSES-1)*CNT_W-1:0] evq_arr = {
    {(CNT_W - 1) {1'b0}},
    arr_fatal,
    {(CNT_W - 1) {1'b0}},
    arr_selftest,
    {(CNT_W - 1) {1'b0}},
    arr_uncorrectable,
    {(CNT_W - REFETCH_ARR_W) {1'b0}},
    arr_refetch,
    {(CNT_W - 1) {1'b0}},
    arr_deadline,
    {(CNT_W - LOCKSTEP_ARR_W) {1'b0}},
    arr_lockstep,
    {(CNT_W - 2) {1'b0}},
    arr_out,
    {(CNT_W - 1) {1'b0}},
    arr_score
  };

  // Grant to the lowest owed rank
  wire [CLASSES-1:0] evq_owed;
  assign evq_owed[0] = (evq_corr_cnt != {CORR_CNT_W{1'b0}}) | (arr_corrected != {CORR_ARR_W{1'b0}});

  genvar rank;
  generate
    for (rank = 1; rank < CLASSES; rank = rank + 1) begin : g_owed
      assign evq_owed[rank] = (evq_cnt[(rank-1)*CNT_W+:CNT_W] != {CNT_W{1'b0}}) |
          (evq_arr[(rank-1)*CNT_W+:CNT_W] != {CNT_W{1'b0}});
    end
  endgenerate

  wire [CLASSES-1:0] evq_grant = evq_owed & (~evq_owed + 1'b1);

  reg [RZF_FCLASS_W-1:0] evq_grant_class;
  integer index;
  always @(*) begin
    evq_grant_class = RZF_FC_NONE;
    for (index = 0; index < CLASSES; index = index + 1) begin
      if (evq_grant[index]) begin
        evq_grant_class = RANK_CLASS[index*RZF_FCLASS_W+:RZF_FCLASS_W];
      end
    end
  end

  // Count updates; a grant never exceeds what is owed, so nothing wraps below 0
  wire [CORR_CNT_W:0] evq_corr_sum = {1'b0, evq_corr_cnt} + {{(CORR_CNT_W + 1 - CORR_ARR_W) {1'b0}}, arr_corrected}
      - {{CORR_CNT_W{1'b0}}, evq_grant[0]};
  wire [CORR_CNT_W-1:0] evq_corr_nxt = evq_corr_sum[CORR_CNT_W] ? CORR_MAX : evq_corr_sum[CORR_CNT_W-1:0];

  wire [(CLASSES-1)*CNT_W-1:0] evq_cnt_nxt;
  generate
    for (rank = 1; rank < CLASSES; rank = rank + 1) begin : g_count
      wire [CNT_W:0] sum = {1'b0, evq_cnt[(rank-1)*CNT_W+:CNT_W]} + {1'b0, evq_arr[(rank-1)*CNT_W+:CNT_W]}
          - {{CNT_W{1'b0}}, evq_grant[rank]};
      assign evq_cnt_nxt[(rank-1)*CNT_W+:CNT_W] = sum[CNT_W] ? CNT_MAX : sum[CNT_W-1:0];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evq_corr_cnt <= {CORR_CNT_W{1'b0}};
      evq_cnt <= {((CLASSES - 1) * CNT_W) {1'b0}};
      ev_valid <= 1'b0;
      ev_class <= RZF_FC_NONE;
    end else begin
      evq_corr_cnt <= evq_corr_nxt;
      evq_cnt <= evq_cnt_nxt;
      ev_valid <= |evq_owed;
      ev_class <= evq_grant_class;
    end
  end

endmodule
