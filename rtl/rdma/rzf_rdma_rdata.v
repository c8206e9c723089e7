// Response side of the read DMA: read errors taken at the port, the R skid,
// the unpacker that cuts beats of any ID into scratchpad units, and the E4M3
// conversion of the units of E4M3 tensors. With the safety layer the
// tile-sum branch registers the port's beats in a skid of its own, and the
// two skid outputs are compared every cycle, so an upset of either register
// starts a recovery. Each register holds the beat's ID in binary and one-hot.
module rzf_rdma_rdata #(
    parameter RZF_HAS_FP8 = 1,
    parameter RZF_HAS_SAFETY = 1
) (
    clk,
    rst_n,
    eng_clear,
    cfg_q_byte,
    cfg_k_byte,
    cfg_v_byte,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    r_busy,
    sum_valid,
    sum_data,
    sum_id_hot,
    sum_hot_push,
    sum_hot_in,
    sum_hot_pop,
    split_err,
    init_valid,
    init_id,
    init_chain_only,
    init_addr,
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
    rd_err,
    rd_err_addr,
    dsc_rsp,
    dsc_rsp_data,
    dsc_rsp_last,
    dsc_rsp_err,
    par_err
);
  // Shared sizes and layouts, only part of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam FILLS = 8;
  localparam FILL_W = 3;
  localparam DEST_W = 11;
  localparam ROWS_W = 8;
  localparam IDS = RZF_AXI_RD_IDS;
  localparam R_W = RZF_AXI_ID_W + RZF_AXI_DATA_W + 2 + 1;
  localparam RH_W = IDS + R_W;
  localparam PAIR_W = 2 * RZF_WORD_W;
  localparam UNIT_LANES = PAIR_W / RZF_BF16_W;
  localparam [1:0] KIND_Q = 2'd0;
  localparam [1:0] KIND_K = 2'd1;
  localparam [1:0] KIND_V = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire eng_clear;
  input wire cfg_q_byte;
  input wire cfg_k_byte;
  input wire cfg_v_byte;
  input wire m_axi_rvalid;
  output wire m_axi_rready;
  input wire [RZF_AXI_ID_W-1:0] m_axi_rid;
  input wire [RZF_AXI_DATA_W-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  output wire r_busy;
  output wire sum_valid;
  output wire [R_W-1:0] sum_data;
  output wire [IDS-1:0] sum_id_hot;
  output wire sum_hot_push;
  output wire [IDS-1:0] sum_hot_in;
  output wire sum_hot_pop;
  output wire split_err;
  input wire init_valid;
  input wire [RZF_AXI_ID_W-1:0] init_id;
  input wire init_chain_only;
  input wire [RZF_ADDR_W-1:0] init_addr;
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
  output wire [PAIR_W-1:0] unit_data;
  output wire [RZF_BROW_W-1:0] unit_qrow;
  output wire unit_nonfinite;
  output wire burst_done;
  output wire [RZF_AXI_ID_W-1:0] burst_done_id;
  output wire [FILL_W-1:0] burst_done_fill;
  output reg rd_err;
  output reg [RZF_ADDR_W-1:0] rd_err_addr;
  output wire dsc_rsp;
  output wire [RZF_AXI_DATA_W-1:0] dsc_rsp_data;
  output wire dsc_rsp_last;
  output wire dsc_rsp_err;
  output wire par_err;

  // Read data. The skid's ready is high out of reset, so the port is held
  // off until the first cycle after reset.
  reg r_live;
  wire r_skid_ready;
  wire r_ready;
  wire r_valid;
  wire [RH_W-1:0] r_word;
  wire [R_W-1:0] r_data = r_word[R_W-1:0];
  wire [IDS-1:0] r_id_hot = r_word[RH_W-1-:IDS];
  reg [IDS-1:0] port_id_hot;
  integer id;

  always @(*) begin
    for (id = 0; id < IDS; id = id + 1) begin
      port_id_hot[id] = m_axi_rid == id[RZF_AXI_ID_W-1:0];
    end
  end

  wire [RH_W-1:0] port_word = {port_id_hot, m_axi_rid, m_axi_rresp, m_axi_rlast, m_axi_rdata};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_live <= 1'b0;
    end else begin
      r_live <= 1'b1;
    end
  end

  assign m_axi_rready = r_live & r_skid_ready;

  // Read errors at the port
  // The stop must not wait for the beat to reach the unpacker, which can be
  // held for hundreds of cycles by the scratchpad's write port (its sweep
  // after a reset, for one). We keep each burst's address and kind here and
  // report the first error beat of a burst in the cycle after the port
  // presents it. An AXI slave holds a presented beat until it is taken, so
  // the beat need not wait for room in the R skid either.
  reg [RZF_ADDR_W-1:0] err_addr[0:IDS-1];
  reg [IDS-1:0] err_desc;
  reg [IDS-1:0] err_seen;
  reg [RZF_ADDR_W-1:0] port_addr;
  integer entry;

  always @(*) begin
    port_addr = {RZF_ADDR_W{1'b0}};
    for (entry = 0; entry < IDS; entry = entry + 1) begin
      port_addr = port_addr | ({RZF_ADDR_W{port_id_hot[entry]}} & err_addr[entry]);
    end
  end

  wire port_error = m_axi_rvalid & r_live & m_axi_rresp[1];
  wire port_first = port_error & ~|(port_id_hot & (err_desc | err_seen));

  always @(posedge clk) begin
    if (init_valid) begin
      err_addr[init_id] <= init_addr;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_desc <= {IDS{1'b0}};
      err_seen <= {IDS{1'b0}};
      rd_err <= 1'b0;
      rd_err_addr <= {RZF_ADDR_W{1'b0}};
    end else if (eng_clear) begin
      err_desc <= {IDS{1'b0}};
      err_seen <= {IDS{1'b0}};
      rd_err <= 1'b0;
      rd_err_addr <= {RZF_ADDR_W{1'b0}};
    end else begin
      if (port_error) begin
        err_seen <= err_seen | port_id_hot;
      end
      if (init_valid) begin
        err_seen[init_id] <= 1'b0;
        if (!init_chain_only) begin
          err_desc[init_id] <= init_desc;
        end
      end
      rd_err <= port_first;
      if (port_first) begin
        rd_err_addr <= port_addr;
      end
    end
  end

  // Each unpacker keeps a copy of the one-hot ID in registers of its own,
  // loaded from the port like the R skids. The copy is released with the
  // data skid's beat, and also whenever the data skid is empty, which
  // realigns a copy after an upset of one of its valid flops.
  wire port_push = m_axi_rvalid & m_axi_rready;
  wire hot_pop = r_ready | ~r_valid;

  assign sum_hot_push = port_push;
  assign sum_hot_in   = port_id_hot;
  assign sum_hot_pop  = hot_pop;

  rzf_skid #(
      .WIDTH(RH_W)
  ) u_r_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_axi_rvalid & r_live),
      .in_ready (r_skid_ready),
      .in_data  (port_word),
      .out_valid(r_valid),
      .out_ready(r_ready),
      .out_data (r_word)
  );

  // Tile-sum branch register
  // The copy takes every beat that the port transfers and releases it with
  // the data branch, so both skids hold the same beats. A beat left in the
  // copy while the data skid is empty is discarded, which realigns the two
  // after an upset of a valid flop.
  generate
    if (RZF_HAS_SAFETY != 0) begin : g_split
      wire sum_skid_valid;
      wire [RH_W-1:0] sum_skid_word;
      reg split_diff;
      reg split_seen;

      /* verilator lint_off PINCONNECTEMPTY */
      rzf_skid #(
          .WIDTH(RH_W)
      ) u_sum_skid (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (port_push),
          // Same state as the data skid, whose ready drives the port
          .in_ready (),
          .in_data  (port_word),
          .out_valid(sum_skid_valid),
          .out_ready(r_ready | ~r_valid),
          .out_data (sum_skid_word)
      );
      /* verilator lint_on PINCONNECTEMPTY */

      // Split check, one report per run of differing cycles
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          split_diff <= 1'b0;
          split_seen <= 1'b0;
        end else if (eng_clear) begin
          split_diff <= 1'b0;
          split_seen <= 1'b0;
        end else begin
          split_diff <= (r_valid | sum_skid_valid) &
              ((r_valid != sum_skid_valid) | (r_word != sum_skid_word));
          split_seen <= split_diff;
        end
      end

      assign sum_valid = sum_skid_valid & r_valid;
      assign sum_data = sum_skid_word[R_W-1:0];
      assign sum_id_hot = sum_skid_word[RH_W-1-:IDS];
      assign split_err = split_diff & ~split_seen;
      assign r_busy = r_valid | sum_skid_valid;
    end else begin : g_no_split
      assign sum_valid = 1'b0;
      assign sum_data = {R_W{1'b0}};
      assign sum_id_hot = {IDS{1'b0}};
      assign split_err = 1'b0;
      assign r_busy = r_valid;
    end
  endgenerate

  wire [PAIR_W-1:0] unit_raw;
  wire unit_raw_nonfinite;

  rzf_rdma_unpack #(
      .DEST_PARITY(RZF_HAS_SAFETY)
  ) u_unpack (
      .clk            (clk),
      .rst_n          (rst_n),
      .eng_clear      (eng_clear),
      .in_valid       (r_valid),
      .in_ready       (r_ready),
      .in_id          (r_data[R_W-1-:RZF_AXI_ID_W]),
      .in_id_hot      (r_id_hot),
      .hot_push       (port_push),
      .hot_in         (port_id_hot),
      .hot_pop        (hot_pop),
      .in_data        (r_data[RZF_AXI_DATA_W-1:0]),
      .in_resp        (r_data[RZF_AXI_DATA_W+1+:2]),
      .in_last        (r_data[RZF_AXI_DATA_W]),
      .init_valid     (init_valid),
      .init_id        (init_id),
      .init_chain_only(init_chain_only),
      .init_desc      (init_desc),
      .init_fill      (init_fill),
      .init_kind      (init_kind),
      .init_pos       (init_pos),
      .init_unit      (init_unit),
      .init_upr       (init_upr),
      .init_full      (init_full),
      .init_tail      (init_tail),
      .init_dest      (init_dest),
      .init_dest_row  (init_dest_row),
      .init_row_pitch (init_row_pitch),
      .init_unit_pitch(init_unit_pitch),
      .init_rows      (init_rows),
      .init_qrow      (init_qrow),
      .fill_drop      (fill_drop),
      .unit_valid     (unit_valid),
      .unit_ready     (unit_ready),
      .unit_fill      (unit_fill),
      .unit_kind      (unit_kind),
      .unit_dest      (unit_dest),
      .unit_data      (unit_raw),
      .unit_qrow      (unit_qrow),
      .unit_nonfinite (unit_raw_nonfinite),
      .burst_done     (burst_done),
      .burst_done_id  (burst_done_id),
      .burst_done_fill(burst_done_fill),
      .dsc_rsp        (dsc_rsp),
      .dsc_rsp_data   (dsc_rsp_data),
      .dsc_rsp_last   (dsc_rsp_last),
      .dsc_rsp_err    (dsc_rsp_err),
      .par_err        (par_err)
  );

  // E4M3 units carry 32 bytes in the low half and become 32 BF16 elements
  wire unit_byte = (unit_kind == KIND_Q) ? cfg_q_byte : (unit_kind == KIND_K) ? cfg_k_byte :
      (unit_kind == KIND_V) ? cfg_v_byte : 1'b0;
  wire unit_bf16_nonfinite;

  generate
    if (RZF_HAS_FP8 != 0) begin : g_fp8
      wire [PAIR_W-1:0] unit_bf16;
      reg any_nonfinite;
      integer lane;

      rzf_fp8 #(
          .LANES(UNIT_LANES)
      ) u_fp8 (
          .e4m3(unit_raw[PAIR_W/2-1:0]),
          .bf16(unit_bf16)
      );

      assign unit_data = unit_byte ? unit_bf16 : unit_raw;

      // Only the E4M3 NaN codes (S.1111.111) convert to an all-ones BF16
      // exponent, so the flag is taken from the codes beside the conversion
      // rather than behind it
      always @(*) begin
        any_nonfinite = 1'b0;
        for (lane = 0; lane < UNIT_LANES; lane = lane + 1) begin
          any_nonfinite = any_nonfinite | (&unit_raw[8*lane+:7]);
        end
      end

      assign unit_bf16_nonfinite = any_nonfinite;
    end else begin : g_no_fp8
      assign unit_data = unit_raw;
      assign unit_bf16_nonfinite = 1'b0;
    end
  endgenerate

  assign unit_nonfinite = unit_raw_nonfinite | (unit_byte & unit_bf16_nonfinite);

endmodule
