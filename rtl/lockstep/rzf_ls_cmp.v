// Lockstep comparator. The two vectors are XORed and reduced by a two-level
// registered OR tree, 64 bits per group in the first level and up to 64
// groups in the second, so ls_mismatch follows a difference by exactly two
// cycles. cmp_enable masks every difference, the flip of ls_inject_cmp
// included. An ls_selftest pulse starts a walk that drives a difference
// through every XOR and OR node of the tree and checks every group flop and
// ls_mismatch on the way; a comparator that fails any step holds ls_mismatch
// high for a report window after the walk.
module rzf_ls_cmp #(
    parameter WIDTH = 64
) (
    input wire clk,
    input wire rst_n,
    input wire cmp_enable,
    input wire [WIDTH-1:0] cmp_main,
    input wire [WIDTH-1:0] cmp_shadow,
    input wire ls_selftest,
    input wire ls_inject_cmp,
    output reg ls_mismatch
);
  `include "rzf_params.vh"

  localparam FANIN = 64;
  localparam GROUPS = (WIDTH + FANIN - 1) / FANIN;
  localparam LAST_MEMBERS = WIDTH - FANIN * (GROUPS - 1);
  localparam MEMBER_W = 6;
  localparam [MEMBER_W:0] LAST_COUNT = LAST_MEMBERS[MEMBER_W:0];
  localparam COUNT_W = 8;
  localparam [COUNT_W-1:0] WALK_LAST = RZF_LS_ST_STEPS;
  localparam [COUNT_W-1:0] REPORT_FIRST = RZF_LS_ST_REPORT - 2;
  localparam [COUNT_W-1:0] REPORT_LAST = RZF_LS_ST_REPORT + RZF_LS_ST_REPORT_LEN - 3;
  localparam [COUNT_W-1:0] VISIT_LAST = RZF_LS_ST_CYCLES - 1;

  generate
    if (WIDTH < 1 || GROUPS > FANIN) begin : g_width_check
      rzf_ls_cmp_error_width_over_4096_bits u_width_error ();
    end
    if (RZF_LS_CMP_LAT != 2) begin : g_latency_check
      rzf_ls_cmp_error_latency_is_two_levels u_latency_error ();
    end
    if (RZF_LS_ST_STEPS != 2 * FANIN || RZF_LS_ST_REPORT < RZF_LS_ST_STEPS + 5 ||
        RZF_LS_ST_CYCLES < RZF_LS_ST_REPORT + RZF_LS_ST_REPORT_LEN) begin : g_walk_check
      rzf_ls_cmp_error_walk_timing u_walk_error ();
    end
  endgenerate

  // Self-test walk. Cycle k after the pulse (k = 1 to 128) carries step
  // k - 1: steps 0 to 63 flip member k - 1 of every group, steps 64 to 127
  // flip member 0 of group k - 65 alone.
  reg [COUNT_W-1:0] st_count;
  reg [FANIN-1:0] st_member_q;
  reg [GROUPS-1:0] st_group_q;
  reg [GROUPS-1:0] st_expect_s1;
  reg st_any_s2;
  reg st_fail;
  reg st_force_q;

  wire st_idle = st_count == {COUNT_W{1'b0}};
  wire st_start = st_idle & ls_selftest;
  wire [COUNT_W-1:0] st_step_next = st_start ? {COUNT_W{1'b0}} : st_count;
  wire st_step_live = st_start | (~st_idle & (st_count < WALK_LAST));
  wire st_level_two = st_step_next[MEMBER_W];
  wire [MEMBER_W-1:0] st_index = st_step_next[MEMBER_W-1:0];

  reg [FANIN-1:0] st_member_next;
  reg [GROUPS-1:0] st_group_next;
  integer group;
  integer member;

  always @(*) begin
    st_member_next = {FANIN{1'b0}};
    st_group_next  = {GROUPS{1'b0}};
    if (st_step_live) begin
      for (member = 0; member < FANIN; member = member + 1) begin
        st_member_next[member] = st_level_two ? (member == 0) : (st_index == member[MEMBER_W-1:0]);
      end
      for (group = 0; group < GROUPS; group = group + 1) begin
        if (st_level_two) begin
          st_group_next[group] = st_index == group[MEMBER_W-1:0];
        end else begin
          st_group_next[group] = (group < GROUPS - 1) | ({1'b0, st_index} < LAST_COUNT);
        end
      end
    end
  end

  // Difference, with the self-test flip and the injection on the main side
  wire [WIDTH-1:0] cmp_main_flipped;
  wire [WIDTH-1:0] cmp_diff = cmp_main_flipped ^ cmp_shadow;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin : g_flip
      wire st_flip = st_member_q[bit_index%FANIN] & st_group_q[bit_index/FANIN];
      if (bit_index == 0) begin : g_inject
        assign cmp_main_flipped[bit_index] = cmp_main[bit_index] ^ st_flip ^ ls_inject_cmp;
      end else begin : g_plain
        assign cmp_main_flipped[bit_index] = cmp_main[bit_index] ^ st_flip;
      end
    end
  endgenerate

  // First level, with the enable applied to the group results
  reg [GROUPS-1:0] cmp_group_next;
  reg [GROUPS-1:0] cmp_group_s1;

  always @(*) begin
    cmp_group_next = {GROUPS{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      for (member = 0; member < FANIN; member = member + 1) begin
        if (FANIN * group + member < WIDTH) begin
          cmp_group_next[group] = cmp_group_next[group] | cmp_diff[FANIN*group+member];
        end
      end
      cmp_group_next[group] = cmp_group_next[group] & cmp_enable;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_group_s1 <= {GROUPS{1'b0}};
    end else begin
      cmp_group_s1 <= cmp_group_next;
    end
  end

  // Second level, and the report of a failed walk
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ls_mismatch <= 1'b0;
    end else begin
      ls_mismatch <= (|cmp_group_s1) | st_force_q;
    end
  end

  // Walk checks: every flipped group flop one cycle after its step, and
  // ls_mismatch one cycle later
  wire st_group_bad = |(st_expect_s1 & ~cmp_group_s1);
  wire st_out_bad = st_any_s2 & ~ls_mismatch;
  wire st_report = st_fail & (st_count >= REPORT_FIRST) & (st_count <= REPORT_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_count <= {COUNT_W{1'b0}};
      st_member_q <= {FANIN{1'b0}};
      st_group_q <= {GROUPS{1'b0}};
      st_expect_s1 <= {GROUPS{1'b0}};
      st_any_s2 <= 1'b0;
      st_fail <= 1'b0;
      st_force_q <= 1'b0;
    end else begin
      if (st_start) begin
        st_count <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
      end else if (st_count == VISIT_LAST) begin
        st_count <= {COUNT_W{1'b0}};
      end else if (~st_idle) begin
        st_count <= st_count + 1'b1;
      end
      st_member_q <= st_member_next;
      st_group_q <= st_group_next;
      st_expect_s1 <= st_group_q;
      st_any_s2 <= |st_expect_s1;
      if (st_start) begin
        st_fail <= 1'b0;
      end else if (st_group_bad | st_out_bad) begin
        st_fail <= 1'b1;
      end
      st_force_q <= st_report;
    end
  end

endmodule
