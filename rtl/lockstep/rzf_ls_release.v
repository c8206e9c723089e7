// Release queue of a lockstep pair. The main copy's command enters when the
// main copy hands it over, and it is offered downstream only once the
// comparison of that cycle has passed, LATENCY cycles later. A failed
// comparison drops that command and every one behind it, and rel_clear drops
// all of them. The queue holds LATENCY + 1 commands, so with a consumer that
// is always ready the main copy never sees in_ready low. Entries and control
// flops carry parity, and an offered command stays offered until it is taken.
module rzf_ls_release #(
    parameter WIDTH   = 8,
    parameter LATENCY = 4
) (
    input wire clk,
    input wire rst_n,
    input wire rel_clear,
    input wire rel_pass,
    input wire in_valid,
    output wire in_ready,
    input wire [WIDTH-1:0] in_data,
    output wire out_valid,
    input wire out_ready,
    output wire [WIDTH-1:0] out_data,
    output wire rel_empty,
    output wire rel_error
);

  localparam DEPTH = LATENCY + 1;
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam [COUNT_W-1:0] FULL = DEPTH[COUNT_W-1:0];

  generate
    if (LATENCY < 2) begin : g_latency_check
      rzf_ls_release_error_latency_below_two u_latency_error ();
    end
  endgenerate

  // Commands in push order, the head at entry 0. The first rel_passed of
  // them have passed their comparison.
  reg [WIDTH-1:0] rel_entry[0:DEPTH-1];
  reg [DEPTH-1:0] rel_parity;
  reg [COUNT_W-1:0] rel_count;
  reg [COUNT_W-1:0] rel_passed;

  // Bit k: a command still held was pushed k + 1 cycles ago
  reg [LATENCY-1:0] rel_due;

  // Parity of the count and verdict flops
  reg rel_ctl_parity;

  // Offered last cycle and not taken, two copies, with the head as offered
  reg [1:0] rel_held;
  reg [WIDTH-1:0] rel_hold_data;
  reg rel_hold_parity;

  wire push = in_valid & in_ready;
  wire verdict = rel_due[LATENCY-1];
  wire accept = verdict & rel_pass;
  wire reject = verdict & ~rel_pass;
  wire pop = out_valid & out_ready;

  // Checks. The entries are the only copy of a command after its
  // comparison, so a flip there would otherwise leave unseen.
  wire offer = (rel_passed != {COUNT_W{1'b0}}) | accept;
  wire held = &rel_held;
  wire head_bad = ^{rel_entry[0], rel_parity[0]};
  wire ctl_bad = ^{rel_count, rel_passed, rel_due, rel_ctl_parity};
  wire held_bad = ^rel_held;
  wire new_offer = offer & ~head_bad & ~ctl_bad;
  wire repair = held & head_bad;

  // A held offer stays up whatever the count and verdict flops say. One
  // flag copy that flips low leaves the held command to new_offer, which
  // still holds with every other flop intact.
  assign out_valid = (held | new_offer) & ~rel_clear;
  assign out_data  = repair ? rel_hold_data : rel_entry[0];
  assign in_ready  = rel_count < FULL;
  assign rel_empty = (rel_count == {COUNT_W{1'b0}}) & ~ctl_bad & ~(|rel_held);
  assign rel_error = ((offer | held) & head_bad) | ctl_bad | held_bad;

  wire drop_all = rel_clear | rel_error;
  wire keep_push = push & ~reject & ~drop_all;

  // A drop keeps only the command held on offer
  wire hold_next = out_valid & ~out_ready;
  wire [COUNT_W-1:0] keep_count = {{(COUNT_W - 1) {1'b0}}, hold_next};

  // Pointers and verdicts
  wire [COUNT_W-1:0] pop_count = {{(COUNT_W - 1) {1'b0}}, pop};
  wire [COUNT_W-1:0] push_count = {{(COUNT_W - 1) {1'b0}}, push};
  wire [COUNT_W-1:0] accept_count = {{(COUNT_W - 1) {1'b0}}, accept};
  wire [COUNT_W-1:0] write_index = rel_count - pop_count;

  reg [COUNT_W-1:0] count_next;
  reg [COUNT_W-1:0] passed_next;
  reg [LATENCY-1:0] due_next;

  always @(*) begin
    if (drop_all) begin
      count_next  = keep_count;
      passed_next = keep_count;
      due_next    = {LATENCY{1'b0}};
    end else if (reject) begin
      count_next  = rel_passed - pop_count;
      passed_next = rel_passed - pop_count;
      due_next    = {LATENCY{1'b0}};
    end else begin
      count_next  = rel_count + push_count - pop_count;
      passed_next = rel_passed + accept_count - pop_count;
      due_next    = {rel_due[LATENCY-2:0], push};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_count <= {COUNT_W{1'b0}};
      rel_passed <= {COUNT_W{1'b0}};
      rel_due <= {LATENCY{1'b0}};
      rel_ctl_parity <= 1'b0;
      rel_held <= 2'b00;
    end else begin
      rel_count <= count_next;
      rel_passed <= passed_next;
      rel_due <= due_next;
      rel_ctl_parity <= ^{count_next, passed_next, due_next};
      rel_held <= {2{hold_next}};
    end
  end

  // Copy of the head as offered. It needs no check of its own, because a
  // single flip leaves either it or the head intact and the head's parity
  // picks the intact one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_hold_data   <= {WIDTH{1'b0}};
      rel_hold_parity <= 1'b0;
    end else begin
      rel_hold_data   <= out_data;
      rel_hold_parity <= repair ? rel_hold_parity : rel_parity[0];
    end
  end

  // Storage
  integer entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        rel_entry[entry] <= {WIDTH{1'b0}};
      end
      rel_parity <= {DEPTH{1'b0}};
    end else begin
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        if (keep_push && write_index == entry[COUNT_W-1:0]) begin
          rel_entry[entry]  <= in_data;
          rel_parity[entry] <= ^in_data;
        end else if (pop && entry < DEPTH - 1) begin
          rel_entry[entry]  <= rel_entry[entry+1];
          rel_parity[entry] <= rel_parity[entry+1];
        end else if (repair && entry == 0) begin
          rel_entry[entry]  <= rel_hold_data;
          rel_parity[entry] <= rel_hold_parity;
        end
      end
    end
  end

endmodule
