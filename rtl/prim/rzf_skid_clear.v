// Two-entry skid buffer with a synchronous clear. The output side is a
// register, and a spare register catches the one word that can arrive in the
// cycle the output stalls, so in_ready is a register too and never depends on
// out_ready. It is held low in reset and until the first clock edge after it.
// A clear empties both registers and leaves in_ready high.
module rzf_skid_clear #(
    parameter WIDTH = 32
) (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire in_valid,
    output wire in_ready,
    input wire [WIDTH-1:0] in_data,
    output wire out_valid,
    input wire out_ready,
    output wire [WIDTH-1:0] out_data
);

  reg skid_in_ready;
  reg skid_out_valid;
  reg skid_spare_valid;
  reg [WIDTH-1:0] skid_out_data;
  reg [WIDTH-1:0] skid_spare_data;

  wire skid_in_fire = in_valid & skid_in_ready;
  wire skid_out_free = ~skid_out_valid | out_ready;
  wire skid_spare_next = ~skid_out_free & (skid_spare_valid | skid_in_fire);

  // Valid and ready state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_in_ready <= 1'b0;
      skid_out_valid <= 1'b0;
      skid_spare_valid <= 1'b0;
    end else if (clear) begin
      skid_in_ready <= 1'b1;
      skid_out_valid <= 1'b0;
      skid_spare_valid <= 1'b0;
    end else begin
      skid_in_ready <= ~skid_spare_next;
      skid_spare_valid <= skid_spare_next;
      if (skid_out_free) begin
        skid_out_valid <= skid_spare_valid | skid_in_fire;
      end
    end
  end

  // Data
  always @(posedge clk) begin
    if (skid_out_free) begin
      skid_out_data <= skid_spare_valid ? skid_spare_data : in_data;
    end
    if (~skid_out_free & skid_in_fire) begin
      skid_spare_data <= in_data;
    end
  end

  assign in_ready  = skid_in_ready;
  assign out_valid = skid_out_valid;
  assign out_data  = skid_out_data;

endmodule
