// AXI4 read slave for the read DMA testbench: fixed latency plus jitter,
// random AR and R stalls, beats of ready bursts interleaved in random order
module rdma_axi_slave
  import rdma_tb_pkg::*;
#(
    parameter int Latency = 200
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         arvalid,
    output logic         arready,
    input  logic [  3:0] arid,
    input  logic [ 39:0] araddr,
    input  logic [  7:0] arlen,
    output logic         rvalid,
    input  logic         rready,
    output logic [  3:0] rid,
    output logic [511:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,

    input int ar_stall_pct,
    input int r_gap_pct,
    input int jitter,
    input bit interleave,

    output int errors,
    output int beats,
    output int bursts,
    output bit busy,
    output int ar_taken_at
);

  typedef struct {
    logic [3:0] id;
    longint unsigned addr;
    int beats;
    int sent;
    longint ready_at;
  } burst_t;

  burst_t pending[$];
  longint now = 0;
  int current = -1;

  initial begin
    arready = 0;
    rvalid = 0;
    rid = 0;
    rdata = '0;
    rresp = 0;
    rlast = 0;
    errors = 0;
    beats = 0;
    bursts = 0;
    ar_taken_at = 0;
  end

  assign busy = pending.size() != 0;

  // Handshakes, sampled before the edge takes effect
  always @(posedge clk) begin
    now++;
    // The interconnect is reset with the engine
    if (!rst_n) begin
      pending.delete();
      current = -1;
    end
    if (rst_n && arvalid && arready) begin
      automatic burst_t b;
      b.id = arid;
      b.addr = longint'(araddr);
      b.beats = int'(arlen) + 1;
      b.sent = 0;
      b.ready_at = now + Latency + longint'($urandom_range(jitter));
      pending.push_back(b);
      bursts++;
      ar_taken_at = int'(now);
    end
    if (rst_n && rvalid && rready) begin
      pending[current].sent++;
      beats++;
      if (rlast) pending.delete(current);
      current = -1;
    end
  end

  // Outputs change after the falling edge
  always @(negedge clk) begin
    arready <= rst_n && ($urandom_range(99) >= ar_stall_pct);
    if (!rst_n) begin
      rvalid <= 0;
    end else if (!(rvalid && current >= 0)) begin
      automatic int ready[$];
      automatic int pick;
      for (int i = 0; i < pending.size(); i++) begin
        if (pending[i].ready_at <= now) begin
          ready.push_back(i);
          // Without interleaving, finish the oldest ready burst first
          if (!interleave && pending[i].sent != 0) begin
            ready.delete();
            ready.push_back(i);
            break;
          end
        end
      end
      if (ready.size() == 0 || $urandom_range(99) < r_gap_pct) begin
        rvalid <= 0;
        current = -1;
      end else begin
        automatic longint unsigned beat_addr;
        pick = interleave ? ready[$urandom_range(ready.size()-1)] : ready[0];
        current = pick;
        beat_addr = pending[pick].addr + 64 * pending[pick].sent;
        rvalid <= 1;
        rid <= pending[pick].id;
        rdata <= mem_beat(beat_addr);
        rresp <= mem_resp(beat_addr);
        rlast <= pending[pick].sent == pending[pick].beats - 1;
        if (mem_forbidden(beat_addr)) begin
          errors++;
          $display("ERROR slave: beat at %h lies in a range the engine must not read", beat_addr);
        end
      end
    end
  end

endmodule
