// Read-data unpacker. Each read ID has a tracker that knows where the next
// scratchpad unit (up to 64 bytes of one row) starts relative to the beat
// about to arrive, and the top 48 bytes of the ID's previous beat. A unit is
// cut out of {beat, carry} when its last byte arrives, one unit per cycle, so
// a beat is held for as many cycles as units end in it and released in the
// cycle of its last one. Beats of stale or failed fills are consumed with the
// same bookkeeping and no write. The destination fields of a tracker carry a
// parity bit from the compared request on, and a unit whose tracker fails it
// is not written, nor is any later unit of that burst. The tracker is read
// with a one-hot copy of the beat's ID that we keep in registers of our
// own, loaded and released with the R register.
module rzf_rdma_unpack #(
    parameter DEST_PARITY = 1
) (
    clk,
    rst_n,
    eng_clear,
    in_valid,
    in_ready,
    in_id,
    in_id_hot,
    hot_push,
    hot_in,
    hot_pop,
    in_data,
    in_resp,
    in_last,
    init_valid,
    init_id,
    init_chain_only,
    init_desc,
    init_fill,
    init_kind,
    init_pos,
    init_unit,
    init_upr,
    init_full,
    init_tail,
    init_dest,
    init_dest_row,
    init_row_pitch,
    init_unit_pitch,
    init_rows,
    init_qrow,
    fill_drop,
    unit_valid,
    unit_ready,
    unit_fill,
    unit_kind,
    unit_dest,
    unit_data,
    unit_qrow,
    unit_nonfinite,
    burst_done,
    burst_done_id,
    burst_done_fill,
    dsc_rsp,
    dsc_rsp_data,
    dsc_rsp_last,
    dsc_rsp_err,
    par_err
);
  // Shared sizes, only part of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam FILL_W = 3;
  localparam FILLS = 8;
  localparam DEST_W = 11;
  localparam ROWS_W = 8;
  localparam IDS = RZF_AXI_RD_IDS;
  localparam GRANULE_W = 128;
  localparam GRANULES = RZF_AXI_DATA_W / GRANULE_W;  // 4, also in BEAT_GRANULES
  localparam CARRY_W = RZF_AXI_DATA_W - GRANULE_W;
  localparam WINDOW = 2 * GRANULES + 2;
  localparam ELEMS = RZF_AXI_DATA_W / RZF_BF16_W;
  localparam GRANULE_ELEMS = GRANULE_W / RZF_BF16_W;
  localparam PICK_W = GRANULES * WINDOW;
  localparam [1:0] KIND_BIAS = 2'd3;
  localparam [2:0] FULL_BF16 = 3'd4;
  localparam [4:0] BEAT_GRANULES = 5'd4;

  input wire clk;
  input wire rst_n;
  input wire eng_clear;
  input wire in_valid;
  output wire in_ready;
  input wire [RZF_AXI_ID_W-1:0] in_id;
  input wire [IDS-1:0] in_id_hot;
  input wire hot_push;
  input wire [IDS-1:0] hot_in;
  input wire hot_pop;
  input wire [RZF_AXI_DATA_W-1:0] in_data;
  // OKAY and EXOKAY look alike here, SLVERR and DECERR too
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [1:0] in_resp;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire in_last;
  input wire init_valid;
  input wire [RZF_AXI_ID_W-1:0] init_id;
  input wire init_chain_only;
  input wire init_desc;
  input wire [FILL_W-1:0] init_fill;
  input wire [1:0] init_kind;
  input wire [2:0] init_pos;
  input wire [2:0] init_unit;
  input wire [3:0] init_upr;
  input wire [2:0] init_full;
  input wire [2:0] init_tail;
  input wire [DEST_W-1:0] init_dest;
  input wire [DEST_W-1:0] init_dest_row;
  input wire [3:0] init_row_pitch;
  input wire [1:0] init_unit_pitch;
  input wire [ROWS_W-1:0] init_rows;
  input wire [RZF_BROW_W-1:0] init_qrow;
  input wire [FILLS-1:0] fill_drop;
  output wire unit_valid;
  input wire unit_ready;
  output wire [FILL_W-1:0] unit_fill;
  output wire [1:0] unit_kind;
  output wire [DEST_W-1:0] unit_dest;
  output reg [RZF_AXI_DATA_W-1:0] unit_data;
  output wire [RZF_BROW_W-1:0] unit_qrow;
  output wire unit_nonfinite;
  output reg burst_done;
  output reg [RZF_AXI_ID_W-1:0] burst_done_id;
  output reg [FILL_W-1:0] burst_done_fill;
  output reg dsc_rsp;
  output reg [RZF_AXI_DATA_W-1:0] dsc_rsp_data;
  output reg dsc_rsp_last;
  output reg dsc_rsp_err;
  output reg par_err;

  // Trackers
  reg tk_desc[0:IDS-1];
  reg [FILL_W-1:0] tk_fill[0:IDS-1];
  reg [1:0] tk_kind[0:IDS-1];
  reg [3:0] tk_pos[0:IDS-1];
  reg [2:0] tk_unit[0:IDS-1];
  reg [3:0] tk_upr[0:IDS-1];
  reg [2:0] tk_full[0:IDS-1];
  reg [2:0] tk_tail[0:IDS-1];
  reg [DEST_W-1:0] tk_dest[0:IDS-1];
  reg [DEST_W-1:0] tk_dest_row[0:IDS-1];
  reg [3:0] tk_row_pitch[0:IDS-1];
  reg [1:0] tk_unit_pitch[0:IDS-1];
  reg [ROWS_W-1:0] tk_rows[0:IDS-1];
  reg [RZF_BROW_W-1:0] tk_qrow[0:IDS-1];
  reg [CARRY_W-1:0] tk_carry[0:IDS-1];
  reg [GRANULES-2:0] tk_carry_nonfinite[0:IDS-1];
  reg [PICK_W-1:0] tk_pick[0:IDS-1];
  reg tk_par[0:IDS-1];
  reg tk_bad[0:IDS-1];

  // One-hot ID of the beat in hand
  // The R register's one-hot ID drives about 500 tracker bits per ID, and
  // reached us only after its share of the period at our input, so the
  // select missed the clock. We keep the same ID in two registers of our
  // own, written as the R skid writes its own: they take every beat that
  // the port transfers and release it with the R register, so the select
  // starts at a flop of this module. They are written out here rather than
  // as an rzf_skid, whose outputs would again arrive through a port. A
  // difference from the R register's copy is reported as a parity error.
  reg sel_out_valid;
  reg sel_spare_valid;
  reg [IDS-1:0] sel_hot;
  reg [IDS-1:0] sel_spare_hot;
  wire sel_free = ~sel_out_valid | hot_pop;
  wire sel_spare_next = ~sel_free & (sel_spare_valid | hot_push);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_out_valid   <= 1'b0;
      sel_spare_valid <= 1'b0;
    end else begin
      sel_spare_valid <= sel_spare_next;
      if (sel_free) begin
        sel_out_valid <= sel_spare_valid | hot_push;
      end
    end
  end

  always @(posedge clk) begin
    if (sel_free) begin
      sel_hot <= sel_spare_valid ? sel_spare_hot : hot_in;
    end
    if (!sel_free && hot_push) begin
      sel_spare_hot <= hot_in;
    end
  end

  wire sel_diff = (DEST_PARITY != 0) & in_valid & (sel_hot != in_id_hot);

  // Tracker of the beat in hand
  // The one-hot ID selects it with AND-OR, because a decoder of the binary
  // ID in front of 500 tracker bits per ID missed the clock. Writes still
  // take the binary ID.
  reg cur_desc;
  reg [FILL_W-1:0] cur_fill;
  reg [1:0] cur_kind;
  reg [3:0] cur_pos;
  reg [2:0] cur_unit;
  reg [3:0] cur_upr;
  reg [2:0] cur_full;
  reg [2:0] cur_tail;
  reg [DEST_W-1:0] cur_dest;
  reg [DEST_W-1:0] cur_dest_row;
  reg [3:0] cur_row_pitch;
  reg [1:0] cur_unit_pitch;
  reg [ROWS_W-1:0] cur_rows;
  reg [RZF_BROW_W-1:0] cur_qrow;
  reg [CARRY_W-1:0] cur_carry;
  reg [GRANULES-2:0] cur_carry_nonfinite;
  reg [PICK_W-1:0] cur_pick;
  reg cur_bad;
  integer sel;

  always @(*) begin
    cur_desc = 1'b0;
    cur_fill = {FILL_W{1'b0}};
    cur_kind = 2'd0;
    cur_pos = 4'd0;
    cur_unit = 3'd0;
    cur_upr = 4'd0;
    cur_full = 3'd0;
    cur_tail = 3'd0;
    cur_dest = {DEST_W{1'b0}};
    cur_dest_row = {DEST_W{1'b0}};
    cur_row_pitch = 4'd0;
    cur_unit_pitch = 2'd0;
    cur_rows = {ROWS_W{1'b0}};
    cur_qrow = {RZF_BROW_W{1'b0}};
    cur_carry = {CARRY_W{1'b0}};
    cur_carry_nonfinite = {(GRANULES - 1) {1'b0}};
    cur_pick = {PICK_W{1'b0}};
    cur_bad = 1'b0;
    for (sel = 0; sel < IDS; sel = sel + 1) begin
      if (sel_hot[sel]) begin
        cur_desc = cur_desc | tk_desc[sel];
        cur_fill = cur_fill | tk_fill[sel];
        cur_kind = cur_kind | tk_kind[sel];
        cur_pos = cur_pos | tk_pos[sel];
        cur_unit = cur_unit | tk_unit[sel];
        cur_upr = cur_upr | tk_upr[sel];
        cur_full = cur_full | tk_full[sel];
        cur_tail = cur_tail | tk_tail[sel];
        cur_dest = cur_dest | tk_dest[sel];
        cur_dest_row = cur_dest_row | tk_dest_row[sel];
        cur_row_pitch = cur_row_pitch | tk_row_pitch[sel];
        cur_unit_pitch = cur_unit_pitch | tk_unit_pitch[sel];
        cur_rows = cur_rows | tk_rows[sel];
        cur_qrow = cur_qrow | tk_qrow[sel];
        cur_carry = cur_carry | tk_carry[sel];
        cur_carry_nonfinite = cur_carry_nonfinite | tk_carry_nonfinite[sel];
        cur_pick = cur_pick | tk_pick[sel];
        cur_bad = cur_bad | tk_bad[sel];
      end
    end
  end

  // Fit, parity and drop status of every tracker
  // These come from the tracker flops (and fill_drop) alone, so the beat's
  // ID only selects one bit of each, and the adders and the parity tree stay
  // off the path from in_id to unit_valid and in_ready.
  wire [IDS-1:0] tk_fits;
  wire [IDS-1:0] tk_next_fits;
  wire [IDS-1:0] tk_par_fail;
  wire [IDS-1:0] tk_drop;

  genvar id;
  generate
    for (id = 0; id < IDS; id = id + 1) begin : g_status
      wire row_end = {1'b0, tk_unit[id]} == tk_upr[id] - 1'b1;
      wire [2:0] len = row_end ? tk_tail[id] : tk_full[id];
      wire [4:0] unit_end = {tk_pos[id][3], tk_pos[id]} + {2'b00, len};
      wire [2:0] later_unit = row_end ? 3'd0 : tk_unit[id] + 1'b1;
      wire [2:0] later_len = ({1'b0, later_unit} == tk_upr[id] - 1'b1) ? tk_tail[id] : tk_full[id];
      wire [4:0] later_end = unit_end + {2'b00, later_len};
      wire last = row_end & (tk_rows[id] == 8'd1);
      wire unit_in_beat = $signed(unit_end) <= $signed(BEAT_GRANULES);
      wire later_in_beat = $signed(later_end) <= $signed(BEAT_GRANULES);

      assign tk_fits[id] = (tk_rows[id] != {ROWS_W{1'b0}}) & unit_in_beat;
      assign tk_next_fits[id] = ~last & later_in_beat;
      assign tk_par_fail[id] = (^{tk_fill[id], tk_kind[id], tk_dest[id], tk_dest_row[id]}) !=
          tk_par[id];
      assign tk_drop[id] = fill_drop[tk_fill[id]];
    end
  endgenerate

  // This unit and the next one, positions in 16-byte granules relative to
  // the beat in hand (negative: the unit began in the carry)
  wire cur_row_end = {1'b0, cur_unit} == cur_upr - 1'b1;
  wire [2:0] cur_len = cur_row_end ? cur_tail : cur_full;
  wire cur_any = cur_rows != {ROWS_W{1'b0}};
  wire [3:0] cur_end = cur_pos + {1'b0, cur_len};
  wire cur_fits = |(tk_fits & sel_hot);
  wire [2:0] next_unit = cur_row_end ? 3'd0 : cur_unit + 1'b1;
  wire [2:0] next_len = ({1'b0, next_unit} == cur_upr - 1'b1) ? cur_tail : cur_full;
  wire next_fits = |(tk_next_fits & sel_hot);
  wire [DEST_W-1:0] next_dest_row = cur_dest_row + {{(DEST_W - 4) {1'b0}}, cur_row_pitch};
  wire [DEST_W-1:0] next_dest =
      cur_row_end ? next_dest_row : cur_dest + {{(DEST_W - 2) {1'b0}}, cur_unit_pitch};

  // Destination parity: fill (and with it the buffer), kind (the region),
  // unit and row word addresses
  wire [DEST_W-1:0] keep_dest_row = cur_row_end ? next_dest_row : cur_dest_row;
  wire cur_par_fail = |(tk_par_fail & sel_hot);
  wire dest_fail = (DEST_PARITY != 0) & (cur_par_fail | cur_bad);
  wire next_par = ^{cur_fill, cur_kind, next_dest, keep_dest_row};

  // A unit that fails the parity is taken only with unit_ready, as a
  // written one would be, so that the checksum branch's unpacker, which
  // keeps its own trackers, stays in step
  wire beat_error = in_resp[1];
  wire unit_drop = |(tk_drop & sel_hot) | beat_error;
  wire take_unit = in_valid & ~cur_desc & cur_fits & (unit_drop | unit_ready);
  wire release_beat = in_valid & (cur_desc | ~cur_fits | (take_unit & ~next_fits));
  wire [3:0] release_pos = (take_unit ? cur_end : cur_pos) - BEAT_GRANULES[3:0];

  // Unit extraction from {beat, carry}
  // Every tracker keeps the window slot of each granule of its next unit in
  // one-hot form, updated with its position. The beat's ID then selects
  // ready picks, and no position adder or decoder lies between in_id and
  // unit_data.
  function [PICK_W-1:0] unit_picks;
    input [3:0] pos;
    input [2:0] len;
    integer lane;
    integer place;
    reg [3:0] at;
    begin
      unit_picks = {PICK_W{1'b0}};
      for (lane = 0; lane < GRANULES; lane = lane + 1) begin
        at = pos + 4'd3 + lane[3:0];
        for (place = 0; place < WINDOW; place = place + 1) begin
          if (lane < len && at == place[3:0]) begin
            unit_picks[WINDOW*lane+place] = 1'b1;
          end
        end
      end
    end
  endfunction

  reg [GRANULE_W-1:0] window[0:WINDOW-1];
  integer granule;
  integer slot;

  always @(*) begin
    for (granule = 0; granule < WINDOW; granule = granule + 1) begin
      window[granule] = {GRANULE_W{1'b0}};
    end
    for (granule = 0; granule < GRANULES - 1; granule = granule + 1) begin
      window[granule] = cur_carry[granule*GRANULE_W+:GRANULE_W];
    end
    for (granule = 0; granule < GRANULES; granule = granule + 1) begin
      window[GRANULES-1+granule] = in_data[granule*GRANULE_W+:GRANULE_W];
    end
    for (granule = 0; granule < GRANULES; granule = granule + 1) begin
      unit_data[granule*GRANULE_W+:GRANULE_W] = {GRANULE_W{1'b0}};
      for (slot = 0; slot < WINDOW; slot = slot + 1) begin
        unit_data[granule*GRANULE_W+:GRANULE_W] = unit_data[granule*GRANULE_W+:GRANULE_W] |
            ({GRANULE_W{cur_pick[WINDOW*granule+slot]}} & window[slot]);
      end
    end
  end

  // Non-finite BF16 elements (exponent all ones)
  // The flags are found per granule of the beat and kept with the carry, and
  // a unit's flag is the OR over the granules it takes. Reducing the cut-out
  // unit instead put the whole extraction mux in front of a 32-input OR.
  reg [GRANULES-1:0] beat_nonfinite;
  reg [WINDOW-1:0] window_nonfinite;
  reg unit_any_nonfinite;
  integer elem;

  always @(*) begin
    beat_nonfinite = {GRANULES{1'b0}};
    for (elem = 0; elem < ELEMS; elem = elem + 1) begin
      beat_nonfinite[elem/GRANULE_ELEMS] = beat_nonfinite[elem/GRANULE_ELEMS] |
          (&in_data[elem*RZF_BF16_W+7+:8]);
    end
  end

  always @(*) begin
    window_nonfinite = {{(WINDOW - 2 * GRANULES + 1) {1'b0}}, beat_nonfinite, cur_carry_nonfinite};
    unit_any_nonfinite = 1'b0;
    for (granule = 0; granule < GRANULES; granule = granule + 1) begin
      for (slot = 0; slot < WINDOW; slot = slot + 1) begin
        unit_any_nonfinite = unit_any_nonfinite |
            (cur_pick[WINDOW*granule+slot] & window_nonfinite[slot]);
      end
    end
  end

  // Picks after this cycle's take or release, and after an init
  wire [3:0] pick_pos = release_beat ? (cur_any ? release_pos : cur_pos) : cur_end;
  wire [2:0] pick_len = take_unit ? next_len : cur_len;
  wire [PICK_W-1:0] next_pick = unit_picks(pick_pos, pick_len);
  wire init_row_end = {1'b0, init_unit} == init_upr - 1'b1;
  wire [PICK_W-1:0] init_pick = unit_picks({1'b0, init_pos}, init_row_end ? init_tail : init_full);

  assign unit_valid = in_valid & ~cur_desc & cur_fits & ~unit_drop & ~dest_fail;
  assign unit_fill = cur_fill;
  assign unit_kind = cur_kind;
  assign unit_dest = cur_dest;
  assign unit_qrow = cur_qrow;
  assign unit_nonfinite = unit_any_nonfinite & (cur_kind != KIND_BIAS) & (cur_full == FULL_BF16);
  assign in_ready = release_beat;

  // Tracker updates
  always @(posedge clk) begin
    if (init_valid) begin
      if (!init_chain_only) begin
        tk_desc[init_id] <= init_desc;
        tk_fill[init_id] <= init_fill;
        tk_kind[init_id] <= init_kind;
        tk_pos[init_id] <= {1'b0, init_pos};
        tk_pick[init_id] <= init_pick;
        tk_unit[init_id] <= init_unit;
        tk_upr[init_id] <= init_upr;
        tk_full[init_id] <= init_full;
        tk_tail[init_id] <= init_tail;
        tk_dest[init_id] <= init_dest;
        tk_dest_row[init_id] <= init_dest_row;
        tk_row_pitch[init_id] <= init_row_pitch;
        tk_unit_pitch[init_id] <= init_unit_pitch;
        tk_rows[init_id] <= init_rows;
        tk_qrow[init_id] <= init_qrow;
        tk_par[init_id] <= ^{init_fill, init_kind, init_dest, init_dest_row};
        tk_bad[init_id] <= 1'b0;
      end
    end

    if (take_unit) begin
      tk_unit[in_id] <= next_unit;
      tk_dest[in_id] <= next_dest;
      tk_par[in_id]  <= next_par;
      if (dest_fail) begin
        tk_bad[in_id] <= 1'b1;
      end
      if (cur_row_end) begin
        tk_dest_row[in_id] <= next_dest_row;
        tk_rows[in_id] <= cur_rows - 1'b1;
        tk_qrow[in_id] <= cur_qrow + 1'b1;
      end
    end

    if ((release_beat && !cur_desc) || take_unit) begin
      tk_pick[in_id] <= next_pick;
    end

    if (release_beat && !cur_desc) begin
      tk_carry[in_id] <= in_data[RZF_AXI_DATA_W-1:GRANULE_W];
      tk_carry_nonfinite[in_id] <= beat_nonfinite[GRANULES-1:1];
      if (cur_any) begin
        tk_pos[in_id] <= release_pos;
      end
    end else if (take_unit) begin
      tk_pos[in_id] <= cur_end;
    end
  end

  // Completions, errors and descriptor beats
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_done <= 1'b0;
      burst_done_id <= {RZF_AXI_ID_W{1'b0}};
      burst_done_fill <= {FILL_W{1'b0}};
      dsc_rsp <= 1'b0;
      dsc_rsp_last <= 1'b0;
      dsc_rsp_err <= 1'b0;
      par_err <= 1'b0;
    end else if (eng_clear) begin
      burst_done <= 1'b0;
      burst_done_id <= {RZF_AXI_ID_W{1'b0}};
      burst_done_fill <= {FILL_W{1'b0}};
      dsc_rsp <= 1'b0;
      dsc_rsp_last <= 1'b0;
      dsc_rsp_err <= 1'b0;
      par_err <= 1'b0;
    end else begin
      par_err <= (take_unit & dest_fail & ~unit_drop) | sel_diff;
      burst_done <= release_beat & in_last;
      burst_done_id <= in_id;
      burst_done_fill <= cur_fill;
      dsc_rsp <= in_valid & cur_desc;
      dsc_rsp_last <= in_last;
      dsc_rsp_err <= beat_error;
    end
  end

  always @(posedge clk) begin
    if (in_valid && cur_desc) begin
      dsc_rsp_data <= in_data;
    end
  end

endmodule
