// Handshake and content checker for the flop queues (rzf_fifo, rzf_skid)
module rzf_prim_queue_chk #(
    parameter int WIDTH = 32,
    parameter int ENTRIES = 4,
    parameter bit HAS_COUNT = 1'b1,
    parameter int COUNT_BITS = $clog2(ENTRIES) + 1
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic out_valid,
    input logic out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [COUNT_BITS-1:0] count
);

  logic push;
  logic pop;
  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Shadow queue
  logic [WIDTH-1:0] shadow_data[ENTRIES];
  int unsigned shadow_head;
  int unsigned shadow_count;
  logic started;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
      shadow_head <= 0;
      shadow_count <= 0;
    end else begin
      started <= 1'b1;
      if (push) shadow_data[(shadow_head+shadow_count)%ENTRIES] <= in_data;
      if (pop) shadow_head <= (shadow_head + 1) % ENTRIES;
      shadow_count <= shadow_count + int'(push) - int'(pop);
    end
  end

  // Occupancy
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) !HAS_COUNT || int'(count) == shadow_count);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> shadow_count < ENTRIES || pop);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> shadow_count != 0);

  // in_ready may still be low on the first edge after reset
  a_ready_unless_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    started |-> in_ready == (shadow_count < ENTRIES));

  a_not_ready_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_count >= ENTRIES |-> !in_ready);

  a_valid_unless_empty :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (shadow_count != 0));

  // Order and content
  logic [WIDTH-1:0] shadow_front;
  assign shadow_front = shadow_data[shadow_head];

  a_out_data :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data == shadow_front);

  // Handshake rules on both sides
  a_out_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid);

  a_out_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> $stable(
      out_data
  ));

  a_in_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> in_valid);

  a_in_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> $stable(in_data));

endmodule
