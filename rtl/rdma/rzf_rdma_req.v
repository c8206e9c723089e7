// Request queue of one planner stream. The compared stream of the planner
// pair waits CMP_LAT more cycles, until the comparator has judged it, and
// enters the queue only while no mismatch is reported; the address arbiter
// issues from the queue head, which is the arriving entry when the queue is
// empty. A fill's end marker is queued behind its last
// burst, so a fill counts as planned only once every burst has been issued.
module rzf_rdma_req #(
    parameter CMP_LAT = 2,
    parameter BR_W = 111
) (
    clk,
    rst_n,
    eng_clear,
    flush,
    drop,
    plan_valid,
    plan_ready,
    plan_end,
    cmp_take,
    cmp_setup_done,
    cmp_setup_rows,
    cmp_planned,
    cmp_chain_drop,
    cmp_fill,
    cmp_burst,
    setup_done,
    setup_rows,
    setup_fill,
    head_valid,
    head_end,
    head_chain_drop,
    head_fill,
    head_burst,
    pop,
    idle
);
  localparam FILL_W = 3;
  localparam ROWS_W = 8;
  localparam DEPTH = 8;
  localparam PTR_W = 3;
  localparam COUNT_W = 4;
  localparam ENTRY_W = 2 + FILL_W + BR_W;
  localparam STAGE_W = 4 + ROWS_W + FILL_W + BR_W;
  // A burst is taken only while two places are free, so that the end
  // marker that may follow it always finds one
  localparam [COUNT_W-1:0] TAKE_LIMIT = DEPTH - 2;

  input wire clk;
  input wire rst_n;
  input wire eng_clear;
  input wire flush;
  input wire drop;
  input wire plan_valid;
  output wire plan_ready;
  input wire plan_end;
  input wire cmp_take;
  input wire cmp_setup_done;
  input wire [ROWS_W-1:0] cmp_setup_rows;
  input wire cmp_planned;
  input wire cmp_chain_drop;
  input wire [FILL_W-1:0] cmp_fill;
  input wire [BR_W-1:0] cmp_burst;
  output wire setup_done;
  output wire [ROWS_W-1:0] setup_rows;
  output wire [FILL_W-1:0] setup_fill;
  output wire head_valid;
  output wire head_end;
  output wire head_chain_drop;
  output wire [FILL_W-1:0] head_fill;
  output wire [BR_W-1:0] head_burst;
  input wire pop;
  output wire idle;

  // Comparator wait
  wire [STAGE_W-1:0] stage_in = {
    cmp_take, cmp_setup_done, cmp_planned, cmp_chain_drop, cmp_setup_rows, cmp_fill, cmp_burst
  };
  wire [STAGE_W-1:0] stage_out;

  generate
    if (CMP_LAT == 0) begin : g_direct
      assign stage_out = stage_in;
    end else begin : g_wait
      reg [2:0] wait_flags[0:CMP_LAT-1];
      reg [STAGE_W-4:0] wait_data[0:CMP_LAT-1];
      integer stage;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (stage = 0; stage < CMP_LAT; stage = stage + 1) begin
            wait_flags[stage] <= 3'b000;
          end
        end else if (eng_clear | flush) begin
          for (stage = 0; stage < CMP_LAT; stage = stage + 1) begin
            wait_flags[stage] <= 3'b000;
          end
        end else begin
          wait_flags[0] <= stage_in[STAGE_W-1-:3];
          for (stage = 1; stage < CMP_LAT; stage = stage + 1) begin
            wait_flags[stage] <= wait_flags[stage-1];
          end
        end
      end

      always @(posedge clk) begin
        wait_data[0] <= stage_in[STAGE_W-4:0];
        for (stage = 1; stage < CMP_LAT; stage = stage + 1) begin
          wait_data[stage] <= wait_data[stage-1];
        end
      end

      assign stage_out = {wait_flags[CMP_LAT-1], wait_data[CMP_LAT-1]};
    end
  endgenerate

  wire out_take = stage_out[STAGE_W-1] & ~drop & ~flush;
  wire out_setup = stage_out[STAGE_W-2] & ~drop & ~flush;
  wire out_end = stage_out[STAGE_W-3] & ~drop & ~flush;
  wire out_chain_drop = stage_out[STAGE_W-4];
  wire [FILL_W-1:0] out_fill = stage_out[BR_W+FILL_W-1:BR_W];

  assign setup_done = out_setup;
  assign setup_rows = stage_out[BR_W+FILL_W+ROWS_W-1:BR_W+FILL_W];
  assign setup_fill = out_fill;

  // Queue
  reg [ENTRY_W-1:0] queue_mem[0:DEPTH-1];
  reg [PTR_W-1:0] queue_wr;
  reg [PTR_W-1:0] queue_rd;
  reg [COUNT_W-1:0] queue_count;
  wire push = out_take | out_end;
  wire [ENTRY_W-1:0] push_entry = {
    out_end, out_end & out_chain_drop, out_fill, stage_out[BR_W-1:0]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr <= {PTR_W{1'b0}};
      queue_rd <= {PTR_W{1'b0}};
      queue_count <= {COUNT_W{1'b0}};
    end else if (eng_clear | flush) begin
      queue_wr <= {PTR_W{1'b0}};
      queue_rd <= {PTR_W{1'b0}};
      queue_count <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        queue_wr <= queue_wr + 1'b1;
      end
      if (pop) begin
        queue_rd <= queue_rd + 1'b1;
      end
      if (push & ~pop) begin
        queue_count <= queue_count + 1'b1;
      end else if (pop & ~push) begin
        queue_count <= queue_count - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      queue_mem[queue_wr] <= push_entry;
    end
  end

  // An entry that arrives at an empty queue is offered in the same cycle
  wire queue_empty = queue_count == {COUNT_W{1'b0}};

  assign head_valid = ~queue_empty | push;
  assign {head_end, head_chain_drop, head_fill, head_burst} =
      queue_empty ? push_entry : queue_mem[queue_rd];

  // Places taken from the planner's handshake on: in the pair's delay
  // line, in the comparator wait and in the queue. A dropped entry frees
  // its place as it leaves the wait.
  reg [COUNT_W-1:0] used;
  wire used_up = (plan_valid & plan_ready) | plan_end;
  wire used_down = pop | ((stage_out[STAGE_W-1] | stage_out[STAGE_W-3]) & drop);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used <= {COUNT_W{1'b0}};
    end else if (eng_clear | flush) begin
      used <= {COUNT_W{1'b0}};
    end else if (used_up & ~used_down) begin
      used <= used + 1'b1;
    end else if (used_down & ~used_up) begin
      used <= used - 1'b1;
    end
  end

  assign plan_ready = used <= TAKE_LIMIT;
  assign idle = used == {COUNT_W{1'b0}};

endmodule
