// Read return path of the scratchpad. It follows every granted read
// through the two bank cycles, steers the corrected words and the Q read
// parity that the banks formed to their ports in cycle 3, and captures a
// corrected Q or K/V word for its write-back. It takes the cycle-1 place of every Q, K and V read
// from the scratchpad, which also gives it to the banks for their check, and
// carries a parity bit over the Q read's place from there to the output
// steering. It also tells the scrubber whether a write meets its
// address and which bank of a scrubbed buffer held a corrected word.
module rzf_spad_rdpath #(
    parameter RZF_HAS_SAFETY = 1
) (
    clk,
    rst_n,
    eng_clear,
    init_busy,
    q_rd_gnt,
    q_rd_data,
    q_rd_par,
    k_rd_gnt,
    k_rd_data,
    v_rd_gnt,
    v_rd_data,
    o_rd_gnt,
    o_rd_bank,
    o_rd_data,
    n_rd_gnt,
    n_rd_bank,
    n_rd_data,
    q_buf_s1,
    q_addr_s1,
    k_slot_s1,
    k_addr_s1,
    v_slot_s1,
    v_addr_s1,
    q_steer_double,
    q_write_any,
    q_write_addr_a,
    q_write_addr_b,
    kv_write_any,
    kv_write_addr,
    o_write_any,
    o_write_addr,
    bank_rdata,
    bank_rpar,
    bank_single,
    wbq_fire,
    wbq_valid,
    wbq_buf,
    wbq_bank,
    wbq_addr,
    wbq_data,
    wbk_fire,
    wbk_valid,
    wbk_slot,
    wbk_bank,
    wbk_addr,
    wbk_data,
    scrub_gnt,
    scrub_write,
    scrub_unit,
    scrub_addr,
    scrub_write_hit,
    scrub_res_valid,
    scrub_res_single,
    scrub_res_bank,
    scrub_res_data
);
  // Shared sizes, only part of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BANKS = RZF_Q_BUFS * RZF_Q_BANKS + RZF_KV_BANKS + RZF_O_BANKS * RZF_O_ECC_BANKS;
  localparam BANK_INDEX_W = 6;
  localparam Q_BANK0 = 0;
  localparam KV_BANK0 = Q_BANK0 + RZF_Q_BUFS * RZF_Q_BANKS;
  localparam O_BANK0 = KV_BANK0 + RZF_KV_BANKS;
  localparam KV_SLOT_BANKS = 2;
  localparam SCRUB_UNIT_W = 4;
  localparam SCRUB_BANK_W = 3;
  localparam SCRUB_KV_UNIT0 = RZF_Q_BUFS;
  localparam SCRUB_O_UNIT0 = SCRUB_KV_UNIT0 + RZF_KV_SLOTS;
  localparam SAFETY_ON = (RZF_HAS_SAFETY != 0);
  localparam PAR_GROUP_W = 64;
  localparam WORD_PAR_W = RZF_WORD_W / PAR_GROUP_W;
  localparam Q_PAR_W = RZF_Q_RD_W / PAR_GROUP_W;

  input wire clk;
  input wire rst_n;
  input wire eng_clear;
  input wire init_busy;

  input wire q_rd_gnt;
  output reg [RZF_Q_RD_W-1:0] q_rd_data;
  output wire [Q_PAR_W-1:0] q_rd_par;

  input wire k_rd_gnt;
  output reg [RZF_KV_RD_W-1:0] k_rd_data;

  input wire v_rd_gnt;
  output reg [RZF_KV_RD_W-1:0] v_rd_data;

  input wire o_rd_gnt;
  input wire [RZF_O_BANK_W-1:0] o_rd_bank;
  output reg [RZF_O_WORD_W-1:0] o_rd_data;

  input wire n_rd_gnt;
  input wire [RZF_O_BANK_W-1:0] n_rd_bank;
  output reg [RZF_O_WORD_W-1:0] n_rd_data;

  input wire q_buf_s1;
  input wire [RZF_BANK_ADDR_W-1:0] q_addr_s1;
  input wire [RZF_SLOT_W-1:0] k_slot_s1;
  input wire [RZF_BANK_ADDR_W-1:0] k_addr_s1;
  input wire [RZF_SLOT_W-1:0] v_slot_s1;
  input wire [RZF_BANK_ADDR_W-1:0] v_addr_s1;
  output wire [RZF_Q_BUFS*RZF_Q_BANKS-1:0] q_steer_double;

  input wire [RZF_Q_BUFS-1:0] q_write_any;
  input wire [RZF_Q_BUFS*RZF_BANK_ADDR_W-1:0] q_write_addr_a;
  input wire [RZF_Q_BUFS*RZF_BANK_ADDR_W-1:0] q_write_addr_b;
  input wire [RZF_KV_SLOTS-1:0] kv_write_any;
  input wire [RZF_KV_SLOTS*RZF_BANK_ADDR_W-1:0] kv_write_addr;
  input wire [RZF_O_BANKS-1:0] o_write_any;
  input wire [RZF_O_BANKS*RZF_BANK_ADDR_W-1:0] o_write_addr;
  input wire [BANKS*RZF_WORD_W-1:0] bank_rdata;
  input wire [RZF_Q_BUFS*RZF_Q_BANKS*WORD_PAR_W-1:0] bank_rpar;
  input wire [BANKS-1:0] bank_single;

  input wire wbq_fire;
  output reg wbq_valid;
  output reg wbq_buf;
  output reg [1:0] wbq_bank;
  output reg [RZF_BANK_ADDR_W-1:0] wbq_addr;
  output reg [RZF_WORD_W-1:0] wbq_data;
  input wire wbk_fire;
  output reg wbk_valid;
  output reg [RZF_SLOT_W-1:0] wbk_slot;
  output reg wbk_bank;
  output reg [RZF_BANK_ADDR_W-1:0] wbk_addr;
  output reg [RZF_WORD_W-1:0] wbk_data;

  input wire scrub_gnt;
  input wire scrub_write;
  input wire [SCRUB_UNIT_W-1:0] scrub_unit;
  input wire [RZF_BANK_ADDR_W-1:0] scrub_addr;
  output reg scrub_write_hit;
  output reg scrub_res_valid;
  output reg scrub_res_single;
  output reg [SCRUB_BANK_W-1:0] scrub_res_bank;
  output reg [RZF_WORD_W-1:0] scrub_res_data;

  // Write hit test: does any write this cycle land on this buffer and address
  function automatic q_hit;
    input [RZF_Q_BUFS-1:0] any;
    input [RZF_Q_BUFS*RZF_BANK_ADDR_W-1:0] addr_a;
    input [RZF_Q_BUFS*RZF_BANK_ADDR_W-1:0] addr_b;
    input buf_index;
    input [RZF_BANK_ADDR_W-1:0] addr;
    begin
      q_hit = any[buf_index] &
          ((addr_a[buf_index*RZF_BANK_ADDR_W+:RZF_BANK_ADDR_W] == addr) |
           (addr_b[buf_index*RZF_BANK_ADDR_W+:RZF_BANK_ADDR_W] == addr));
    end
  endfunction

  function automatic kv_hit;
    input [RZF_KV_SLOTS-1:0] any;
    input [RZF_KV_SLOTS*RZF_BANK_ADDR_W-1:0] addr_a;
    input [RZF_SLOT_W-1:0] slot;
    input [RZF_BANK_ADDR_W-1:0] addr;
    begin
      kv_hit = any[slot] & (addr_a[slot*RZF_BANK_ADDR_W+:RZF_BANK_ADDR_W] == addr);
    end
  endfunction

  function automatic o_hit;
    input [RZF_O_BANKS-1:0] any;
    input [RZF_O_BANKS*RZF_BANK_ADDR_W-1:0] addr_a;
    input [RZF_O_BANK_W-1:0] bank_index;
    input [RZF_BANK_ADDR_W-1:0] addr;
    begin
      o_hit = any[bank_index] & (addr_a[bank_index*RZF_BANK_ADDR_W+:RZF_BANK_ADDR_W] == addr);
    end
  endfunction

  // Read port pipelines
  reg q_valid_s1;
  reg q_valid_s2;
  reg k_valid_s1;
  reg k_valid_s2;
  reg v_valid_s1;
  reg v_valid_s2;
  reg o_valid_s1;
  reg o_valid_s2;
  reg n_valid_s1;
  reg n_valid_s2;
  reg scrub_valid_s1;
  reg scrub_valid_s2;
  reg q_kill_s2;
  reg k_kill_s2;
  reg v_kill_s2;
  reg q_buf_s2;
  reg [RZF_BANK_ADDR_W-1:0] q_addr_s2;
  reg q_place_par_s2;
  reg [RZF_SLOT_W-1:0] k_slot_s2;
  reg [RZF_BANK_ADDR_W-1:0] k_addr_s2;
  reg [RZF_SLOT_W-1:0] v_slot_s2;
  reg [RZF_BANK_ADDR_W-1:0] v_addr_s2;
  reg [RZF_O_BANK_W-1:0] o_bank_s1;
  reg [RZF_O_BANK_W-1:0] o_bank_s2;
  reg [RZF_O_BANK_W-1:0] n_bank_s1;
  reg [RZF_O_BANK_W-1:0] n_bank_s2;
  reg [SCRUB_UNIT_W-1:0] scrub_unit_s1;
  reg [SCRUB_UNIT_W-1:0] scrub_unit_s2;

  wire q_hit_s1 = q_hit(q_write_any, q_write_addr_a, q_write_addr_b, q_buf_s1, q_addr_s1);
  wire q_hit_s2 = q_hit(q_write_any, q_write_addr_a, q_write_addr_b, q_buf_s2, q_addr_s2);
  wire k_hit_s1 = kv_hit(kv_write_any, kv_write_addr, k_slot_s1, k_addr_s1);
  wire k_hit_s2 = kv_hit(kv_write_any, kv_write_addr, k_slot_s2, k_addr_s2);
  wire v_hit_s1 = kv_hit(kv_write_any, kv_write_addr, v_slot_s1, v_addr_s1);
  wire v_hit_s2 = kv_hit(kv_write_any, kv_write_addr, v_slot_s2, v_addr_s2);
  wire scrub_read_gnt = scrub_gnt & ~scrub_write;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_valid_s1 <= 1'b0;
      q_valid_s2 <= 1'b0;
      k_valid_s1 <= 1'b0;
      k_valid_s2 <= 1'b0;
      v_valid_s1 <= 1'b0;
      v_valid_s2 <= 1'b0;
      o_valid_s1 <= 1'b0;
      o_valid_s2 <= 1'b0;
      n_valid_s1 <= 1'b0;
      n_valid_s2 <= 1'b0;
      scrub_valid_s1 <= 1'b0;
      scrub_valid_s2 <= 1'b0;
      q_kill_s2 <= 1'b0;
      k_kill_s2 <= 1'b0;
      v_kill_s2 <= 1'b0;
    end else if (eng_clear) begin
      q_valid_s1 <= 1'b0;
      q_valid_s2 <= 1'b0;
      k_valid_s1 <= 1'b0;
      k_valid_s2 <= 1'b0;
      v_valid_s1 <= 1'b0;
      v_valid_s2 <= 1'b0;
      o_valid_s1 <= 1'b0;
      o_valid_s2 <= 1'b0;
      n_valid_s1 <= 1'b0;
      n_valid_s2 <= 1'b0;
      scrub_valid_s1 <= 1'b0;
      scrub_valid_s2 <= 1'b0;
      q_kill_s2 <= 1'b0;
      k_kill_s2 <= 1'b0;
      v_kill_s2 <= 1'b0;
    end else begin
      q_valid_s1 <= q_rd_gnt;
      q_valid_s2 <= q_valid_s1;
      k_valid_s1 <= k_rd_gnt;
      k_valid_s2 <= k_valid_s1;
      v_valid_s1 <= v_rd_gnt;
      v_valid_s2 <= v_valid_s1;
      o_valid_s1 <= o_rd_gnt;
      o_valid_s2 <= o_valid_s1;
      n_valid_s1 <= n_rd_gnt;
      n_valid_s2 <= n_valid_s1;
      scrub_valid_s1 <= scrub_read_gnt;
      scrub_valid_s2 <= scrub_valid_s1;
      q_kill_s2 <= q_hit_s1;
      k_kill_s2 <= k_hit_s1;
      v_kill_s2 <= v_hit_s1;
    end
  end

  always @(posedge clk) begin
    q_buf_s2 <= q_buf_s1;
    q_addr_s2 <= q_addr_s1;
    q_place_par_s2 <= ^{q_buf_s1, q_addr_s1};
    k_slot_s2 <= k_slot_s1;
    k_addr_s2 <= k_addr_s1;
    v_slot_s2 <= v_slot_s1;
    v_addr_s2 <= v_addr_s1;
    o_bank_s1 <= o_rd_bank;
    o_bank_s2 <= o_bank_s1;
    n_bank_s1 <= n_rd_bank;
    n_bank_s2 <= n_bank_s1;
    scrub_unit_s1 <= scrub_unit;
    scrub_unit_s2 <= scrub_unit_s1;
  end

  // Steering place check. The banks checked the words against the cycle-1
  // place, so a place that changes after that is reported as uncorrectable
  // on every bank of the buffer and not written back.
  wire q_steer_bad = SAFETY_ON & q_valid_s2 & (q_place_par_s2 ^ (^{q_buf_s2, q_addr_s2}));

  assign q_steer_double = {
    {RZF_Q_BANKS{q_steer_bad & q_buf_s2}}, {RZF_Q_BANKS{q_steer_bad & ~q_buf_s2}}
  };

  // Output steering
  wire [RZF_Q_BANKS*RZF_WORD_W-1:0] q_bank_words =
      bank_rdata[(Q_BANK0+q_buf_s2*RZF_Q_BANKS)*RZF_WORD_W+:RZF_Q_BANKS*RZF_WORD_W];
  wire [RZF_Q_BANKS-1:0] q_bank_single = bank_single[Q_BANK0+q_buf_s2*RZF_Q_BANKS+:RZF_Q_BANKS];
  wire [RZF_KV_RD_W-1:0] k_bank_words = bank_rdata[(KV_BANK0+k_slot_s2*KV_SLOT_BANKS)*RZF_WORD_W+:RZF_KV_RD_W];
  wire [RZF_KV_RD_W-1:0] v_bank_words = bank_rdata[(KV_BANK0+v_slot_s2*KV_SLOT_BANKS)*RZF_WORD_W+:RZF_KV_RD_W];
  wire [KV_SLOT_BANKS-1:0] k_bank_single = bank_single[KV_BANK0+k_slot_s2*KV_SLOT_BANKS+:KV_SLOT_BANKS];
  wire [KV_SLOT_BANKS-1:0] v_bank_single = bank_single[KV_BANK0+v_slot_s2*KV_SLOT_BANKS+:KV_SLOT_BANKS];
  reg [RZF_Q_RD_W-1:0] q_rotated;
  reg [Q_PAR_W-1:0] q_par_rotated;
  reg [1:0] q_source;
  reg [Q_PAR_W-1:0] q_rd_par_q;
  integer row;

  // Parity of every 64 corrected bits, formed in the banks from the
  // decoder's output; it passes the rotation with its data
  wire [RZF_Q_BANKS*WORD_PAR_W-1:0] q_bank_par =
      bank_rpar[q_buf_s2*RZF_Q_BANKS*WORD_PAR_W+:RZF_Q_BANKS*WORD_PAR_W];

  // Row 4g+i of chunk c sits in bank (i + c) mod 4
  always @(*) begin
    for (row = 0; row < RZF_Q_BANKS; row = row + 1) begin
      q_source = row[1:0] + q_addr_s2[1:0];
      q_rotated[row*RZF_WORD_W+:RZF_WORD_W] = q_bank_words[q_source*RZF_WORD_W+:RZF_WORD_W];
      q_par_rotated[row*WORD_PAR_W+:WORD_PAR_W] = q_bank_par[q_source*WORD_PAR_W+:WORD_PAR_W];
    end
  end

  always @(posedge clk) begin
    if (q_valid_s2) begin
      q_rd_data  <= q_rotated;
      q_rd_par_q <= q_par_rotated;
    end
    if (k_valid_s2) begin
      k_rd_data <= k_bank_words;
    end
    if (v_valid_s2) begin
      v_rd_data <= v_bank_words;
    end
    if (o_valid_s2) begin
      o_rd_data <= bank_rdata[(O_BANK0+o_bank_s2*RZF_O_ECC_BANKS)*RZF_WORD_W+:RZF_O_WORD_W];
    end
    if (n_valid_s2) begin
      n_rd_data <= bank_rdata[(O_BANK0+n_bank_s2*RZF_O_ECC_BANKS)*RZF_WORD_W+:RZF_O_WORD_W];
    end
  end

  // Write-back capture
  reg [1:0] q_wb_bank;
  reg k_wb_bank;
  reg v_wb_bank;
  integer index;

  always @(*) begin
    q_wb_bank = 2'd0;
    for (index = RZF_Q_BANKS - 1; index >= 0; index = index - 1) begin
      if (q_bank_single[index]) begin
        q_wb_bank = index[1:0];
      end
    end
    k_wb_bank = ~k_bank_single[0];
    v_wb_bank = ~v_bank_single[0];
  end

  wire q_wb_take = q_valid_s2 & (|q_bank_single) & ~q_kill_s2 & ~q_hit_s2 & ~q_steer_bad;
  wire k_wb_take = k_valid_s2 & (|k_bank_single) & ~k_kill_s2 & ~k_hit_s2;
  wire v_wb_take = v_valid_s2 & (|v_bank_single) & ~v_kill_s2 & ~v_hit_s2;
  wire wbq_cancel = wbq_valid & ~wbq_fire & q_hit(
      q_write_any, q_write_addr_a, q_write_addr_b, wbq_buf, wbq_addr
  );
  wire wbk_cancel = wbk_valid & ~wbk_fire & kv_hit(kv_write_any, kv_write_addr, wbk_slot, wbk_addr);
  wire wbq_load = q_wb_take & (~wbq_valid | wbq_fire);
  wire wbk_load = (k_wb_take | v_wb_take) & (~wbk_valid | wbk_fire);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbq_valid <= 1'b0;
      wbk_valid <= 1'b0;
    end else if (eng_clear | init_busy) begin
      wbq_valid <= 1'b0;
      wbk_valid <= 1'b0;
    end else begin
      wbq_valid <= wbq_load | (wbq_valid & ~wbq_fire & ~wbq_cancel);
      wbk_valid <= wbk_load | (wbk_valid & ~wbk_fire & ~wbk_cancel);
    end
  end

  always @(posedge clk) begin
    if (wbq_load) begin
      wbq_buf  <= q_buf_s2;
      wbq_bank <= q_wb_bank;
      wbq_addr <= q_addr_s2;
      wbq_data <= q_bank_words[q_wb_bank*RZF_WORD_W+:RZF_WORD_W];
    end
    if (wbk_load) begin
      wbk_slot <= k_wb_take ? k_slot_s2 : v_slot_s2;
      wbk_bank <= k_wb_take ? k_wb_bank : v_wb_bank;
      wbk_addr <= k_wb_take ? k_addr_s2 : v_addr_s2;
      wbk_data <= k_wb_take ? k_bank_words[k_wb_bank*RZF_WORD_W+:RZF_WORD_W] :
          v_bank_words[v_wb_bank*RZF_WORD_W+:RZF_WORD_W];
    end
  end

  // Scrub write hit
  always @(*) begin
    scrub_write_hit =
        o_hit(o_write_any, o_write_addr, scrub_unit[RZF_O_BANK_W-1:0] - 2'd2, scrub_addr);
    if (scrub_unit < SCRUB_KV_UNIT0) begin
      scrub_write_hit =
          q_hit(q_write_any, q_write_addr_a, q_write_addr_b, scrub_unit[0], scrub_addr);
    end else if (scrub_unit < SCRUB_O_UNIT0) begin
      scrub_write_hit =
          kv_hit(kv_write_any, kv_write_addr, scrub_unit[RZF_SLOT_W-1:0] - 2'd2, scrub_addr);
    end
  end

  // First bank of the scrubbed buffer with a corrected word. The result is
  // registered before it goes to the scrubber, because the bank flags arrive
  // late in cycle 2 and the pick fans out to a whole word.
  reg [BANK_INDEX_W-1:0] scrub_base_s2;
  reg [SCRUB_BANK_W:0] scrub_banks_s2;
  reg [BANK_INDEX_W-1:0] scrub_pick_index;
  reg scrub_pick_single;
  reg [SCRUB_BANK_W-1:0] scrub_pick_bank;

  always @(*) begin
    scrub_base_s2  = O_BANK0 + {scrub_unit_s2[1:0] - 2'd2, 3'b000};
    scrub_banks_s2 = RZF_O_ECC_BANKS;
    if (scrub_unit_s2 < SCRUB_KV_UNIT0) begin
      scrub_base_s2  = Q_BANK0 + {3'b000, scrub_unit_s2[0], 2'b00};
      scrub_banks_s2 = RZF_Q_BANKS;
    end else if (scrub_unit_s2 < SCRUB_O_UNIT0) begin
      scrub_base_s2  = KV_BANK0 + {3'b000, scrub_unit_s2[1:0] - 2'd2, 1'b0};
      scrub_banks_s2 = KV_SLOT_BANKS;
    end

    scrub_pick_single = 1'b0;
    scrub_pick_bank   = {SCRUB_BANK_W{1'b0}};
    for (index = RZF_O_ECC_BANKS - 1; index >= 0; index = index - 1) begin
      if (index < scrub_banks_s2 && bank_single[scrub_base_s2+index[BANK_INDEX_W-1:0]]) begin
        scrub_pick_single = 1'b1;
        scrub_pick_bank   = index[SCRUB_BANK_W-1:0];
      end
    end
    scrub_pick_index = scrub_base_s2 + {3'b000, scrub_pick_bank};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_res_valid  <= 1'b0;
      scrub_res_single <= 1'b0;
    end else if (eng_clear) begin
      scrub_res_valid  <= 1'b0;
      scrub_res_single <= 1'b0;
    end else begin
      scrub_res_valid  <= scrub_valid_s2;
      scrub_res_single <= scrub_valid_s2 & scrub_pick_single;
    end
  end

  always @(posedge clk) begin
    if (scrub_valid_s2) begin
      scrub_res_bank <= scrub_pick_bank;
      scrub_res_data <= bank_rdata[scrub_pick_index*RZF_WORD_W+:RZF_WORD_W];
    end
  end

  assign q_rd_par = SAFETY_ON ? q_rd_par_q : {Q_PAR_W{1'b0}};

endmodule
