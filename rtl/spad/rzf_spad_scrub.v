// Background scrubber. Every SCRUB_INTERVAL cycles we read one address of one
// Q buffer, K/V slot or O bank in a cycle nobody else wants it, and when a
// word comes back with a corrected error we write that word back in another
// idle cycle. A write from any other source to the same address meanwhile
// cancels the write-back, because it carries newer data.
module rzf_spad_scrub (
    clk,
    rst_n,
    eng_clear,
    init_busy,
    interval,
    req_valid,
    req_write,
    req_unit,
    req_addr,
    req_bank,
    req_data,
    gnt,
    write_hit,
    res_valid,
    res_single,
    res_bank,
    res_data
);
  // Shared sizes, only part of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SCRUB_UNITS = RZF_Q_BUFS + RZF_KV_SLOTS + RZF_O_BANKS;
  localparam SCRUB_UNIT_W = 4;
  localparam SCRUB_BANK_W = 3;
  localparam INTERVAL_W = 32;

  localparam [1:0] ST_WAIT = 2'd0;
  localparam [1:0] ST_READ = 2'd1;
  localparam [1:0] ST_RESULT = 2'd2;
  localparam [1:0] ST_WRITE = 2'd3;

  localparam [SCRUB_UNIT_W-1:0] LAST_UNIT = SCRUB_UNITS - 1;
  localparam [RZF_BANK_ADDR_W-1:0] LAST_ADDR = {RZF_BANK_ADDR_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire eng_clear;
  input wire init_busy;
  input wire [INTERVAL_W-1:0] interval;
  output wire req_valid;
  output wire req_write;
  output wire [SCRUB_UNIT_W-1:0] req_unit;
  output wire [RZF_BANK_ADDR_W-1:0] req_addr;
  output wire [SCRUB_BANK_W-1:0] req_bank;
  output wire [RZF_WORD_W-1:0] req_data;
  input wire gnt;
  input wire write_hit;
  input wire res_valid;
  input wire res_single;
  input wire [SCRUB_BANK_W-1:0] res_bank;
  input wire [RZF_WORD_W-1:0] res_data;

  reg [1:0] scrub_state;
  reg [INTERVAL_W-1:0] scrub_timer;
  reg [SCRUB_UNIT_W-1:0] scrub_unit;
  reg [RZF_BANK_ADDR_W-1:0] scrub_addr;
  reg [SCRUB_BANK_W-1:0] scrub_bank;
  reg [RZF_WORD_W-1:0] scrub_data;
  reg scrub_killed;

  wire scrub_due = (interval != {INTERVAL_W{1'b0}}) & (scrub_timer >= interval - 1'b1);
  wire scrub_advance =
      ((scrub_state == ST_RESULT) & res_valid & ~(res_single & ~scrub_killed & ~write_hit)) |
      ((scrub_state == ST_WRITE) & (gnt | write_hit));

  // Walk and state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_state  <= ST_WAIT;
      scrub_timer  <= {INTERVAL_W{1'b0}};
      scrub_unit   <= {SCRUB_UNIT_W{1'b0}};
      scrub_addr   <= {RZF_BANK_ADDR_W{1'b0}};
      scrub_bank   <= {SCRUB_BANK_W{1'b0}};
      scrub_killed <= 1'b0;
    end else if (eng_clear | init_busy) begin
      scrub_state  <= ST_WAIT;
      scrub_timer  <= {INTERVAL_W{1'b0}};
      scrub_unit   <= {SCRUB_UNIT_W{1'b0}};
      scrub_addr   <= {RZF_BANK_ADDR_W{1'b0}};
      scrub_bank   <= {SCRUB_BANK_W{1'b0}};
      scrub_killed <= 1'b0;
    end else begin
      if (scrub_state == ST_READ & gnt) begin
        scrub_timer <= {INTERVAL_W{1'b0}};
      end else if (~scrub_due) begin
        scrub_timer <= scrub_timer + 1'b1;
      end

      case (scrub_state)
        ST_WAIT: begin
          if (scrub_due) begin
            scrub_state <= ST_READ;
          end
        end
        ST_READ: begin
          if (gnt) begin
            scrub_state  <= ST_RESULT;
            scrub_killed <= 1'b0;
          end
        end
        ST_RESULT: begin
          if (write_hit) begin
            scrub_killed <= 1'b1;
          end
          if (res_valid & res_single & ~scrub_killed & ~write_hit) begin
            scrub_state <= ST_WRITE;
            scrub_bank  <= res_bank;
          end
        end
        default: begin
        end
      endcase

      if (scrub_advance) begin
        scrub_state <= ST_WAIT;
        if (scrub_addr == LAST_ADDR) begin
          scrub_unit <= (scrub_unit == LAST_UNIT) ? {SCRUB_UNIT_W{1'b0}} : scrub_unit + 1'b1;
        end
        scrub_addr <= scrub_addr + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (scrub_state == ST_RESULT & res_valid) begin
      scrub_data <= res_data;
    end
  end

  assign req_valid = (scrub_state == ST_READ) | (scrub_state == ST_WRITE);
  assign req_write = scrub_state == ST_WRITE;
  assign req_unit  = scrub_unit;
  assign req_addr  = scrub_addr;
  assign req_bank  = scrub_bank;
  assign req_data  = scrub_data;

endmodule
