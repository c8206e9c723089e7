// One-port RAM wrapper. Without RZF_ASAP7 (simulation and lint) every shape
// uses our behavioural model. With RZF_ASAP7 the two macro shapes (256x256 and
// 256x32) map to the fakeram7 macros and every other shape stays in flops,
// limited to 4,096 bits. The macro output is not held after a write or an idle
// cycle, so the wrapper keeps the last read word in a register of its own.
module rzf_sram_1p #(
    parameter DEPTH = 256,
    parameter WIDTH = 256
) (
    input wire clk,
    input wire ce,
    input wire we,
    input wire [$clog2(DEPTH)-1:0] addr,
    input wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] rdata
);
  `include "rzf_prim.vh"

`ifdef RZF_ASAP7
  localparam IS_WIDE_MACRO = (DEPTH == SRAM_MACRO_DEPTH) && (WIDTH == SRAM_MACRO_WIDE_BITS);
  localparam IS_NARROW_MACRO = (DEPTH == SRAM_MACRO_DEPTH) && (WIDTH == SRAM_MACRO_NARROW_BITS);

  generate
    if (IS_WIDE_MACRO || IS_NARROW_MACRO) begin : g_macro
      wire [WIDTH-1:0] macro_rdata;

      // Read hold
      // The select flop has no reset because the wrapper has none. Before the
      // first read it only picks between two undefined words.
      reg sram_read_s1;
      reg [WIDTH-1:0] sram_hold_s1;

      always @(posedge clk) begin
        sram_read_s1 <= ce & ~we;
      end

      always @(posedge clk) begin
        if (sram_read_s1) begin
          sram_hold_s1 <= macro_rdata;
        end
      end

      assign rdata = sram_read_s1 ? macro_rdata : sram_hold_s1;

      if (IS_WIDE_MACRO) begin : g_wide
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (macro_rdata)
        );
      end else begin : g_narrow
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (macro_rdata)
        );
      end
    end else begin : g_flops
      // Stop elaboration on a flop array the flow would refuse
      if (DEPTH * WIDTH > SRAM_FLOP_MAX_BITS) begin : g_size_check
        rzf_sram_1p_error_flop_array_over_4096_bits u_size_error ();
      end

      rzf_sram_1p_model #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_model (
          .clk  (clk),
          .ce   (ce),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata)
      );
    end
  endgenerate
`else
  rzf_sram_1p_model #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_model (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );
`endif

endmodule
