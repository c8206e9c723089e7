// Write guard of the O banks and row-state copies. We keep one bit per O
// bank and sub-block that is set while that region holds committed state a
// later slice or a drain still needs, and refuse every O, ML or CA write
// into such a region. A commit sets its region and clears the region of the
// copy it supersedes in the same block, and a bank release clears the bank.
// Every write also arrives with the parity of its place, formed at the
// compared output that chose it, and a write whose place fails the parity
// check is refused as well.
module rzf_spad_guard (
    clk,
    rst_n,
    eng_clear,
    cmt_valid,
    cmt_sub,
    cmt_last,
    cmt_wrbank,
    cmt_bank_release,
    cmt_bank,
    o_wr_en,
    o_wr_bank,
    o_wr_sub,
    o_wr_par,
    ml_wr_en,
    ml_wr_copy,
    ml_wr_row,
    ml_wr_par,
    ca_wr_en,
    ca_wr_copy,
    ca_wr_sub,
    ca_wr_par,
    o_wr_refuse,
    ml_wr_refuse,
    ca_wr_refuse,
    spad_wr_refused,
    spad_wr_refused_bank,
    spad_wr_refused_sub,
    spad_wr_refused_par
);
  // Shared sizes, only part of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam REGIONS = RZF_O_BANKS * RZF_SUBS;
  localparam REGION_W = RZF_O_BANK_W + RZF_SUB_W;
  localparam REGION_SLOTS = 1 << REGION_W;

  input wire clk;
  input wire rst_n;
  input wire eng_clear;

  input wire cmt_valid;
  input wire [RZF_SUB_W-1:0] cmt_sub;
  input wire cmt_last;
  input wire [RZF_O_BANK_W-1:0] cmt_wrbank;
  input wire cmt_bank_release;
  input wire [RZF_O_BANK_W-1:0] cmt_bank;

  input wire o_wr_en;
  input wire [RZF_O_BANK_W-1:0] o_wr_bank;
  input wire [RZF_SUB_W-1:0] o_wr_sub;
  input wire o_wr_par;
  input wire ml_wr_en;
  input wire [RZF_O_BANK_W-1:0] ml_wr_copy;
  input wire [RZF_BROW_W-1:0] ml_wr_row;
  input wire ml_wr_par;
  input wire ca_wr_en;
  input wire [RZF_O_BANK_W-1:0] ca_wr_copy;
  input wire [RZF_SUB_W-1:0] ca_wr_sub;
  input wire ca_wr_par;

  output wire o_wr_refuse;
  output wire ml_wr_refuse;
  output wire ca_wr_refuse;
  output reg spad_wr_refused;
  output reg [RZF_O_BANK_W-1:0] spad_wr_refused_bank;
  output reg [RZF_SUB_W-1:0] spad_wr_refused_sub;
  output reg spad_wr_refused_par;

  wire [RZF_SUB_W-1:0] ml_wr_sub = ml_wr_row[RZF_BROW_W-1-:RZF_SUB_W];

  // Region map, bit 8k + s for O bank k and sub-block s
  reg [REGIONS-1:0] guard_map;
  reg [RZF_SUBS-1:0] guard_open;
  reg [RZF_SUBS*RZF_O_BANK_W-1:0] guard_open_bank;
  wire [REGIONS-1:0] guard_set;
  wire [REGIONS-1:0] guard_clear;

  genvar bank;
  genvar sub;

  generate
    for (bank = 0; bank < RZF_O_BANKS; bank = bank + 1) begin : g_bank
      localparam [RZF_O_BANK_W-1:0] BANK = bank;
      wire released = cmt_bank_release & (cmt_bank == BANK);

      for (sub = 0; sub < RZF_SUBS; sub = sub + 1) begin : g_sub
        localparam [RZF_SUB_W-1:0] SUB = sub;
        wire commit_here = cmt_valid & (cmt_sub == SUB);
        wire moved = commit_here & guard_open[sub] & (cmt_wrbank != BANK) &
            (guard_open_bank[sub*RZF_O_BANK_W+:RZF_O_BANK_W] == BANK);

        assign guard_set[bank*RZF_SUBS+sub]   = commit_here & (cmt_wrbank == BANK);
        assign guard_clear[bank*RZF_SUBS+sub] = moved | released;
      end
    end
  endgenerate

  // A set wins over a clear: a commit carries the newer state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_map <= {REGIONS{1'b0}};
      guard_open <= {RZF_SUBS{1'b0}};
      guard_open_bank <= {RZF_SUBS * RZF_O_BANK_W{1'b0}};
    end else if (eng_clear) begin
      guard_map <= {REGIONS{1'b0}};
      guard_open <= {RZF_SUBS{1'b0}};
      guard_open_bank <= {RZF_SUBS * RZF_O_BANK_W{1'b0}};
    end else begin
      guard_map <= guard_set | (guard_map & ~guard_clear);
      if (cmt_valid) begin
        guard_open[cmt_sub] <= ~cmt_last;
        guard_open_bank[cmt_sub*RZF_O_BANK_W+:RZF_O_BANK_W] <= cmt_wrbank;
      end
    end
  end

  // Refusal. A region counts as protected from the cycle of the commit that
  // sets it through the cycle of the event that clears it, so a write that
  // meets either event is refused.
  wire [REGION_SLOTS-1:0] guard_prot = {{REGION_SLOTS - REGIONS{1'b0}}, guard_map | guard_set};

  wire o_wr_held = guard_prot[{o_wr_bank, o_wr_sub}];
  wire ml_wr_held = guard_prot[{ml_wr_copy, ml_wr_sub}];
  wire ca_wr_held = guard_prot[{ca_wr_copy, ca_wr_sub}];

  // Place parity. The ML parity also covers its enable and is checked every
  // cycle, so an ML write that appears or vanishes on the way is caught.
  wire o_par_bad = o_wr_en & (^{o_wr_bank, o_wr_sub, o_wr_par});
  wire ml_par_bad = ^{ml_wr_en, ml_wr_copy, ml_wr_row, ml_wr_par};
  wire ca_par_bad = ca_wr_en & (^{ca_wr_copy, ca_wr_sub, ca_wr_par});
  wire any_par_bad = o_par_bad | ml_par_bad | ca_par_bad;

  assign o_wr_refuse  = o_wr_en & (o_wr_held | o_par_bad);
  assign ml_wr_refuse = ml_wr_en & (ml_wr_held | ml_par_bad);
  assign ca_wr_refuse = ca_wr_en & (ca_wr_held | ca_par_bad);
  wire ml_wr_report = ml_wr_refuse | ml_par_bad;

  // Report, the O write first
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_wr_refused <= 1'b0;
      spad_wr_refused_bank <= {RZF_O_BANK_W{1'b0}};
      spad_wr_refused_sub <= {RZF_SUB_W{1'b0}};
      spad_wr_refused_par <= 1'b0;
    end else if (eng_clear) begin
      spad_wr_refused <= 1'b0;
      spad_wr_refused_bank <= {RZF_O_BANK_W{1'b0}};
      spad_wr_refused_sub <= {RZF_SUB_W{1'b0}};
      spad_wr_refused_par <= 1'b0;
    end else begin
      spad_wr_refused <= o_wr_refuse | ml_wr_report | ca_wr_refuse;
      spad_wr_refused_par <= any_par_bad;
      if (o_wr_refuse) begin
        spad_wr_refused_bank <= o_wr_bank;
        spad_wr_refused_sub  <= o_wr_sub;
      end else if (ml_wr_report) begin
        spad_wr_refused_bank <= ml_wr_copy;
        spad_wr_refused_sub  <= ml_wr_sub;
      end else if (ca_wr_refuse) begin
        spad_wr_refused_bank <= ca_wr_copy;
        spad_wr_refused_sub  <= ca_wr_sub;
      end
    end
  end

endmodule
