// Fault-collector port model
module tb_fc_mon (
    input logic         clk,
    input logic         rst_n,
    input logic         active,
    input logic         fault_free,
    input longint       cycle,
    input logic         fc_event_valid,
    input logic   [3:0] fc_event_class,
    input logic         fc_fatal_p,
    input logic         fc_fatal_n,
    input int           engine_resets,

    output int errors,
    output int events
);

  localparam logic [3:0] CLASS_FATAL = 4'd15;

  logic fatal_seen;
  int   resets_used;

  initial begin
    errors = 0;
    events = 0;
    fatal_seen = 1'b0;
    resets_used = 0;
  end

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("TB ERROR fault collector cycle %0d: %s", cycle, what);
  endtask

  // Nothing is checked before the initial reset has reached every flop
  always @(posedge clk) begin
    if (!rst_n) begin
      fatal_seen <= 1'b0;
    end else if (active) begin
      if (fc_fatal_p == fc_fatal_n)
        fail($sformatf("fatal pair p=%b n=%b is not complementary", fc_fatal_p, fc_fatal_n));

      if (fc_event_valid) begin
        events <= events + 1;
        $display("TB FC_EVENT class=%0d cycle=%0d", fc_event_class, cycle);
        if (fault_free) fail($sformatf("event of class %0d in a fault-free run", fc_event_class));
      end

      // Report the fatal indication once; rst_n clears it, and so may one engine reset
      // written after the indication
      if (fc_fatal_p && !fc_fatal_n && !fatal_seen) begin
        fatal_seen <= 1'b1;
        resets_used <= engine_resets;
        $display("TB FC_FATAL cycle=%0d", cycle);
        if (fault_free) fail("fatal indication in a fault-free run");
      end
      if (fatal_seen && !fc_fatal_p && fc_fatal_n && engine_resets > resets_used) begin
        fatal_seen  <= 1'b0;
        resets_used <= engine_resets;
        $display("TB FC_FATAL_CLEAR cycle=%0d", cycle);
      end else if (fatal_seen && !(fc_fatal_p && !fc_fatal_n)) begin
        fail($sformatf("fatal pair p=%b n=%b after the fatal indication", fc_fatal_p, fc_fatal_n));
      end
    end
  end

  // Event classes other than the table's are a collector fault of their own
  always @(posedge clk) begin
    if (active && rst_n && fc_event_valid && !(fc_event_class inside {[4'd1 : 4'd8], CLASS_FATAL}))
      fail($sformatf("undefined event class %0d", fc_event_class));
  end

endmodule
