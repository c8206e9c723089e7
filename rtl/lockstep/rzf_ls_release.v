// Release queue of a lockstep pair. The main copy's command enters when the
// main copy hands it over, and it is offered downstream only once the
// comparison of that cycle has passed, LATENCY cycles later. A failed
// comparison drops that command and every one behind it, and rel_clear drops
// all of them. The queue holds LATENCY + 1 commands, so with a consumer that
// is always ready the main copy never sees in_ready low. Each entry keeps a
// parity bit formed as it enters, and a head that fails it is never offered:
// the queue pulses rel_error and drops every command it holds.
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

  wire push = in_valid & in_ready;
  wire verdict = rel_due[LATENCY-1];
  wire accept = verdict & rel_pass;
  wire reject = verdict & ~rel_pass;
  wire pop = out_valid & out_ready;

  // Head check. The entries are the only copy of a command after its
  // comparison, so a flip there would otherwise leave unseen.
  wire offer = (rel_passed != {COUNT_W{1'b0}}) | accept;
  wire head_bad = ^{rel_entry[0], rel_parity[0]};
  wire drop_all = rel_clear | rel_error;
  wire keep_push = push & ~reject & ~drop_all;

  assign in_ready  = rel_count < FULL;
  assign out_valid = offer & ~head_bad & ~rel_clear;
  assign out_data  = rel_entry[0];
  assign rel_empty = rel_count == {COUNT_W{1'b0}};
  assign rel_error = offer & head_bad;

  // Pointers and verdicts
  wire [COUNT_W-1:0] pop_count = {{(COUNT_W - 1) {1'b0}}, pop};
  wire [COUNT_W-1:0] write_index = rel_count - pop_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_count <= {COUNT_W{1'b0}};
      rel_passed <= {COUNT_W{1'b0}};
      rel_due <= {LATENCY{1'b0}};
    end else if (drop_all) begin
      rel_count <= {COUNT_W{1'b0}};
      rel_passed <= {COUNT_W{1'b0}};
      rel_due <= {LATENCY{1'b0}};
    end else if (reject) begin
      rel_count <= rel_passed - pop_count;
      rel_passed <= rel_passed - pop_count;
      rel_due <= {LATENCY{1'b0}};
    end else begin
      rel_count <= rel_count + {{(COUNT_W - 1) {1'b0}}, push} - pop_count;
      rel_passed <= rel_passed + {{(COUNT_W - 1) {1'b0}}, accept} - pop_count;
      rel_due <= {rel_due[LATENCY-2:0], push};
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
        end
      end
    end
  end

endmodule
