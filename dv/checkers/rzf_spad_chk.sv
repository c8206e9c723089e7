// Bound checker for rzf_spad
module rzf_spad_chk #(
    parameter int SAFETY = 1
) (
    input logic clk,
    input logic rst_n,
    input logic eng_clear,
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
    input logic [2:0] o_sel_scrub,

    input logic       cmt_valid,
    input logic [2:0] cmt_sub,
    input logic       cmt_last,
    input logic [1:0] cmt_wrbank,
    input logic       cmt_bank_release,
    input logic [1:0] cmt_bank,
    input logic [7:0] o_wr_addr,
    input logic [6:0] rs_wr_row,
    input logic [6:0] ca_wr_row,
    input logic [2:0] o_sel_write,
    input logic       rs_ml_write,
    input logic       rs_ca_write,
    input logic       o_wr_par,
    input logic       rs_wr_par,
    input logic       ca_wr_par,
    input logic       spad_wr_refused,
    input logic [1:0] spad_wr_refused_bank,
    input logic [2:0] spad_wr_refused_sub,
    input logic       spad_wr_refused_par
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

  // A testbench flip of a bank's word register breaks this on purpose, and
  // the score array must then find it, so the assertion is off in flip runs.
  bit flip_run;
  initial flip_run = $test$plusargs("flip_index");

  a_q_rd_par :
  assert property (@(posedge clk) disable iff (!rst_n || flip_run) q_loaded |-> q_rd_par == q_par_want);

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

  // Committed regions, rebuilt from the commit and release events: a commit
  // protects its region and frees the one its chain in the block held before,
  // a bank release frees the whole bank, eng_clear frees everything
  logic [2:0][7:0] committed;
  logic [2:0][7:0] committed_next;
  logic [7:0] chain_open;
  logic [7:0][1:0] chain_bank;

  always_comb begin
    committed_next = committed;
    if (cmt_bank_release && cmt_bank < 3) committed_next[cmt_bank] = '0;
    if (cmt_valid && cmt_wrbank < 3) begin
      if (chain_open[cmt_sub] && chain_bank[cmt_sub] != cmt_wrbank)
        committed_next[chain_bank[cmt_sub]][cmt_sub] = 1'b0;
      committed_next[cmt_wrbank][cmt_sub] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed  <= '0;
      chain_open <= '0;
      chain_bank <= '0;
    end else if (eng_clear) begin
      committed  <= '0;
      chain_open <= '0;
      chain_bank <= '0;
    end else begin
      committed <= committed_next;
      if (cmt_valid) begin
        chain_open[cmt_sub] <= !cmt_last;
        chain_bank[cmt_sub] <= cmt_wrbank;
      end
    end
  end

  // Protected in this cycle: committed, or being committed now
  function automatic logic held(logic [1:0] bank, logic [2:0] sub);
    if (SAFETY == 0 || bank >= 3) return 1'b0;
    return committed[bank][sub] || (cmt_valid && cmt_wrbank == bank && cmt_sub == sub);
  endfunction

  // Place parity as it arrives; the ML parity covers the enable as well
  logic o_par_bad;
  logic ml_par_bad;
  logic ca_par_bad;
  assign o_par_bad = SAFETY != 0 && o_wr_en && ^{o_wr_bank, o_wr_addr[7:5], o_wr_par};
  assign ml_par_bad = SAFETY != 0 && ^{rs_wr_en, rs_wr_copy, rs_wr_row, rs_wr_par};
  assign ca_par_bad = SAFETY != 0 && ca_wr_en && ^{ca_wr_copy, ca_wr_row[6:4], ca_wr_par};

  logic o_held;
  logic ml_held;
  logic ca_held;
  logic any_refused;
  logic [1:0] first_bank;
  logic [2:0] first_sub;
  assign o_held = o_wr_en && (held(o_wr_bank, o_wr_addr[7:5]) || o_par_bad);
  assign ml_held = (rs_wr_en && held(rs_wr_copy, rs_wr_row[6:4])) || ml_par_bad;
  assign ca_held = ca_wr_en && (held(ca_wr_copy, ca_wr_row[6:4]) || ca_par_bad);
  assign any_refused = o_held || ml_held || ca_held;
  assign first_bank = o_held ? o_wr_bank : ml_held ? rs_wr_copy : ca_wr_copy;
  assign first_sub = o_held ? o_wr_addr[7:5] : ml_held ? rs_wr_row[6:4] : ca_wr_row[6:4];

  // No write into a protected region is performed, every other one is
  for (genvar unit = 0; unit < 3; unit++) begin : g_o_guard
    a_no_write_into_committed :
    assert property (@(posedge clk) disable iff (!rst_n)
      o_sel_write[unit] |-> !held(2'(unit), o_wr_addr[7:5]) && !o_par_bad);

    a_free_write_performed :
    assert property (@(posedge clk) disable iff (!rst_n || init_busy)
      o_wr_en && o_wr_bank == unit && !o_held |-> o_sel_write[unit]);
  end

  a_no_ml_write_into_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
    rs_ml_write |-> rs_wr_en && !held(rs_wr_copy, rs_wr_row[6:4]) && !ml_par_bad);

  a_no_ca_write_into_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
    rs_ca_write |-> ca_wr_en && !held(ca_wr_copy, ca_wr_row[6:4]) && !ca_par_bad);

  a_free_rs_writes_performed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!rs_wr_en || ml_held || rs_ml_write) && (!ca_wr_en || ca_held || rs_ca_write));

  // Every refusal is reported in the next cycle, the O write first
  a_refusal_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
    any_refused && !eng_clear |=> spad_wr_refused && spad_wr_refused_bank == $past(first_bank) &&
      spad_wr_refused_sub == $past(first_sub));

  a_report_needs_refusal :
  assert property (@(posedge clk) disable iff (!rst_n) spad_wr_refused |-> $past(any_refused));

  a_parity_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
    !$past(eng_clear) |-> spad_wr_refused_par == $past(o_par_bad || ml_par_bad || ca_par_bad));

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
    .eng_clear         (eng_clear),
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
    .o_sel_scrub       (o_sel_scrub),
    .cmt_valid         (cmt_valid),
    .cmt_sub           (cmt_sub),
    .cmt_last          (cmt_last),
    .cmt_wrbank        (cmt_wrbank),
    .cmt_bank_release  (cmt_bank_release),
    .cmt_bank          (cmt_bank),
    .o_wr_addr         (o_wr_addr),
    .rs_wr_row         (rs_wr_row),
    .ca_wr_row         (ca_wr_row),
    .o_sel_write       (o_sel_write),
    .rs_ml_write       (rs_ml_write),
    .rs_ca_write       (rs_ca_write),
    .o_wr_par          (o_wr_par),
    .rs_wr_par         (rs_wr_par),
    .ca_wr_par         (ca_wr_par),
    .spad_wr_refused   (spad_wr_refused),
    .spad_wr_refused_bank(spad_wr_refused_bank),
    .spad_wr_refused_sub(spad_wr_refused_sub),
    .spad_wr_refused_par(spad_wr_refused_par)
);

