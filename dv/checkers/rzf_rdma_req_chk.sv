// Bound checker for rzf_rdma_req
module rzf_rdma_req_chk (
    input logic clk,
    input logic rst_n,

    input logic       flush,
    input logic       drop,
    input logic       push,
    input logic       pop,
    input logic       head_valid,
    input logic [3:0] queue_count,
    input logic [3:0] used,
    input logic       plan_valid,
    input logic       plan_ready,
    input logic       plan_end
);

  // Queue bounds and handshakes
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 4'd8);

  a_used_covers_queue :
  assert property (@(posedge clk) disable iff (!rst_n) used >= queue_count);

  a_pop_with_head :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);

  a_no_pop_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !pop);

  // Nothing enters the queue in a cycle that reports a mismatch
  a_no_push_on_drop :
  assert property (@(posedge clk) disable iff (!rst_n) drop || flush |-> !push);

  // An end marker always finds a place
  a_end_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) plan_end |-> used < 4'd8);

  a_take_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) plan_valid && plan_ready |-> used <= 4'd6);

endmodule

bind rzf_rdma_req rzf_rdma_req_chk u_rzf_rdma_req_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .drop       (drop),
    .push       (push),
    .pop        (pop),
    .head_valid (head_valid),
    .queue_count(queue_count),
    .used       (used),
    .plan_valid (plan_valid),
    .plan_ready (plan_ready),
    .plan_end   (plan_end)
);
