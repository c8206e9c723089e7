// Bound checker for rzf_spad
module rzf_spad_chk #(
    parameter int SAFETY = 1
) (
    input logic clk,
    input logic rst_n,
    input logic init_busy,

    input logic       q_rd_en,
    input logic       q_rd_buf,
    input logic       q_rd_gnt,
    input logic [1023:0] q_rd_data,
    input logic [15:0] q_rd_par,
    input logic       k_rd_en,
    input logic [1:0] k_rd_slot,
    input logic       k_rd_gnt,
    input logic       v_rd_en,
    input logic [1:0] v_rd_slot,
    input logic       v_rd_gnt,
    input logic       o_rd_en,
    input logic [1:0] o_rd_bank,
    input logic       o_rd_gnt,
    input logic       o_wr_en,
    input logic [1:0] o_wr_bank,
    input logic       n_rd_en,
    input logic [1:0] n_rd_bank,
    input logic       n_rd_gnt,
    input logic       rs_rd_en,
    input logic [1:0] rs_rd_copy,
    input logic       rs_wr_en,
    input logic [1:0] rs_wr_copy,
    input logic       n_rs_en,
    input logic [1:0] n_rs_copy,
    input logic       ca_rd_en,
    input logic [1:0] ca_rd_copy,
    input logic       ca_wr_en,
    input logic [1:0] ca_wr_copy,

    input logic         dw_valid,
    input logic         dw_ready,
    input logic [  1:0] dw_region,
    input logic [  1:0] dw_buf,
    input logic [ 10:0] dw_addr,
    input logic [511:0] dw_data,

    input logic       spad_err_double,
    input logic       spad_uncorrectable,
    input logic [5:0] spad_err_single,

    input logic [1:0] q_sel_wb,
    input logic [1:0] q_sel_rd,
    input logic [1:0] q_sel_dma,
    input logic [1:0] q_sel_scrub,
    input logic [3:0] kv_sel_wb,
    input logic [3:0] kv_sel_k,
    input logic [3:0] kv_sel_v,
    input logic [3:0] kv_sel_dma,
    input logic [3:0] kv_sel_scrub,
    input logic [2:0] o_sel_wr,
    input logic [2:0] o_sel_rd,
    input logic [2:0] o_sel_n,
    input logic [2:0] o_sel_scrub
);

  // Stated worst-case waits (cycles refused, not counting cycles in which a
  // higher-priority array uses the same buffer)
  localparam int QWait = 1;
  localparam int KvWait = 2;
  localparam int OWait = 0;
  localparam int NWait = 0;
  localparam int DmaWait = 1;
  localparam logic [1:0] RegionQ = 2'd0;
  localparam logic [1:0] RegionKv = 2'd1;

  // Q parity: the data and parity registers load together, so once the first
  // read has returned they always agree
  logic [2:0] q_gnt_d;
  logic q_loaded;
  logic [15:0] q_par_want;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_gnt_d  <= '0;
      q_loaded <= 1'b0;
    end else begin
      q_gnt_d  <= {q_gnt_d[1:0], q_rd_gnt};
      q_loaded <= q_loaded | q_gnt_d[2];
    end
  end
  always_comb begin
    for (int k = 0; k < 16; k++) q_par_want[k] = (SAFETY != 0) && (^q_rd_data[64*k+:64]);
  end

  a_q_rd_par :
  assert property (@(posedge clk) disable iff (!rst_n) q_loaded |-> q_rd_par == q_par_want);

  // Request legality
  a_o_write_not_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !(init_busy && o_wr_en));

  a_dw_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      dw_valid |-> dw_region == RegionQ || dw_region == RegionKv);

  a_dw_q_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
    dw_valid && dw_region == RegionQ |-> dw_buf < 2 && !dw_addr[0] && !dw_addr[10]);

  a_dw_kv_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      dw_valid && dw_region == RegionKv |-> dw_addr[10:8] == 0);

  a_banks_exist :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(o_rd_en && o_rd_bank == 3) && !(o_wr_en && o_wr_bank == 3) && !(n_rd_en && n_rd_bank == 3));

  a_copies_exist :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(rs_rd_en && rs_rd_copy == 3) && !(rs_wr_en && rs_wr_copy == 3) &&
    !(n_rs_en && n_rs_copy == 3) &&
    !(ca_rd_en && ca_rd_copy == 3) && !(ca_wr_en && ca_wr_copy == 3));

  // DMA write handshake
  a_dw_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) dw_valid && !dw_ready |=> dw_valid);

  a_dw_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) dw_valid && !dw_ready |=> $stable(
      {dw_region, dw_buf, dw_addr, dw_data}
  ));

  a_dw_ready_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) dw_ready |-> dw_valid);

  // Grants only answer requests
  a_grants_need_requests :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!q_rd_gnt || q_rd_en) && (!k_rd_gnt || k_rd_en) && (!v_rd_gnt || v_rd_en) &&
    (!o_rd_gnt || o_rd_en) &&
    (!n_rd_gnt || n_rd_en));

  // One operation per buffer and cycle
  for (genvar unit = 0; unit < 2; unit++) begin : g_q_unit
    a_one_op :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {q_sel_wb[unit], q_sel_rd[unit], q_sel_dma[unit], q_sel_scrub[unit]}
    ));

    a_scrub_idle_only :
    assert property (@(posedge clk) disable iff (!rst_n)
      q_sel_scrub[unit] |-> !(q_rd_en && q_rd_buf == unit) &&
      !(dw_valid && dw_region == RegionQ && dw_buf == unit));
  end

  for (genvar unit = 0; unit < 4; unit++) begin : g_kv_unit
    a_one_op :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {kv_sel_wb[unit], kv_sel_k[unit], kv_sel_v[unit], kv_sel_dma[unit], kv_sel_scrub[unit]}
    ));

    a_scrub_idle_only :
    assert property (@(posedge clk) disable iff (!rst_n)
      kv_sel_scrub[unit] |-> !(k_rd_en && k_rd_slot == unit) && !(v_rd_en && v_rd_slot == unit) &&
      !(dw_valid && dw_region == RegionKv && dw_buf == unit));
  end

  for (genvar unit = 0; unit < 3; unit++) begin : g_o_unit
    a_one_op :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {o_sel_wr[unit], o_sel_rd[unit], o_sel_n[unit], o_sel_scrub[unit]}
    ));

    a_write_always_taken :
    assert property (@(posedge clk) disable iff (!rst_n || init_busy)
      o_wr_en && o_wr_bank == unit |-> o_sel_wr[unit]);

    a_scrub_idle_only :
    assert property (@(posedge clk) disable iff (!rst_n)
      o_sel_scrub[unit] |-> !(o_wr_en && o_wr_bank == unit) && !(o_rd_en && o_rd_bank == unit) &&
      !(n_rd_en && n_rd_bank == unit));
  end

  // Waits. A counter runs while a request is refused for a reason the
  // scratchpad owns, and is cleared when the request is granted or dropped.
  logic q_refused;
  logic k_refused;
  logic v_refused;
  logic o_refused;
  logic n_refused;
  logic dma_refused;
  int   q_wait;
  int   k_wait;
  int   v_wait;
  int   o_wait;
  int   n_wait;
  int   dma_wait;

  logic dma_q;
  logic dma_array_busy;
  assign dma_q = dw_region == RegionQ;
  assign dma_array_busy = dma_q ? (q_rd_en && q_rd_buf == dw_buf[0]) :
      ((k_rd_en && k_rd_slot == dw_buf) || (v_rd_en && v_rd_slot == dw_buf));

  assign q_refused = q_rd_en && !q_rd_gnt && !init_busy;
  assign k_refused = k_rd_en && !k_rd_gnt && !init_busy;
  assign v_refused = v_rd_en && !v_rd_gnt && !init_busy;
  assign o_refused = o_rd_en && !o_rd_gnt && !init_busy && !(o_wr_en && o_wr_bank == o_rd_bank);
  assign n_refused = n_rd_en && !n_rd_gnt && !init_busy && !(o_wr_en && o_wr_bank == n_rd_bank) &&
      !(o_rd_en && o_rd_bank == n_rd_bank);
  assign dma_refused = dw_valid && !dw_ready && !init_busy && !dma_array_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_wait   <= 0;
      k_wait   <= 0;
      v_wait   <= 0;
      o_wait   <= 0;
      n_wait   <= 0;
      dma_wait <= 0;
    end else begin
      q_wait   <= (!q_rd_en || q_rd_gnt) ? 0 : q_wait + int'(q_refused);
      k_wait   <= (!k_rd_en || k_rd_gnt) ? 0 : k_wait + int'(k_refused);
      v_wait   <= (!v_rd_en || v_rd_gnt) ? 0 : v_wait + int'(v_refused);
      o_wait   <= (!o_rd_en || o_rd_gnt) ? 0 : o_wait + int'(o_refused);
      n_wait   <= (!n_rd_en || n_rd_gnt) ? 0 : n_wait + int'(n_refused);
      dma_wait <= (!dw_valid || dw_ready) ? 0 : dma_wait + int'(dma_refused);
    end
  end

  a_q_wait :
  assert property (@(posedge clk) disable iff (!rst_n) q_wait + int'(q_refused) <= QWait);

  a_k_wait :
  assert property (@(posedge clk) disable iff (!rst_n) k_wait + int'(k_refused) <= KvWait);

  a_v_wait :
  assert property (@(posedge clk) disable iff (!rst_n) v_wait + int'(v_refused) <= KvWait);

  a_o_wait :
  assert property (@(posedge clk) disable iff (!rst_n) o_wait + int'(o_refused) <= OWait);

  a_n_wait :
  assert property (@(posedge clk) disable iff (!rst_n) n_wait + int'(n_refused) <= NWait);

  a_dma_wait :
  assert property (@(posedge clk) disable iff (!rst_n) dma_wait + int'(dma_refused) <= DmaWait);

  // Error report
  a_uncorrectable_with_double :
  assert property (@(posedge clk) disable iff (!rst_n) spad_uncorrectable == spad_err_double);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) spad_err_single <= 43);

endmodule

bind rzf_spad rzf_spad_chk #(
    .SAFETY(RZF_HAS_SAFETY)
) u_rzf_spad_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .init_busy         (spad_init_busy),
    .q_rd_en           (q_rd_en),
    .q_rd_buf          (q_rd_buf),
    .q_rd_gnt          (q_rd_gnt),
    .q_rd_data         (q_rd_data),
    .q_rd_par          (q_rd_par),
    .k_rd_en           (k_rd_en),
    .k_rd_slot         (k_rd_slot),
    .k_rd_gnt          (k_rd_gnt),
    .v_rd_en           (v_rd_en),
    .v_rd_slot         (v_rd_slot),
    .v_rd_gnt          (v_rd_gnt),
    .o_rd_en           (o_rd_en),
    .o_rd_bank         (o_rd_bank),
    .o_rd_gnt          (o_rd_gnt),
    .o_wr_en           (o_wr_en),
    .o_wr_bank         (o_wr_bank),
    .n_rd_en           (n_rd_en),
    .n_rd_bank         (n_rd_bank),
    .n_rd_gnt          (n_rd_gnt),
    .rs_rd_en          (rs_rd_en),
    .rs_rd_copy        (rs_rd_copy),
    .rs_wr_en          (rs_wr_en),
    .rs_wr_copy        (rs_wr_copy),
    .n_rs_en           (n_rs_en),
    .n_rs_copy         (n_rs_copy),
    .ca_rd_en          (ca_rd_en),
    .ca_rd_copy        (ca_rd_copy),
    .ca_wr_en          (ca_wr_en),
    .ca_wr_copy        (ca_wr_copy),
    .dw_valid          (dw_valid),
    .dw_ready          (dw_ready),
    .dw_region         (dw_region),
    .dw_buf            (dw_buf),
    .dw_addr           (dw_addr),
    .dw_data           (dw_data),
    .spad_err_double   (spad_err_double),
    .spad_uncorrectable(spad_uncorrectable),
    .spad_err_single   (spad_err_single),
    .q_sel_wb          (q_sel_wb),
    .q_sel_rd          (q_sel_rd),
    .q_sel_dma         (q_sel_dma),
    .q_sel_scrub       (q_sel_scrub),
    .kv_sel_wb         (kv_sel_wb),
    .kv_sel_k          (kv_sel_k),
    .kv_sel_v          (kv_sel_v),
    .kv_sel_dma        (kv_sel_dma),
    .kv_sel_scrub      (kv_sel_scrub),
    .o_sel_wr          (o_sel_wr),
    .o_sel_rd          (o_sel_rd),
    .o_sel_n           (o_sel_n),
    .o_sel_scrub       (o_sel_scrub)
);
