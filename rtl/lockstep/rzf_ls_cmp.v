// Lockstep comparator. The two vectors are XORed and reduced by a two-level
// registered OR tree, 64 bits per group in the first level and up to 64
// groups in the second, so ls_mismatch follows a difference by exactly two
// cycles. cmp_enable masks every difference, the flip of ls_inject_cmp
// included, while ls_selftest bypasses it.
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

  generate
    if (WIDTH < 1 || GROUPS > FANIN) begin : g_width_check
      rzf_ls_cmp_error_width_over_4096_bits u_width_error ();
    end
    if (RZF_LS_CMP_LAT != 2) begin : g_latency_check
      rzf_ls_cmp_error_latency_is_two_levels u_latency_error ();
    end
  endgenerate

  // Difference
  wire [WIDTH-1:0] cmp_main_flipped;
  wire [WIDTH-1:0] cmp_diff = cmp_main_flipped ^ cmp_shadow;

  assign cmp_main_flipped[0] = cmp_main[0] ^ ls_inject_cmp;

  generate
    if (WIDTH > 1) begin : g_main_upper
      assign cmp_main_flipped[WIDTH-1:1] = cmp_main[WIDTH-1:1];
    end
  endgenerate

  // First level, with the enable applied to the group results
  reg [GROUPS-1:0] cmp_group_next;
  reg [GROUPS-1:0] cmp_group_s1;
  reg cmp_selftest_s1;

  integer group;
  integer member;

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
      cmp_selftest_s1 <= 1'b0;
    end else begin
      cmp_group_s1 <= cmp_group_next;
      cmp_selftest_s1 <= ls_selftest;
    end
  end

  // Second level
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ls_mismatch <= 1'b0;
    end else begin
      ls_mismatch <= (|cmp_group_s1) | cmp_selftest_s1;
    end
  end

endmodule
