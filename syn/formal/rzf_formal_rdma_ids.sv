// Read ID bookkeeping of the read DMA, bound into rzf_rdma_issue
module rzf_formal_rdma_ids (
    input logic clk,
    input logic rst_n,
    input logic eng_clear,
    input logic init_valid,
    input logic [3:0] init_id,
    input logic init_chain_only,
    input logic burst_done,
    input logic [3:0] burst_done_id,
    input logic [15:0] id_busy,
    input logic [15:0] id_chain_ready,
    input logic [15:0] id_flight,
    input logic kv_chain_open,
    input logic [3:0] kv_br_chain_id,
    input logic q_chain_open,
    input logic [3:0] q_br_chain_id,
    input logic kv_chain_drop,
    input logic q_chain_drop
);
  // Reset in the first cycle
  logic first_cycle = 1'b1;
  always_ff @(posedge clk) first_cycle <= 1'b0;
  always_comb if (first_cycle) assume (!rst_n);

  // Bursts in flight as the port sees them: from the issue to the last
  // beat's burst_done. A burst formed in the cycle of eng_clear never
  // reaches AR.
  logic [15:0] flight;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) flight <= '0;
    else if (eng_clear) flight <= '0;
    else begin
      for (int id = 0; id < 16; id++) begin
        if (init_valid && init_id == id) flight[id] <= 1'b1;
        else if (burst_done && burst_done_id == id) flight[id] <= 1'b0;
      end
    end
  end

  // A burst ends only once it is in flight, and the engine clears only
  // when every read has ended
  always_comb begin
    if (rst_n) begin
      assume (!(burst_done && !flight[burst_done_id]));
      assume (!(eng_clear && flight != '0));
    end
  end

  logic [15:0] hold;
  always_comb begin
    hold = '0;
    if (kv_chain_open) hold[kv_br_chain_id] = 1'b1;
    if (q_chain_open) hold[q_br_chain_id] = 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n && !first_cycle) begin
      // No second burst on an ID, and a new burst takes an ID that no
      // chain holds
      f_issue_free : assert (!(init_valid && flight[init_id]));
      f_issue_unheld : assert (!(init_valid && !init_chain_only && hold[init_id]));
      f_chain_on_own_id :
      assert (!(init_valid && init_chain_only && !hold[init_id]));

      // An ID is busy exactly while a burst is in flight on it or a chain
      // holds it, whatever meets in one cycle: drops, last beats, issues,
      // recoveries
      f_busy_exact : assert (id_busy == (flight | hold));
      f_ready_exact : assert (id_chain_ready == (hold & ~flight));
      f_flight_kept : assert (id_flight == flight);
      f_chains_apart :
      assert (!(kv_chain_open && q_chain_open && kv_br_chain_id == q_br_chain_id));
    end
  end

  // The case that once hung: a continuation dropped in the cycle of its
  // chain's last beat
  always @(posedge clk) begin
    if (rst_n && !first_cycle) begin
      c_drop_meets_done :
      cover (burst_done && ((kv_chain_drop && kv_br_chain_id == burst_done_id) ||
                            (q_chain_drop && q_br_chain_id == burst_done_id)));
    end
  end
endmodule
