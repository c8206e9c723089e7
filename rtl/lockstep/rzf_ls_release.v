// Release queue of a lockstep pair. The main copy hands a command over on
// its own handshake, the command waits here for as many cycles as its
// comparison takes, and it joins the outgoing FIFO only if the comparison
// passed (release_pass in the cycle it comes out of the delay). The main copy
// sees room only while every command it has handed over, delayed or queued,
// still fits in the FIFO, so a released command is never refused.
module rzf_ls_release #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter DELAY = 4
) (
    clk,
    rst_n,
    clear,
    main_valid,
    main_ready,
    main_data,
    release_pass,
    out_valid,
    out_ready,
    out_data,
    release_busy
);
  localparam HELD_W = $clog2(DEPTH) + 1;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire main_valid;
  output wire main_ready;
  input wire [WIDTH-1:0] main_data;
  input wire release_pass;
  output wire out_valid;
  input wire out_ready;
  output wire [WIDTH-1:0] out_data;
  output wire release_busy;

  reg [DELAY-1:0] wait_valid;
  reg [WIDTH-1:0] wait_data[0:DELAY-1];
  reg [HELD_W-1:0] release_held;

  integer stage;

  wire main_fire = main_valid & main_ready;
  wire wait_out = wait_valid[DELAY-1];
  wire wait_push = wait_out & release_pass;
  wire wait_drop = wait_out & ~release_pass;
  wire out_fire = out_valid & out_ready;
  wire [HELD_W-1:0] fifo_count;
  wire fifo_in_ready;

  // Commands waiting for their comparison
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid <= {DELAY{1'b0}};
    end else if (clear) begin
      wait_valid <= {DELAY{1'b0}};
    end else begin
      wait_valid <= {wait_valid[DELAY-2:0], main_fire};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 0; stage < DELAY; stage = stage + 1) begin
        wait_data[stage] <= {WIDTH{1'b0}};
      end
    end else begin
      wait_data[0] <= main_data;
      for (stage = 1; stage < DELAY; stage = stage + 1) begin
        wait_data[stage] <= wait_data[stage-1];
      end
    end
  end

  // Commands handed over and not yet taken or dropped
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_held <= {HELD_W{1'b0}};
    end else if (clear) begin
      release_held <= {HELD_W{1'b0}};
    end else begin
      release_held <= release_held + {{(HELD_W - 1) {1'b0}}, main_fire} -
          {{(HELD_W - 1) {1'b0}}, out_fire} - {{(HELD_W - 1) {1'b0}}, wait_drop};
    end
  end

  rzf_fifo_clear #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (wait_push),
      .in_ready (fifo_in_ready),
      .in_data  (wait_data[DELAY-1]),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (fifo_count)
  );

  assign main_ready = ~clear & (release_held < DEPTH);
  assign release_busy = release_held != {HELD_W{1'b0}};

  // The held count keeps the FIFO from filling, so its own ready and count
  // are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire release_unused = fifo_in_ready | (|fifo_count);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
