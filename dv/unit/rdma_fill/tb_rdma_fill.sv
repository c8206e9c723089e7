// Read DMA against an AXI slave model: fills of every layout checked word by
// word against an image built here from the memory contents and the layouts
// of the Interface chapter and the Unit interfaces section, tile sums redone
// here in the order the tile's units were written
module tb_rdma_fill #(
    parameter bit HasFp8 = 1,
    parameter bit HasSafety = 1
);
  import rdma_tb_pkg::*;

  localparam int Word = 256;
  localparam logic [1:0] RegionQ = 2'd0;
  localparam logic [1:0] RegionKv = 2'd1;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  // DUT ports
  logic eng_clear = 0;
  logic [1023:0] job_desc = '0;
  logic job_active = 0;
  logic job_start = 0;
  logic job_abort = 0;
  logic rd_idle;
  logic dsc_req_valid = 0;
  logic dsc_req_ready;
  logic [39:0] dsc_req_addr = '0;
  logic dsc_rsp;
  logic [511:0] dsc_rsp_data;
  logic dsc_rsp_last;
  logic dsc_rsp_err;
  logic fill_valid = 0;
  logic fill_ready;
  logic [1:0] fill_kind = 0;
  logic [1:0] fill_buf = 0;
  logic [15:0] fill_kv_head = 0;
  logic [31:0] fill_block = 0;
  logic [27:0] fill_tile = 0;
  logic [3:0] fill_epoch = 0;
  logic fill_done;
  logic [1:0] fill_done_kind;
  logic [1:0] fill_done_buf;
  logic [3:0] fill_done_epoch;
  logic [127:0] fill_done_nonfinite;
  logic [7:0] buf_epoch_q;
  logic [15:0] buf_epoch_kv;
  logic dw_valid;
  logic dw_ready = 0;
  logic [1:0] dw_region;
  logic [1:0] dw_buf;
  logic [10:0] dw_addr;
  logic [511:0] dw_data;
  logic [1:0] dw_tag_buf;
  logic [10:0] dw_tag_addr;
  logic rd_err;
  logic [39:0] rd_err_addr;
  logic rd_sum_refetch;
  logic [3:0] rd_sum_refetch_slot;
  logic rd_sum_fatal;
  logic rd_par_err;
  logic rd_rec_fatal;
  logic ls_mismatch;
  logic ls_selftest = 0;
  logic ls_inject_cmp = 0;
  logic ls_inject_shadow = 0;
  logic arvalid;
  logic arready;
  logic [3:0] arid;
  logic [39:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic rvalid;
  logic rready;
  logic [3:0] rid;
  logic [511:0] rdata;
  logic [1:0] rresp;
  logic rlast;

  rzf_rdma #(
      .RZF_HAS_FP8   (HasFp8),
      .RZF_HAS_SAFETY(HasSafety)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .eng_clear          (eng_clear),
      .job_desc           (job_desc),
      .job_active         (job_active),
      .job_start          (job_start),
      .job_abort          (job_abort),
      .rd_idle            (rd_idle),
      .dsc_req_valid      (dsc_req_valid),
      .dsc_req_ready      (dsc_req_ready),
      .dsc_req_addr       (dsc_req_addr),
      .dsc_rsp            (dsc_rsp),
      .dsc_rsp_data       (dsc_rsp_data),
      .dsc_rsp_last       (dsc_rsp_last),
      .dsc_rsp_err        (dsc_rsp_err),
      .fill_valid         (fill_valid),
      .fill_ready         (fill_ready),
      .fill_kind          (fill_kind),
      .fill_buf           (fill_buf),
      .fill_kv_head       (fill_kv_head),
      .fill_block         (fill_block),
      .fill_tile          (fill_tile),
      .fill_epoch         (fill_epoch),
      .fill_done          (fill_done),
      .fill_done_kind     (fill_done_kind),
      .fill_done_buf      (fill_done_buf),
      .fill_done_epoch    (fill_done_epoch),
      .fill_done_nonfinite(fill_done_nonfinite),
      .buf_epoch_q        (buf_epoch_q),
      .buf_epoch_kv       (buf_epoch_kv),
      .dw_valid           (dw_valid),
      .dw_ready           (dw_ready),
      .dw_region          (dw_region),
      .dw_buf             (dw_buf),
      .dw_addr            (dw_addr),
      .dw_data            (dw_data),
      .dw_tag_buf         (dw_tag_buf),
      .dw_tag_addr        (dw_tag_addr),
      .rd_err             (rd_err),
      .rd_err_addr        (rd_err_addr),
      .rd_sum_refetch     (rd_sum_refetch),
      .rd_sum_refetch_slot(rd_sum_refetch_slot),
      .rd_sum_fatal       (rd_sum_fatal),
      .rd_par_err         (rd_par_err),
      .rd_rec_fatal       (rd_rec_fatal),
      .ls_mismatch        (ls_mismatch),
      .ls_selftest        (ls_selftest),
      .ls_inject_cmp      (ls_inject_cmp),
      .ls_inject_shadow   (ls_inject_shadow),
      .m_axi_arvalid      (arvalid),
      .m_axi_arready      (arready),
      .m_axi_arid         (arid),
      .m_axi_araddr       (araddr),
      .m_axi_arlen        (arlen),
      .m_axi_arsize       (arsize),
      .m_axi_arburst      (arburst),
      .m_axi_arcache      (arcache),
      .m_axi_arprot       (arprot),
      .m_axi_rvalid       (rvalid),
      .m_axi_rready       (rready),
      .m_axi_rid          (rid),
      .m_axi_rdata        (rdata),
      .m_axi_rresp        (rresp),
      .m_axi_rlast        (rlast)
  );

  int ar_stall_pct = 20;
  int r_gap_pct = 20;
  int jitter = 60;
  bit interleave = 1;
  int dw_stall_pct = 20;
  int slave_errors;
  int slave_beats;
  int slave_bursts;
  bit slave_busy;
  int slave_ar_at;

  rdma_axi_slave #(
      .Latency(200)
  ) u_slave (
      .clk         (clk),
      .rst_n       (rst_n),
      .arvalid     (arvalid),
      .arready     (arready),
      .arid        (arid),
      .araddr      (araddr),
      .arlen       (arlen),
      .rvalid      (rvalid),
      .rready      (rready),
      .rid         (rid),
      .rdata       (rdata),
      .rresp       (rresp),
      .rlast       (rlast),
      .ar_stall_pct(ar_stall_pct),
      .r_gap_pct   (r_gap_pct),
      .jitter      (jitter),
      .interleave  (interleave),
      .errors      (slave_errors),
      .beats       (slave_beats),
      .bursts      (slave_bursts),
      .busy        (slave_busy),
      .ar_taken_at (slave_ar_at)
  );

  // New read addresses, counted when they first appear
  int   ar_new = 0;
  logic ar_waiting = 0;
  always @(posedge clk) begin
    if (rst_n && arvalid && !ar_waiting) ar_new++;
    ar_waiting <= arvalid && !arready;
  end

  // Events worth seeing at least once
  int cover_chained = 0;
  int cover_split = 0;
  int cover_carry = 0;
  int cover_held = 0;
  int cover_interleave = 0;
  logic [3:0] last_rid = 0;
  always @(posedge clk) begin
    if (u_dut.u_issue.ar_free && u_dut.u_issue.ar_issue && u_dut.u_issue.ar_chain_in) cover_chained++;
    if (arvalid && arready && araddr[11:0] + (arlen + 1) * 64 == 4096) cover_split++;
    if (u_dut.unit_valid && u_dut.unit_ready && $signed(u_dut.u_rdata.u_unpack.cur_pos) < 0) cover_carry++;
    if (u_dut.unit_valid && u_dut.unit_ready && !u_dut.u_rdata.r_ready) cover_held++;
    if (rvalid && rready) begin
      if (rid != last_rid && !rlast) cover_interleave++;
      last_rid <= rid;
    end
  end

  // Stop after a read error, timed from the response at the port: rd_err in
  // the next cycle, and no fill read whose valid rises more than four
  // cycles after it. Descriptor reads may go on. Values seen at a rising
  // edge are those of the cycle that it ends.
  localparam int StopCycles = 4;
  bit err_watch = 0;
  bit err_presented = 0;
  bit err_reported = 0;
  longint err_presented_at = 0;
  longint edge_count = 0;
  logic ar_held_prev = 0;
  logic [39:0] id_burst_addr[16];

  function automatic bit descriptor_addr(logic [39:0] at);
    return at >= 40'h00_4000_0000 && at < 40'h00_4008_0000;
  endfunction

  always @(posedge clk) begin
    edge_count++;
    if (rst_n && err_watch) begin
      if (!err_presented && rvalid && rresp[1] && !descriptor_addr(id_burst_addr[rid])) begin
        err_presented = 1;
        err_presented_at = edge_count;
      end
      if (rd_err && !err_reported) begin
        err_reported = 1;
        checks++;
        if (!err_presented) fail("rd_err without an error response at the port");
        else if (edge_count != err_presented_at + 1)
          fail($sformatf("rd_err %0d cycles after the error response at the port",
                         edge_count - err_presented_at));
      end
      if (err_presented && arvalid && !ar_held_prev && !descriptor_addr(araddr) &&
          edge_count > err_presented_at + StopCycles)
        fail($sformatf("read at %h issued %0d cycles after the error response at the port", araddr,
                       edge_count - err_presented_at));
    end
    ar_held_prev = arvalid && !arready;
    if (arvalid && arready) id_burst_addr[arid] = araddr;
  end

  int errors = 0;
  int checks = 0;
  longint cycle = 0;
  always @(posedge clk) cycle++;

  // Cycle watchdog, +watchdog_cycles=N overrides
  localparam longint WatchdogCycles = 240000;
  longint watchdog_cycles = WatchdogCycles;
  initial void'($value$plusargs("watchdog_cycles=%d", watchdog_cycles));
  bit run_rec_fatal = $test$plusargs("rec_fatal");
  always @(posedge clk) begin
    if (cycle > watchdog_cycles) begin
      $display("table %b planned %b lost %b, IDs busy %b, queues %0d %0d, recovery %0d",
               u_dut.tbl_valid, u_dut.u_fills.tbl_planned, u_dut.u_fills.tbl_lost, u_dut.id_busy,
               u_dut.u_issue.u_kv_stream.u_req.used, u_dut.u_issue.u_q_stream.u_req.used, u_dut.u_rec.rec_state);
      $fatal(1, "FAIL rdma_fill: watchdog, no finish after %0d cycles", watchdog_cycles);
    end
  end

  task automatic fail(string what);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // ------------------------------------------------------------------------
  // Job configuration
  int d;
  int group;
  int kv_heads;
  longint unsigned len_q;
  longint unsigned len_k;
  bit bias;
  bit q_e4m3 = 0;
  bit k_e4m3 = 0;
  bit v_e4m3 = 0;
  longint unsigned q_base;
  longint unsigned k_base;
  longint unsigned v_base;
  longint unsigned b_base;
  longint unsigned q_rs;
  longint unsigned q_hs;
  longint unsigned k_rs;
  longint unsigned k_hs;
  longint unsigned v_rs;
  longint unsigned v_hs;
  longint unsigned b_hs;

  function automatic int units_per_row();
    return (d + 31) / 32;
  endfunction

  function automatic int q_rows_per_head();
    return 128 / group;
  endfunction

  function automatic longint unsigned key_blocks();
    return (len_k + 15) / 16;
  endfunction

  function automatic logic [1023:0] make_desc();
    logic [1023:0] desc = '0;
    desc[31:0] = 32'(d) | (32'(group) << 8) | (32'(bias) << 17) | (32'(q_e4m3) << 18) |
        (32'(k_e4m3) << 19) | (32'(v_e4m3) << 20);
    desc[32+:32] = 32'(kv_heads);
    desc[64+:32] = 32'(len_q);
    desc[96+:32] = 32'(len_k);
    desc[160+:32] = 32'h3E00_0000;
    desc[192+:40] = 40'(q_base);
    desc[256+:40] = 40'(k_base);
    desc[320+:40] = 40'(v_base);
    desc[512+:40] = 40'(b_base);
    desc[640+:32] = 32'(q_rs);
    desc[672+:32] = 32'(q_hs);
    desc[704+:32] = 32'(k_rs);
    desc[736+:32] = 32'(k_hs);
    desc[768+:32] = 32'(v_rs);
    desc[800+:32] = 32'(v_hs);
    desc[928+:32] = 32'(b_hs);
    return desc;
  endfunction

  // ------------------------------------------------------------------------
  // Scratchpad image and the expected image of each buffer's current fill
  logic [Word-1:0] q_img[2][128][8];
  logic [Word-1:0] kv_img[4][512];
  logic [Word-1:0] q_exp[2][128][8];
  bit q_mask[2][128][8];
  logic [Word-1:0] kv_exp[4][512];
  bit kv_mask[4][512];
  logic [127:0] q_nf_exp[2];
  bit kv_nf_exp[4];
  logic [3:0] q_epoch[2];
  logic [3:0] kv_epoch[4];
  bit q_busy[2];
  bit kv_busy[4];
  int stale_dones = 0;
  int fills_issued = 0;
  int fills_done = 0;
  bit image_checks = 1;
  // Writes are not compared as they are made, only at fill_done
  bit write_lenient = 0;
  int words_written = 0;

  assign buf_epoch_q  = {q_epoch[1], q_epoch[0]};
  assign buf_epoch_kv = {kv_epoch[3], kv_epoch[2], kv_epoch[1], kv_epoch[0]};

  function automatic bit nonfinite(logic [15:0] value);
    return value[14:7] == 8'hFF;
  endfunction

  // Elements of a tensor: BF16 at even addresses, or E4M3 bytes through the
  // model's conversion table
  logic [15:0] e4m3_table[256];
  string e4m3_file;
  initial begin
    if (!$value$plusargs("e4m3_table=%s", e4m3_file))
      $fatal(1, "FAIL rdma_fill: no +e4m3_table file");
    $readmemh(e4m3_file, e4m3_table);
    if (e4m3_table[8'h7F] !== 16'h7FC0 || e4m3_table[8'h38] !== 16'h3F80)
      $fatal(1, "FAIL rdma_fill: E4M3 table %s not read", e4m3_file);
  end

  function automatic logic [15:0] tensor_elem(longint unsigned at, bit e4m3);
    logic [15:0] pair;
    if (!e4m3) return mem_elem(at & AddrMask);
    pair = mem_elem((at & AddrMask) & ~64'd1);
    return e4m3_table[at[0]?pair[15:8] : pair[7:0]];
  endfunction

  // FP32 (+) of the Numerics chapter, computed in double precision: the
  // double sum of two FP32 values rounds to FP32 correctly
  function automatic real f32_real(logic [31:0] x);
    logic [10:0] e = 11'(x[30:23]) - 11'd127 + 11'd1023;
    return $bitstoreal({x[31], e, x[22:0], 29'b0});
  endfunction

  function automatic logic [31:0] f32_of_real(real value);
    logic [63:0] bits = $realtobits(value);
    logic [52:0] sig = {1'b1, bits[51:0]};
    logic [24:0] kept = {1'b0, sig[52:29]};
    int e = int'(bits[62:52]) - 1023 + 127;
    if (sig[28] && (|sig[27:0] || kept[0])) kept++;
    if (kept[24]) begin
      kept = kept >> 1;
      e++;
    end
    if (e >= 255) return {bits[63], 8'hFF, 23'b0};
    if (e <= 0) return {bits[63], 31'b0};
    return {bits[63], 8'(e), kept[22:0]};
  endfunction

  function automatic logic [31:0] f32_add(logic [31:0] a, logic [31:0] b);
    bit  a_zero = a[30:23] == 0;
    bit  b_zero = b[30:23] == 0;
    bit  a_nan = a[30:23] == 8'hFF && a[22:0] != 0;
    bit  b_nan = b[30:23] == 8'hFF && b[22:0] != 0;
    bit  a_inf = a[30:0] == 31'h7F80_0000;
    bit  b_inf = b[30:0] == 31'h7F80_0000;
    real sum;
    if (a_nan || b_nan || (a_inf && b_inf && a[31] != b[31])) return 32'h7FC0_0000;
    if (a_inf) return a;
    if (b_inf) return b;
    if (a_zero && b_zero) return {a[31] & b[31], 31'b0};
    if (a_zero) return b;
    if (b_zero) return a;
    sum = f32_real(a) + f32_real(b);
    if (sum == 0.0) return 32'h0;
    return f32_of_real(sum);
  endfunction

  // An add whose exact sum is not zero but whose result is
  function automatic bit f32_flushes(logic [31:0] a, logic [31:0] b);
    logic [31:0] sum = f32_add(a, b);
    if (a[30:23] == 0 || b[30:23] == 0 || a[30:23] == 8'hFF || b[30:23] == 8'hFF) return 0;
    return sum[30:0] == 0 && f32_real(a) + f32_real(b) != 0.0;
  endfunction

  function automatic logic [31:0] sum16(logic [31:0] x[16], inout bit flushed);
    logic [31:0] level[16] = x;
    for (int width = 8; width >= 1; width /= 2) begin
      for (int k = 0; k < width; k++) begin
        flushed |= f32_flushes(level[2*k], level[2*k+1]);
        level[k] = f32_add(level[2*k], level[2*k+1]);
      end
    end
    return level[0];
  endfunction

  // Pairs of a slot in the order of their writes since the last flag word;
  // rows the finisher zeroes come in too and add nothing
  int kv_order[4][$];
  bit kv_sum_lenient[4];
  int refetches = 0;

  function automatic void expect_sums(int s);
    logic [31:0] ksum[128];
    logic [31:0] kabs[128];
    logic [31:0] vsum[16];
    logic [31:0] vabs[16];
    bit seen[128];
    int order[$];
    bit kflush = 0;
    bit vflush = 0;
    for (int k = 0; k < 128; k++) begin
      ksum[k] = 0;
      kabs[k] = 0;
    end
    for (int j = 0; j < 16; j++) begin
      vsum[j] = 0;
      vabs[j] = 0;
    end
    // A fill abandoned or refetched writes its pairs again; the sums are
    // those of the last pass, which writes every pair once, so each pair
    // counts at its last write
    for (int k = 0; k < 128; k++) seen[k] = 0;
    for (int n = kv_order[s].size() - 1; n >= 0; n--) begin
      if (!seen[kv_order[s][n]]) begin
        seen[kv_order[s][n]] = 1;
        order.push_front(kv_order[s][n]);
      end
    end
    foreach (order[n]) begin
      int pair = order[n];
      int u = pair % 4;
      if (pair < 64) begin
        for (int i = 0; i < 32; i++) begin
          logic [31:0] x = {kv_exp[s][2*pair+i/16][16*(i%16)+:16], 16'h0};
          kflush |= f32_flushes(ksum[32*u+i], x) | f32_flushes(kabs[32*u+i], {1'b0, x[30:0]});
          ksum[32*u+i] = f32_add(ksum[32*u+i], x);
          kabs[32*u+i] = f32_add(kabs[32*u+i], {1'b0, x[30:0]});
        end
      end else begin
        int j = (pair - 64) / 4;
        for (int half = 0; half < 2; half++) begin
          logic [31:0] x[16];
          logic [31:0] m[16];
          logic [31:0] chunk_sum;
          logic [31:0] chunk_abs;
          for (int i = 0; i < 16; i++) begin
            x[i] = {kv_exp[s][2*pair+half][16*i+:16], 16'h0};
            m[i] = {1'b0, x[i][30:0]};
          end
          chunk_sum = sum16(x, vflush);
          chunk_abs = sum16(m, vflush);
          vflush |= f32_flushes(vsum[j], chunk_sum) | f32_flushes(vabs[j], chunk_abs);
          vsum[j] = f32_add(vsum[j], chunk_sum);
          vabs[j] = f32_add(vabs[j], chunk_abs);
        end
      end
    end
    for (int w = 0; w < 16; w++) begin
      for (int i = 0; i < 8; i++) begin
        kv_exp[s][384+w][32*i+:32] = HasSafety ? ksum[8*w+i] : 32'h0;
        kv_exp[s][400+w][32*i+:32] = HasSafety ? kabs[8*w+i] : 32'h0;
      end
    end
    for (int w = 0; w < 2; w++) begin
      for (int i = 0; i < 8; i++) begin
        kv_exp[s][416+w][32*i+:32] = HasSafety ? vsum[8*w+i] : 32'h0;
        kv_exp[s][418+w][32*i+:32] = HasSafety ? vabs[8*w+i] : 32'h0;
      end
    end
    kv_exp[s][420][1] = HasSafety && kflush;
    kv_exp[s][420][2] = HasSafety && vflush;
  endfunction

  // Q block: row r belongs to head h_kv G + r div (128/G), query
  // b 128/G + r mod (128/G); chunk c holds elements 16c to 16c+15
  function automatic void expect_q(int b, int kv_head, longint unsigned block);
    int cap = q_rows_per_head();
    int chunks = 2 * units_per_row();
    q_nf_exp[b] = '0;
    for (int r = 0; r < 128; r++) begin
      int head = kv_head * group + r / cap;
      longint unsigned query = block * cap + r % cap;
      for (int c = 0; c < 8; c++) begin
        logic [Word-1:0] word = '0;
        q_mask[b][r][c] = c < chunks;
        for (int k = 0; k < 16 && query < len_q; k++) begin
          int e = 16 * c + k;
          if (e < d) begin
            logic [15:0] value = tensor_elem(
                q_base + head * q_hs + query * q_rs + (q_e4m3 ? 1 : 2) * e, q_e4m3
            );
            word[16*k+:16] = value;
            if (nonfinite(value)) q_nf_exp[b][r] = 1;
          end
        end
        q_exp[b][r][c] = word;
      end
    end
  endfunction

  // K/V tile: keys 16t to 16t+15, bias blocks of the active sub-blocks,
  // the flag word, and checksum words that are filled in when they are
  // written (zero without the safety layer)
  function automatic void expect_kv(int s, int kv_head, longint unsigned block,
                                    longint unsigned tile);
    int chunks = 2 * units_per_row();
    int cap = q_rows_per_head();
    int per_head = 8 / group;
    kv_nf_exp[s] = 0;
    kv_order[s].delete();
    for (int w = 0; w < 512; w++) begin
      kv_mask[s][w] = 0;
      kv_exp[s][w]  = '0;
    end
    for (int j = 0; j < 16; j++) begin
      longint unsigned key = 16 * tile + j;
      for (int c = 0; c < chunks; c++) begin
        logic [Word-1:0] k_word = '0;
        logic [Word-1:0] v_word = '0;
        for (int k = 0; k < 16 && key < len_k; k++) begin
          int e = 16 * c + k;
          if (e < d) begin
            logic [15:0] k_value = tensor_elem(
                k_base + kv_head * k_hs + key * k_rs + (k_e4m3 ? 1 : 2) * e, k_e4m3
            );
            logic [15:0] v_value = tensor_elem(
                v_base + kv_head * v_hs + key * v_rs + (v_e4m3 ? 1 : 2) * e, v_e4m3
            );
            k_word[16*k+:16] = k_value;
            v_word[16*k+:16] = v_value;
            if (nonfinite(k_value) || nonfinite(v_value)) kv_nf_exp[s] = 1;
          end
        end
        kv_exp[s][8*j+c] = k_word;
        kv_exp[s][128+8*j+c] = v_word;
        kv_mask[s][8*j+c] = 1;
        kv_mask[s][128+8*j+c] = 1;
      end
    end
    if (bias) begin
      for (int sub = 0; sub < 8; sub++) begin
        int head = kv_head * group + sub / per_head;
        longint unsigned first = block * cap + (sub % per_head) * 16;
        longint unsigned row_group = block * per_head + sub % per_head;
        longint unsigned at = b_base + head * b_hs + (row_group * key_blocks() + tile) * 512;
        if (first >= len_q) continue;
        for (int r = 0; r < 16; r++) begin
          logic [Word-1:0] word;
          for (int k = 0; k < 16; k++) word[16*k+:16] = mem_elem((at + 32 * r + 2 * k) & AddrMask);
          kv_exp[s][256+16*sub+r]  = word;
          kv_mask[s][256+16*sub+r] = 1;
        end
      end
    end
    for (int w = 384; w < 422; w++) kv_mask[s][w] = 1;
    kv_exp[s][420] = {255'b0, kv_nf_exp[s]};
  endfunction

  // ------------------------------------------------------------------------
  // Scratchpad write port: random stalls, every write checked against the
  // current fill of its buffer
  always @(negedge clk) dw_ready <= $urandom_range(99) >= dw_stall_pct;

  always @(posedge clk) begin
    if (rst_n && dw_valid && dw_ready) begin
      words_written += 2;
      checks++;
      if (dw_tag_buf != dw_buf || dw_tag_addr != dw_addr) begin
        fail($sformatf("write tag %0d/%0h differs from its place %0d/%0h", dw_tag_buf, dw_tag_addr,
                       dw_buf, dw_addr));
      end
      for (int i = 0; i < 2; i++) begin
        automatic logic [Word-1:0] word = dw_data[Word*i+:Word];
        if (dw_region == RegionQ) begin
          automatic int b = dw_buf[0];
          automatic int r = dw_addr[9:3];
          automatic int c = dw_addr[2:0] + i;
          q_img[b][r][c] = word;
          checks++;
          if (write_lenient) begin
            // A unit from the wrong tracker, before its fill is abandoned
          end else if (!q_mask[b][r][c]) begin
            fail($sformatf(
                 "write to Q buffer %0d row %0d chunk %0d, which its fill does not write", b, r, c
                 ));
          end else if (word !== q_exp[b][r][c]) begin
            fail($sformatf(
                 "Q buffer %0d row %0d chunk %0d: wrote %h, expected %h",
                 b,
                 r,
                 c,
                 word,
                 q_exp[b][r][c]
                 ));
          end
        end else begin
          automatic int s = dw_buf;
          automatic int w = 2 * dw_addr[7:0] + i;
          if (i == 0 && dw_addr[7:0] < 128) kv_order[s].push_back(int'(dw_addr[7:0]));
          if (i == 0 && w == 384) expect_sums(s);
          if (i == 0 && w == 420) kv_order[s].delete();
          kv_img[s][w] = word;
          checks++;
          if (kv_sum_lenient[s] && w >= 384 && w < 420 || write_lenient) begin
            // A pass with a disturbed copy writes its sums, then refetches
          end else if (!kv_mask[s][w]) begin
            fail($sformatf("write to slot %0d word %0d, which its fill does not write", s, w));
          end else if (word !== kv_exp[s][w]) begin
            fail($sformatf("slot %0d word %0d: wrote %h, expected %h", s, w, word, kv_exp[s][w]));
          end
        end
      end
    end
  end

  // Completions: a current one is checked against the whole image
  int sum_fatals = 0;
  int fatal_refetch = 0;
  // The slot named with a refetch is one with a K/V fill outstanding
  int refetch_slot = -1;
  always @(posedge clk) begin
    if (rst_n && rd_sum_refetch) refetches++;
    if (rst_n && (rd_sum_refetch || rd_sum_refetch_slot != 0)) begin
      checks++;
      if (!rd_sum_refetch || !$onehot(rd_sum_refetch_slot) || !kv_busy[$clog2(rd_sum_refetch_slot)])
        fail($sformatf("tile-sum refetch %0d with slots %b", rd_sum_refetch, rd_sum_refetch_slot));
      else refetch_slot = $clog2(rd_sum_refetch_slot);
    end
    if (rst_n && rd_sum_fatal) begin
      sum_fatals++;
      fatal_refetch = refetches;
    end
  end

  // Planner-pair reports and tile-sum escalations, each counted against
  // the faults placed
  int ls_reports = 0;
  int ls_expected = 0;
  int par_reports = 0;
  int par_expected = 0;
  always @(posedge clk) begin
    if (rst_n && ls_mismatch && !walk_in) ls_reports++;
    if (rst_n && rd_par_err) par_reports++;
  end

  // Walk window of the planner comparators, cycles 1 to 139 after an
  // accepted ls_selftest pulse. The fault manager reads ls_mismatch there as
  // the comparators' level: a report within eight cycles of the pulse and
  // none in cycles 133 to 139 pass them. Outside the window a report counts.
  localparam int WALK_LAST = 139;
  localparam int WATCH_LAST = 8;
  localparam int REPORT_FIRST = 133;
  int walk_step = 0;
  bit walk_in;
  bit walk_seen;
  bit walk_reported;

  assign walk_in = walk_step != 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_step <= 0;
    end else begin
      if (walk_in) begin
        if (ls_mismatch && walk_step <= WATCH_LAST) walk_seen <= 1;
        if (ls_mismatch && walk_step >= REPORT_FIRST) walk_reported <= 1;
        checks++;
        if (ls_mismatch != (u_dut.cmp_mismatch && !u_dut.rec_stop))
          fail($sformatf("walk cycle %0d: ls_mismatch %0d, comparators %0d", walk_step, ls_mismatch,
                         u_dut.cmp_mismatch));
      end
      if (ls_selftest && !walk_in && HasSafety != 0) begin
        walk_step <= 1;
        walk_seen <= 0;
        walk_reported <= 0;
      end else if (walk_step == WALK_LAST) begin
        walk_step <= 0;
      end else if (walk_in) begin
        walk_step <= walk_step + 1;
      end
    end
  end

  // What the fault manager would conclude from the last walk window
  task automatic check_walk(string what, bit fails);
    while (walk_in) @(negedge clk);
    checks++;
    if (!walk_seen) fail($sformatf("%s: no report within %0d cycles of the pulse", what, WATCH_LAST));
    checks++;
    if (fails && !walk_reported)
      fail($sformatf("%s: no report in cycles %0d to %0d of the walk", what, REPORT_FIRST, WALK_LAST));
    else if (!fails && walk_reported)
      fail($sformatf("%s: a report in cycles %0d to %0d of the walk", what, REPORT_FIRST, WALK_LAST));
  endtask

  always @(posedge clk) begin
    if (rst_n && fill_done) begin
      fills_done++;
      if (fill_done_kind == 2'd0) begin
        automatic int b = fill_done_buf[0];
        if (fill_done_epoch != q_epoch[b]) begin
          stale_dones++;
        end else begin
          if (image_checks) begin
            for (int r = 0; r < 128; r++) begin
              for (int c = 0; c < 8; c++) begin
                if (!q_mask[b][r][c]) continue;
                checks++;
                if (q_img[b][r][c] !== q_exp[b][r][c]) begin
                  fail($sformatf(
                       "Q buffer %0d row %0d chunk %0d after fill_done: %h, expected %h",
                       b,
                       r,
                       c,
                       q_img[b][r][c],
                       q_exp[b][r][c]
                       ));
                end
              end
            end
            checks++;
            if (fill_done_nonfinite !== q_nf_exp[b]) begin
              fail($sformatf("Q non-finite rows %h, expected %h", fill_done_nonfinite, q_nf_exp[b]
                   ));
            end
          end
          q_busy[b] = 0;
        end
      end else begin
        automatic int s = fill_done_buf;
        if (fill_done_epoch != kv_epoch[s]) begin
          stale_dones++;
        end else begin
          if (image_checks) begin
            for (int w = 0; w < 512; w++) begin
              if (!kv_mask[s][w]) continue;
              checks++;
              if (kv_img[s][w] !== kv_exp[s][w]) begin
                fail($sformatf(
                     "slot %0d word %0d after fill_done: %h, expected %h",
                     s,
                     w,
                     kv_img[s][w],
                     kv_exp[s][w]
                     ));
              end
            end
            checks++;
            if (fill_done_nonfinite !== {127'b0, kv_nf_exp[s]}) begin
              fail($sformatf(
                   "tile non-finite flag %0d, expected %0d", fill_done_nonfinite[0], kv_nf_exp[s]));
            end
          end
          kv_busy[s] = 0;
        end
      end
    end
  end

  // ------------------------------------------------------------------------
  // Fill requests: one driver process per stream takes commands from its
  // queue, waits until the buffer is free (unless told not to), builds the
  // expected image and sends the fill
  typedef struct {
    int b;
    int kv_head;
    longint unsigned block;
    longint unsigned tile;
    bit no_wait;
  } fill_cmd_t;

  fill_cmd_t q_cmds[$];
  fill_cmd_t kv_cmds[$];
  bit stop_issuing = 0;
  bit fill_port_busy = 0;

  task automatic send_fill(logic [1:0] kind, fill_cmd_t cmd);
    while (fill_port_busy) @(negedge clk);
    fill_port_busy = 1;
    fill_kind = kind;
    fill_buf = 2'(cmd.b);
    fill_kv_head = 16'(cmd.kv_head);
    fill_block = 32'(cmd.block);
    fill_tile = 28'(cmd.tile);
    fill_epoch = kind == 0 ? q_epoch[cmd.b] : kv_epoch[cmd.b];
    fill_valid = 1;
    @(posedge clk);
    while (!fill_ready) @(posedge clk);
    @(negedge clk);
    fill_valid = 0;
    fill_port_busy = 0;
    fills_issued++;
  endtask

  initial begin : q_driver
    fill_cmd_t cmd;
    forever begin
      @(negedge clk);
      if (q_cmds.size() != 0) begin
        cmd = q_cmds.pop_front();
        while (q_busy[cmd.b] && !cmd.no_wait && !stop_issuing) @(negedge clk);
        if (!stop_issuing) begin
          expect_q(cmd.b, cmd.kv_head, cmd.block);
          q_busy[cmd.b] = 1;
          send_fill(2'd0, cmd);
        end
      end
    end
  end

  initial begin : kv_driver
    fill_cmd_t cmd;
    forever begin
      @(negedge clk);
      if (kv_cmds.size() != 0) begin
        cmd = kv_cmds.pop_front();
        while (kv_busy[cmd.b] && !cmd.no_wait && !stop_issuing) @(negedge clk);
        if (!stop_issuing) begin
          expect_kv(cmd.b, cmd.kv_head, cmd.block, cmd.tile);
          kv_busy[cmd.b] = 1;
          send_fill(2'd1, cmd);
        end
      end
    end
  end

  function automatic void queue_q(int kv_lo, int kv_hi, longint unsigned block_lo,
                                  longint unsigned block_hi);
    int n = 0;
    for (int h = kv_lo; h < kv_hi; h++) begin
      for (longint unsigned blk = block_lo; blk < block_hi; blk++) begin
        q_cmds.push_back('{b: n % 2, kv_head: h, block: blk, tile: 0, no_wait: 0});
        n++;
      end
    end
  endfunction

  function automatic void queue_kv(int kv_lo, int kv_hi, longint unsigned block,
                                   longint unsigned tile_lo, longint unsigned tile_hi);
    int n = 0;
    for (int h = kv_lo; h < kv_hi; h++) begin
      for (longint unsigned t = tile_lo; t < tile_hi; t++) begin
        kv_cmds.push_back('{b: n % 4, kv_head: h, block: block, tile: t, no_wait: 0});
        n++;
      end
    end
  endfunction

  task automatic wait_quiet();
    int guard = 0;
    while ((q_cmds.size() != 0 || kv_cmds.size() != 0 || fill_port_busy || q_busy[0] || q_busy[1] ||
            kv_busy[0] || kv_busy[1] || kv_busy[2] || kv_busy[3] || fills_done != fills_issued || !rd_idle) &&
           guard < 400000) begin
      @(negedge clk);
      guard++;
    end
    checks++;
    if (guard >= 400000) begin
      fail($sformatf("read DMA not idle: %0d of %0d fills done", fills_done, fills_issued));
    end
  endtask

  // ------------------------------------------------------------------------
  // Descriptor fetches: two beats from the address, last on the second
  longint unsigned dsc_expect[$];
  int dsc_beat = 0;
  int dsc_done = 0;
  bit dsc_expect_err = 0;

  always @(posedge clk) begin
    if (rst_n && dsc_rsp) begin
      automatic longint unsigned at;
      checks++;
      if (dsc_expect.size() == 0) begin
        fail("descriptor beat nobody asked for");
      end else begin
        at = dsc_expect[0] + 64 * dsc_beat;
        if (dsc_rsp_err !== (mem_resp(at) != 2'b00))
          fail($sformatf("descriptor error flag %0d at %h", dsc_rsp_err, at));
        else if (!dsc_rsp_err && dsc_rsp_data !== mem_beat(at))
          fail($sformatf("descriptor beat at %h differs", at));
        if (dsc_rsp_last !== (dsc_beat == 1)) fail("descriptor last flag");
        dsc_beat++;
        if (dsc_beat == 2) begin
          void'(dsc_expect.pop_front());
          dsc_beat = 0;
          dsc_done++;
        end
      end
    end
  end

  task automatic fetch_descriptor(longint unsigned at);
    dsc_req_addr  = 40'(at);
    dsc_req_valid = 1;
    dsc_expect.push_back(at);
    @(posedge clk);
    while (!dsc_req_ready) @(posedge clk);
    @(negedge clk);
    dsc_req_valid = 0;
  endtask

  int dsc_to_send = 0;
  bit dsc_driving = 0;

  initial begin : descriptor_driver
    int pause;
    forever begin
      @(negedge clk);
      if (dsc_to_send > 0 && !stop_issuing) begin
        dsc_driving = 1;
        pause = $urandom_range(300);
        while (pause > 0 && !stop_issuing) begin
          @(negedge clk);
          pause--;
        end
        if (!stop_issuing) begin
          fetch_descriptor(64'h00_4000_0000 + 128 * $urandom_range(4095));
          dsc_to_send--;
        end
        dsc_driving = 0;
      end
    end
  end

  // ------------------------------------------------------------------------
  // Job frame
  task automatic start_job();
    err_watch = 1;
    err_presented = 0;
    err_reported = 0;
    job_desc   = make_desc();
    job_active = 1;
    job_start  = 1;
    @(negedge clk);
    job_start = 0;
    repeat (3) @(negedge clk);
  endtask

  task automatic end_job();
    wait_quiet();
    job_active = 0;
    job_abort  = 0;
    repeat (4) @(negedge clk);
  endtask

  // Rows just past the valid ones of head 0, which no beat may touch
  task automatic forbid_tails();
    longint unsigned q_row = q_base + len_q * q_rs;
    longint unsigned k_row = k_base + len_k * k_rs;
    longint unsigned v_row = v_base + len_k * v_rs;
    forbid_lo[0] = (q_row + 63) & ~64'd63;
    forbid_hi[0] = q_row + (q_e4m3 ? 1 : 2) * d;
    forbid_lo[1] = (k_row + 63) & ~64'd63;
    forbid_hi[1] = k_row + (k_e4m3 ? 1 : 2) * d;
    forbid_lo[2] = (v_row + 63) & ~64'd63;
    forbid_hi[2] = v_row + (v_e4m3 ? 1 : 2) * d;
  endtask

  // One job: every Q block and K/V tile of the heads, with descriptor
  // fetches in between
  task automatic run_job(string name, int descriptors);
    longint unsigned blocks = (len_q + q_rows_per_head() - 1) / q_rows_per_head();
    int errors_at_start = errors;
    int done_before = fills_done;
    start_job();
    queue_q(0, kv_heads, 0, blocks);
    queue_kv(0, kv_heads, 0, 0, key_blocks());
    dsc_to_send = descriptors;
    while (dsc_to_send != 0) @(negedge clk);
    end_job();
    $display("job %s: %0d fills, %0d errors", name, fills_done - done_before,
             errors - errors_at_start);
  endtask

  // ------------------------------------------------------------------------
  initial begin
    clear_faults();
    // Reset falls after time 0 so that every flop sees it
    #1 rst_n = 1'b0;
    for (int b = 0; b < 2; b++) begin
      q_epoch[b] = 4'(b);
      q_busy[b]  = 0;
    end
    for (int s = 0; s < 4; s++) begin
      kv_epoch[s] = 4'(3 * s);
      kv_busy[s] = 0;
      kv_sum_lenient[s] = 0;
    end
    for (int b = 0; b < 2; b++)
    for (int r = 0; r < 128; r++) for (int c = 0; c < 8; c++) q_mask[b][r][c] = 0;
    for (int s = 0; s < 4; s++) for (int w = 0; w < 512; w++) kv_mask[s][w] = 0;

    repeat (4) @(negedge clk);
    rst_n = 1;
    repeat (4) @(negedge clk);

    // Head-major, aligned, ragged tails, G = 1, poisoned values
    d = 128;
    group = 1;
    kv_heads = 2;
    len_q = 300;
    len_k = 70;
    bias = 0;
    q_rs = 256;
    q_hs = 256 * 320;
    k_rs = 256;
    k_hs = 256 * 80;
    v_rs = 256;
    v_hs = 256 * 80;
    q_base = 64'h12_3400_0000;
    k_base = 64'h22_0000_0000;
    v_base = 64'h23_0000_0000;
    b_base = 0;
    b_hs = 0;
    forbid_tails();
    poison_addr[0]  = q_base + 1 * q_hs + 37 * q_rs + 2 * 100;
    poison_value[0] = 16'h7F80;
    poison_addr[1]  = k_base + 20 * k_rs + 2 * 3;
    poison_value[1] = 16'hFFC1;
    poison_addr[2]  = v_base + 1 * v_hs + 75 * v_rs;
    poison_value[2] = 16'h7F80;
    run_job("head-major d=128 G=1", 6);

    // Strided heads, bias, G = 2, 16-byte aligned bases
    clear_faults();
    d = 64;
    group = 2;
    kv_heads = 2;
    len_q = 100;
    len_k = 50;
    bias = 1;
    q_rs = 4 * 128;
    q_hs = 128;
    k_rs = 2 * 128;
    k_hs = 128;
    v_rs = 2 * 128 + 64;
    v_hs = 128;
    q_base = 64'h31_0000_0F10;
    k_base = 64'h32_0000_0FD0;
    v_base = 64'h33_0000_0FF0;
    b_base = 64'h34_0000_0FC0;
    b_hs = 512 * 8 * 4;
    run_job("strided d=64 G=2 bias", 4);

    // Rows of 96 bytes across page boundaries, G = 8
    clear_faults();
    d = 48;
    group = 8;
    kv_heads = 1;
    len_q = 21;
    len_k = 33;
    bias = 1;
    q_rs = 96;
    q_hs = 96 * 40;
    k_rs = 96;
    k_hs = 96 * 40;
    v_rs = 96;
    v_hs = 96 * 40;
    q_base = 64'h41_0000_0FF0;
    k_base = 64'h42_0000_0FE0;
    v_base = 64'h43_0000_0F90;
    b_base = 64'h44_0000_0000;
    b_hs = 512 * 3;
    forbid_tails();
    run_job("d=48 G=8 page crossings", 3);

    // d = 96, G = 4, strided K, bias
    clear_faults();
    d = 96;
    group = 4;
    kv_heads = 1;
    len_q = 64;
    len_k = 200;
    bias = 1;
    q_rs = 192;
    q_hs = 192 * 70;
    k_rs = 256;
    k_hs = 256 * 210;
    v_rs = 192;
    v_hs = 192 * 210;
    q_base = 64'h51_0000_0030;
    k_base = 64'h52_0000_0010;
    v_base = 64'h53_0000_0FA0;
    b_base = 64'h54_0000_0040;
    b_hs = 512 * 13 * 2;
    forbid_tails();
    run_job("d=96 G=4 strided K", 2);

    // d = 112 and d = 32
    clear_faults();
    d = 112;
    group = 2;
    kv_heads = 1;
    len_q = 70;
    len_k = 47;
    bias = 0;
    q_rs = 224;
    q_hs = 224 * 80;
    k_rs = 224;
    k_hs = 224 * 60;
    v_rs = 224;
    v_hs = 224 * 60;
    q_base = 64'h61_0000_0E50;
    k_base = 64'h62_0000_0FF0;
    v_base = 64'h63_0000_0F10;
    forbid_tails();
    run_job("d=112 G=2", 2);

    clear_faults();
    d = 32;
    group = 1;
    kv_heads = 1;
    len_q = 1000;
    len_k = 16;
    q_rs = 64;
    q_hs = 64 * 1100;
    k_rs = 64;
    k_hs = 64 * 20;
    v_rs = 64;
    v_hs = 64 * 20;
    q_base = 64'h71_0000_0000;
    k_base = 64'h72_0000_0000;
    v_base = 64'h73_0000_0000;
    forbid_tails();
    run_job("d=32 long Q", 2);

    if (HasFp8) e4m3_jobs();

    reset_in_traffic();
    epoch_change();
    read_errors(2'b10);
    read_errors(2'b11);
    if (HasSafety) sum_fault();
    checks++;
    if (refetches != (HasSafety ? 1 : 0)) fail($sformatf("%0d tile refetches", refetches));
    bandwidth(0, 1, bf16_cycles);
    if (HasFp8) begin
      longint e4m3_cycles;
      bandwidth(1, 1, e4m3_cycles);
      checks++;
      if (e4m3_cycles > bf16_cycles) fail("an E4M3 K/V stream is slower than the same in BF16");
      bandwidth(0, 0, bf16_cycles);
      bandwidth(1, 0, e4m3_cycles);
      checks++;
      if (e4m3_cycles > bf16_cycles)
        fail("an E4M3 K/V stream in burst order is slower than the same in BF16");
    end

    // Fault cases after the measurements, so that the figures do not depend
    // on the random draws that the fault cases use
    if (HasSafety) begin
      pair_faults();
      split_fault("R split, ID changed in the tile-sum register", 1);
      split_fault("R split, ID changed in the data register", 2);
      split_fault("R split, data bit flipped in the data register", 3);
      sum_fatal();
      // The stuck planner-pair case runs alone in rdma_fill_rec_fatal
      if (run_rec_fatal) begin
        rec_fatal();
        rec_fatal_other_stream();
      end
    end
    outstanding_reads();
    read_error_writes_refused(0);
    read_error_writes_refused(1);
    for (int how = 1; how <= 2; how++) begin
      for (int stream = 0; stream < 2; stream++) chain_drop_at_done(how, stream);
    end

    checks++;
    if (ls_reports != ls_expected)
      fail($sformatf("%0d planner-pair reports, expected %0d", ls_reports, ls_expected));
    checks++;
    if (par_reports != par_expected)
      fail($sformatf("%0d tracker parity reports, expected %0d", par_reports, par_expected));
    checks++;
    if (sum_fatals != (HasSafety ? 1 : 0))
      fail($sformatf("%0d tile-sum escalations, expected %0d", sum_fatals, HasSafety ? 1 : 0));
    checks++;
    if ((HasSafety && run_rec_fatal) ? rec_fatals == 0 : rec_fatals != 0)
      fail($sformatf("%0d recovery escalations", rec_fatals));
    $display(
        "covered: %0d chained bursts, %0d bursts ending at a page, %0d units from the carry, %0d beats holding two units, %0d interleaved beats",
        cover_chained, cover_split, cover_carry, cover_held, cover_interleave);
    checks++;
    if (cover_chained == 0 || cover_carry == 0 || cover_held == 0 || cover_interleave == 0)
      fail("a case was not covered");
    if (slave_errors != 0)
      fail($sformatf("%0d beats read where the engine must not read", slave_errors));
    $display("%0d fills, %0d stale completions, %0d scratchpad words written", fills_done,
             stale_dones, words_written);
    $display("finished after %0d cycles", cycle);
    if (errors == 0 && checks > 0) $display("PASS rdma_fill: %0d checks", checks);
    else $display("FAIL rdma_fill: %0d of %0d checks failed", errors, checks);
    $finish;
  end


  // ------------------------------------------------------------------------
  // Planner-pair faults. Each job takes one fault while its traffic runs:
  // a comparator flip or a shadow halt flip while a K/V or Q fill is half
  // requested, a comparator flip while a fill is still in setup, a
  // self-test, a shadow flip while the shadow walks rows or while both
  // planners are idle, and a comparator flip on a chained burst. Each must
  // give exactly one report, and every fill must still land word for word
  // with one fill_done.
  int ar_kv_seen = 0;
  int ar_q_seen = 0;
  int replans = 0;
  bit count_ar = 0;
  always @(posedge clk) begin
    if (rst_n && count_ar && arvalid && arready) begin
      if (araddr >= 40'(k_base) && araddr < 40'(k_base + 64'h1_0000_0000)) ar_kv_seen++;
      if (araddr >= 40'(q_base) && araddr < 40'(q_base + 64'h1_0000_0000)) ar_q_seen++;
    end
  end

  int shadow_arm = 0;
  int shadow_flips = 0;
  bit sum_stuck = 0;
  bit tracker_arm = 0;
  logic [10:0] tracker_value;
  int split_arm = 0;
  int split_changes = 0;
  bit shadow_stuck = 0;
  int rec_fatals = 0;
  int rec_reports = 0;
  int rec_fatal_report = 0;
  always @(posedge clk) begin
    if (rst_n && ls_mismatch) rec_reports++;
    if (rst_n && rd_rec_fatal) begin
      rec_fatals++;
      if (rec_fatal_report == 0) rec_fatal_report = rec_reports;
    end
  end

  generate
    if (HasSafety) begin : g_pair_faults
      // The shadow's halt is flipped in a cycle in which the K/V or Q shadow
      // holds a burst to issue, or in which the K/V shadow walks rows and
      // does not read halt
      initial begin
        forever begin
          @(negedge clk);
          if (shadow_arm == 1 && u_dut.u_issue.u_kv_stream.u_plan.g_pair.sh_br_valid ||
              shadow_arm == 2 && u_dut.u_issue.u_q_stream.u_plan.g_pair.sh_br_valid ||
              shadow_arm == 3 && u_dut.u_issue.u_kv_stream.u_plan.g_pair.u_shadow.plan_state == 4'd6) begin
            ls_inject_shadow = 1;
            @(negedge clk);
            ls_inject_shadow = 0;
            shadow_arm = 0;
            shadow_flips++;
          end
        end
      end

      always @(posedge clk) begin
        if (rst_n && (u_dut.kv_replan || u_dut.q_replan)) replans++;
      end

      // One tracker's unit address flipped in bit 0 for the cycle in which
      // one of its K or V units is presented
      initial begin
        forever begin
          @(negedge clk);
          if (tracker_arm && u_dut.u_rdata.u_unpack.in_valid && u_dut.u_rdata.u_unpack.in_id == 4'd1 &&
              u_dut.unit_valid && u_dut.unit_kind != 2'd0) begin
            tracker_value = u_dut.u_rdata.u_unpack.tk_dest[1] ^ 11'd1;
            force u_dut.u_rdata.u_unpack.tk_dest[1] = tracker_value;
            @(negedge clk);
            release u_dut.u_rdata.u_unpack.tk_dest[1];
            tracker_arm = 0;
          end
        end
      end

      // One K or V beat of ID 1, not the last of its burst, changed after
      // the split on one branch for one cycle: its ID becomes 0 in the
      // tile-sum register (split_arm 1) or in the data register (2), or bit
      // 479 of its data flips in the data register (3). The register word
      // is {ID one-hot, ID, resp, last, data}.
      initial begin
        logic [534:0] split_word;
        forever begin
          @(negedge clk);
          if (split_arm != 0 && u_dut.u_rdata.u_unpack.in_valid && u_dut.u_rdata.u_unpack.in_id == 4'd1 &&
              !u_dut.u_rdata.u_unpack.in_last && u_dut.unit_valid && u_dut.unit_kind != 2'd0) begin
            // The change breaks the skids' own rule that a held word stays
            $assertoff(0, u_dut.u_rdata.u_r_skid.u_skid.u_rzf_skid_chk);
            $assertoff(0, u_dut.u_rdata.g_split.u_sum_skid.u_skid.u_rzf_skid_chk);
            if (split_arm == 1) begin
              split_word = u_dut.u_rdata.g_split.sum_skid_word;
              split_word[534:515] = {16'h0001, 4'd0};
              force u_dut.u_rdata.g_split.sum_skid_word = split_word;
              @(negedge clk);
              release u_dut.u_rdata.g_split.sum_skid_word;
            end else begin
              split_word = u_dut.u_rdata.r_word;
              if (split_arm == 2) split_word[534:515] = {16'h0001, 4'd0};
              else split_word[479] = ~split_word[479];
              force u_dut.u_rdata.r_word = split_word;
              @(negedge clk);
              release u_dut.u_rdata.r_word;
            end
            @(negedge clk);
            $asserton(0, u_dut.u_rdata.u_r_skid.u_skid.u_rzf_skid_chk);
            $asserton(0, u_dut.u_rdata.g_split.u_sum_skid.u_skid.u_rzf_skid_chk);
            split_arm = 0;
            split_changes++;
          end
        end
      end

      // A stuck shadow input of the K/V planner pair
      initial begin
        forever begin
          @(negedge clk);
          if (shadow_stuck) begin
            force ls_inject_shadow = 1;
            while (shadow_stuck) @(negedge clk);
            // A released variable keeps the forced value until its next
            // assignment, so the input is also cleared
            release ls_inject_shadow;
            ls_inject_shadow = 0;
          end
        end
      end
    end
  endgenerate

  // A beat changed on one branch after the split: one parity report, no
  // pair report, the fills planned again and every fill intact
  task automatic split_fault(string name, int kind);
    int replans_before = replans;
    int par_before = par_reports;
    int reports_before = ls_reports;
    int changes_before = split_changes;
    write_lenient = 1;
    start_job();
    queue_q(0, 1, 0, 2);
    queue_kv(0, 1, 0, 0, 6);
    repeat (300) @(negedge clk);
    split_arm = kind;
    while (split_arm != 0) @(negedge clk);
    par_expected++;
    end_job();
    write_lenient = 0;
    checks++;
    if (split_changes != changes_before + 1) fail($sformatf("%s: no beat changed", name));
    checks++;
    if (par_reports != par_before + 1 || ls_reports != reports_before)
      fail($sformatf(
           "%s: %0d parity and %0d pair reports, expected 1 and 0",
           name,
           par_reports - par_before,
           ls_reports - reports_before
           ));
    checks++;
    if (replans == replans_before) fail($sformatf("%s: no fill was planned again", name));
    $display("%s: %0d report, %0d fills planned again", name, par_reports - par_before,
             replans - replans_before);
  endtask

  // A stuck planner-pair fault: every attempt of the fills mismatches, and
  // the third recovery without a fill_done in between is fatal. The input
  // stays stuck and no abort comes, so the DMA must stop and drain by itself.
  int picks_after_fatal = 0;
  bit count_picks = 0;
  always @(posedge clk) begin
    if (rst_n && count_picks && (u_dut.ar_pick_kv || u_dut.ar_pick_q)) picks_after_fatal++;
  end

  // The read DMA stays stopped after a recovery fatal until eng_clear
  task automatic engine_reset();
    eng_clear = 1;
    @(negedge clk);
    eng_clear = 0;
    repeat (8) @(negedge clk);
  endtask

  task automatic rec_fatal();
    int reports_before = ls_reports;
    int rec_before = rec_reports;
    int fatals_before = rec_fatals;
    int fatal_at = 0;
    int reports_after = 0;
    int fatals_after = 0;
    rec_fatal_report = 0;
    picks_after_fatal = 0;
    image_checks = 0;
    start_job();
    shadow_stuck = 1;
    queue_kv(0, 1, 0, 0, 2);
    while (rec_fatals == fatals_before && cycle < 400000) @(negedge clk);
    count_picks = 1;
    fatal_at = rec_fatal_report - rec_before;
    stop_issuing = 1;
    wait_quiet();
    // Fills answered while stopped
    for (int s = 0; s < 4; s++) kv_busy[s] = 0;
    stop_issuing = 0;
    image_checks = 1;
    end_job();

    // The input is freed ahead of the engine reset, which clears the flip
    // that the shadow still holds and puts it back in step
    shadow_stuck = 0;
    repeat (2) @(negedge clk);
    engine_reset();
    count_picks = 0;
    reports_after = rec_reports - rec_fatal_report;
    fatals_after = rec_fatals - fatals_before - 1;
    ls_expected += ls_reports - reports_before;
    checks++;
    if (fatal_at != 3)
      fail($sformatf("recovery fatal with the pair report numbered %0d, expected 3", fatal_at));
    checks++;
    if (reports_after != 0 || fatals_after != 0 || picks_after_fatal != 0)
      fail($sformatf("after the recovery fatal: %0d pair reports, %0d fatals, %0d bursts picked, expected none",
                     reports_after, fatals_after, picks_after_fatal));
    $display("stuck planner pair: fatal at report %0d, %0d reports in all, idle with the input still stuck",
             fatal_at, ls_reports - reports_before);
  endtask

  // A fault that hits every attempt of one Q fill at its 40th burst, as a
  // stuck bit of a burst field would, while the K/V stream completes tiles
  // between the attempts. The count belongs to the Q fill, so the third
  // recovery is fatal although fills of the other stream completed.
  int q_attempt_ars = 0;
  int kv_dones_since = 0;
  int kv_dones_between[$];
  bit track_attempts = 0;
  always @(posedge clk) begin
    if (rst_n && track_attempts) begin
      if (ls_mismatch) begin
        q_attempt_ars = 0;
        kv_dones_between.push_back(kv_dones_since);
        kv_dones_since = 0;
      end else if (arvalid && arready && araddr >= 40'(q_base) && araddr < 40'(q_base + 64'h1_0000_0000)) begin
        q_attempt_ars++;
      end
      if (fill_done && fill_done_kind == 2'd1) kv_dones_since++;
    end
  end

  task automatic rec_fatal_other_stream();
    int reports_before = ls_reports;
    int rec_before = rec_reports;
    int fatals_before = rec_fatals;
    int fatal_at = 0;
    int flips = 0;
    clear_faults();
    d = 128;
    group = 1;
    kv_heads = 1;
    len_q = 128;
    len_k = 16 * 24;
    bias = 0;
    // Q rows apart, one burst per row; K and V contiguous, one burst each
    q_rs = 512;
    q_hs = 512 * 200;
    k_rs = 256;
    k_hs = 256 * 400;
    v_rs = 256;
    v_hs = 256 * 400;
    q_base = 64'h1A_0000_0000;
    k_base = 64'h2A_0000_0000;
    v_base = 64'h3A_0000_0000;
    rec_fatal_report = 0;
    image_checks = 0;
    start_job();
    q_attempt_ars = 0;
    kv_dones_since = 0;
    kv_dones_between.delete();
    track_attempts = 1;
    queue_kv(0, 1, 0, 0, 24);
    queue_q(0, 1, 0, 1);
    while (rec_fatals == fatals_before && flips < 8 && cycle < 400000) begin
      @(negedge clk);
      if (q_attempt_ars >= 40) begin
        pulse_cmp();
        flips++;
        q_attempt_ars = 0;
      end
    end
    fatal_at = rec_fatal_report - rec_before;
    repeat (3) @(negedge clk);
    job_abort = 1;
    stop_issuing = 1;
    repeat (3) @(negedge clk);
    wait_quiet();
    track_attempts = 0;
    for (int s = 0; s < 4; s++) kv_busy[s] = 0;
    for (int s = 0; s < 2; s++) q_busy[s] = 0;
    stop_issuing = 0;
    image_checks = 1;
    end_job();
    engine_reset();
    ls_expected += ls_reports - reports_before;
    checks++;
    if (rec_fatals == fatals_before)
      fail($sformatf("other stream completing: no recovery escalation after %0d faults", flips));
    else if (fatal_at != 3)
      fail($sformatf("other stream completing: fatal with the pair report numbered %0d, expected 3", fatal_at));
    checks++;
    if (kv_dones_between.size() < 3 || kv_dones_between[1] == 0 || kv_dones_between[2] == 0)
      fail("other stream completing: no K/V fill completed between the attempts");
    $display("stuck Q fault, K/V completing: fatal at report %0d, K/V fills done before each report %p",
             fatal_at, kv_dones_between);
  endtask

  task automatic pulse_cmp();
    ls_inject_cmp = 1;
    @(negedge clk);
    ls_inject_cmp = 0;
  endtask

  task automatic pulse_shadow();
    ls_inject_shadow = 1;
    @(negedge clk);
    ls_inject_shadow = 0;
    shadow_flips++;
  endtask

  task automatic pulse_selftest();
    ls_selftest = 1;
    @(negedge clk);
    ls_selftest = 0;
  endtask

  // A failing self-test walk of the K/V comparator: its failure flag held
  // set
  generate
    if (HasSafety != 0) begin : g_walk_fail
      task automatic set(bit fail);
        if (fail) force u_dut.u_issue.u_kv_stream.u_plan.g_pair.u_cmp.st_fail = 1'b1;
        else release u_dut.u_issue.u_kv_stream.u_plan.g_pair.u_cmp.st_fail;
      endtask
    end else begin : g_walk_fail
      task automatic set(bit fail);
      endtask
    end
  endgenerate

  task automatic pair_fault(string name, int kind, int at, int reports = 1);
    int replans_before = replans;
    int reports_before = ls_reports;
    int done_before = fills_done;
    int fatals_before = rec_fatals;
    start_job();
    ar_kv_seen = 0;
    ar_q_seen  = 0;
    count_ar   = 1;
    // Kind 8 flips the shadows' halt while both planners are idle, before
    // the job's first fill
    if (kind == 8) begin
      while (u_dut.u_issue.kv_busy || u_dut.u_issue.q_busy) @(negedge clk);
      pulse_shadow();
    end
    queue_q(0, 1, 0, 2);
    queue_kv(0, 1, 0, 0, 6);
    case (kind)
      0: begin
        while (ar_kv_seen < at) @(negedge clk);
        pulse_cmp();
      end
      1: begin
        while (ar_kv_seen < at) @(negedge clk);
        shadow_arm = 1;
        while (shadow_arm != 0) @(negedge clk);
      end
      2: begin
        while (ar_q_seen < at) @(negedge clk);
        pulse_cmp();
      end
      3: begin
        while (ar_q_seen < at) @(negedge clk);
        shadow_arm = 2;
        while (shadow_arm != 0) @(negedge clk);
      end
      4: begin
        while (!u_dut.u_issue.kv_busy || u_dut.u_issue.u_kv_stream.plan_br_valid) @(negedge clk);
        pulse_cmp();
      end
      5: begin
        while (ar_kv_seen < at) @(negedge clk);
        pulse_selftest();
      end
      6: begin
        while (!(arvalid && araddr[11:0] + (arlen + 1) * 64 == 4096 && ar_kv_seen >= at))
        @(negedge clk);
        pulse_cmp();
      end
      7: begin
        while (ar_kv_seen < at) @(negedge clk);
        shadow_arm = 3;
        while (shadow_arm != 0) @(negedge clk);
      end
      // A shadow flip in the walk: one report for the walk, one for the flip
      9: begin
        while (ar_kv_seen < at) @(negedge clk);
        pulse_selftest();
        repeat (20) @(negedge clk);
        pulse_shadow();
      end
      // A walk and two comparator flips on one fill, which must not be fatal
      10: begin
        int seen;
        while (ar_kv_seen < at) @(negedge clk);
        pulse_selftest();
        repeat (150) @(negedge clk);
        seen = ar_kv_seen;
        while (ar_kv_seen < seen + 4) @(negedge clk);
        pulse_cmp();
        seen = ar_kv_seen;
        while (ar_kv_seen < seen + 4) @(negedge clk);
        pulse_cmp();
      end
      // A comparator that fails its walk, with bursts in flight, must report
      // in the walk's report window
      11: begin
        while (ar_kv_seen < at) @(negedge clk);
        pulse_selftest();
        g_walk_fail.set(1'b1);
        repeat (140) @(negedge clk);
        g_walk_fail.set(1'b0);
      end
      // The same with a comparator flip in the two cycles before the
      // report, which then follows a mismatch without a low cycle
      12: begin
        while (ar_kv_seen < at) @(negedge clk);
        pulse_selftest();
        g_walk_fail.set(1'b1);
        repeat (REPORT_FIRST - 5) @(negedge clk);
        ls_inject_cmp = 1;
        repeat (2) @(negedge clk);
        ls_inject_cmp = 0;
        repeat (10) @(negedge clk);
        g_walk_fail.set(1'b0);
      end
      default: begin
      end
    endcase
    ls_expected += reports;
    end_job();
    count_ar = 0;
    checks++;
    if (ls_reports != reports_before + reports)
      fail($sformatf("%s: %0d reports, expected %0d", name, ls_reports - reports_before, reports));
    checks++;
    if (rec_fatals != fatals_before) fail($sformatf("%s: recovery escalation", name));
    if (kind == 5 || kind == 9 || kind == 10 || kind == 11 || kind == 12)
      check_walk(name, kind == 11 || kind == 12);
    checks++;
    if (kind != 4 && replans == replans_before)
      fail($sformatf("%s: no fill was planned again", name));
    $display("planner fault %s: %0d report, %0d fills planned again, %0d fills done", name,
             ls_reports - reports_before, replans - replans_before, fills_done - done_before);
  endtask

  task automatic pair_faults();
    // Stalls and jitter as in the jobs before the measurements
    ar_stall_pct = 20;
    r_gap_pct = 20;
    jitter = 60;
    dw_stall_pct = 20;
    clear_faults();
    d = 128;
    group = 2;
    kv_heads = 1;
    len_q = 256;
    len_k = 96;
    bias = 0;
    // K rows apart, one burst per key; V and Q contiguous across pages
    q_rs = 256;
    q_hs = 256 * 300;
    k_rs = 512;
    k_hs = 512 * 100;
    v_rs = 256;
    v_hs = 256 * 100;
    q_base = 64'h17_0000_0000;
    k_base = 64'h27_0000_0000;
    v_base = 64'h37_0000_0000;
    pair_fault("comparator, K/V fill half requested", 0, 8);
    pair_fault("comparator, later K/V fill half requested", 0, 40);
    pair_fault("shadow, K/V fill half requested", 1, 8);
    pair_fault("shadow, later K/V fill half requested", 1, 60);
    pair_fault("comparator, Q fill half requested", 2, 4);
    pair_fault("shadow, Q fill half requested", 3, 4);
    pair_fault("comparator, K/V planner in setup", 4, 0);
    pair_fault("self-test in traffic", 5, 20, 0);
    pair_fault("shadow, K/V shadow walking rows", 7, 8);
    pair_fault("shadow, planners idle before the job", 8, 0);
    pair_fault("shadow, during the self-test walk", 9, 20, 1);
    pair_fault("self-test walk and two comparator flips on one fill", 10, 8, 2);
    pair_fault("self-test walk failing in traffic", 11, 20, 0);
    pair_fault("self-test walk failing after a difference", 12, 20, 0);

    // Rows across 4 KiB boundaries inside a unit, so that chained bursts
    // are in flight
    clear_faults();
    d = 48;
    group = 8;
    kv_heads = 1;
    len_q = 21;
    len_k = 96;
    k_rs = 96;
    k_hs = 96 * 100;
    v_rs = 96;
    v_hs = 96 * 100;
    q_rs = 96;
    q_hs = 96 * 40;
    q_base = 64'h47_0000_0FF0;
    k_base = 64'h57_0000_0FE0;
    v_base = 64'h67_0000_0F90;
    pair_fault("comparator, chained burst", 6, 2);

    // A tracker's destination disturbed while its K/V burst returns: the
    // unit is not written, the fills are planned again and land intact
    clear_faults();
    d = 128;
    group = 2;
    kv_heads = 1;
    len_q = 256;
    len_k = 96;
    bias = 0;
    q_rs = 256;
    q_hs = 256 * 300;
    k_rs = 512;
    k_hs = 512 * 100;
    v_rs = 256;
    v_hs = 256 * 100;
    q_base = 64'h18_0000_0000;
    k_base = 64'h28_0000_0000;
    v_base = 64'h38_0000_0000;
    begin
      int replans_before = replans;
      int par_before = par_reports;
      int reports_before = ls_reports;
      start_job();
      queue_q(0, 1, 0, 2);
      queue_kv(0, 1, 0, 0, 6);
      repeat (300) @(negedge clk);
      tracker_arm = 1;
      while (tracker_arm) @(negedge clk);
      par_expected++;
      end_job();
      checks++;
      if (par_reports != par_before + 1 || ls_reports != reports_before)
        fail($sformatf(
             "tracker parity: %0d parity and %0d pair reports, expected 1 and 0",
             par_reports - par_before,
             ls_reports - reports_before
             ));
      checks++;
      if (replans == replans_before) fail("tracker parity: no fill was planned again");
      $display("tracker parity: %0d report, %0d fills planned again", par_reports - par_before,
               replans - replans_before);
    end

    // Idle: one report, nothing planned
    begin
      int reports_before = ls_reports;
      pulse_selftest();
      repeat (160) @(negedge clk);
      check_walk("self-test while idle", 0);
      checks++;
      if (ls_reports != reports_before || !rd_idle) fail("self-test while idle");
    end
  endtask

  // A stuck tile-sum fault: every pass of the tile mismatches, and the third
  // refetch is reported as fatal
  task automatic sum_fatal();
    int refetches_before = refetches;
    int fatals_before = sum_fatals;
    int refetches_at_fatal = 0;
    clear_faults();
    d = 128;
    group = 1;
    kv_heads = 1;
    len_q = 128;
    len_k = 16;
    bias = 0;
    k_rs = 256;
    k_hs = 256 * 20;
    v_rs = 256;
    v_hs = 256 * 20;
    k_base = 64'hF6_0000_0000;
    v_base = 64'hF7_0000_0000;
    for (int i = 0; i < 4; i++) kv_sum_lenient[i] = 1;
    image_checks = 0;
    start_job();
    sum_stuck = 1;
    queue_kv(0, 1, 0, 0, 1);
    while (sum_fatals == fatals_before && cycle < 300000) @(negedge clk);
    refetches_at_fatal = fatal_refetch - refetches_before;
    repeat (3) @(negedge clk);
    job_abort = 1;
    stop_issuing = 1;
    sum_stuck = 0;
    wait_quiet();
    for (int s = 0; s < 4; s++) kv_busy[s] = 0;
    stop_issuing = 0;
    image_checks = 1;
    end_job();
    for (int i = 0; i < 4; i++) kv_sum_lenient[i] = 0;
    checks++;
    if (refetches_at_fatal != 3)
      fail($sformatf("tile-sum escalation with the refetch numbered %0d", refetches_at_fatal));
    checks++;
    if (refetch_slot != 0) fail($sformatf("the stuck tile was refetched in slot %0d", refetch_slot));
    $display("stuck sum fault: escalation at refetch %0d, %0d refetches in all",
             refetches_at_fatal, refetches - refetches_before);
  endtask

  // Q rows apart, one four-beat burst per row, no stalls and no jitter: the
  // read port must reach all 16 IDs in flight at the 200-cycle latency
  int in_flight = 0;
  int in_flight_peak = 0;
  always @(posedge clk) begin
    automatic int change = 0;
    if (rst_n && arvalid && arready) change++;
    if (rst_n && rvalid && rready && rlast) change--;
    in_flight = in_flight + change;
    if (in_flight > in_flight_peak) in_flight_peak = in_flight;
  end

  task automatic outstanding_reads();
    longint start_cycle;
    longint cycles;
    int beats_before = slave_beats;
    clear_faults();
    ar_stall_pct = 0;
    r_gap_pct = 0;
    jitter = 0;
    dw_stall_pct = 0;
    d = 128;
    group = 1;
    kv_heads = 1;
    len_q = 512;
    len_k = 16;
    bias = 0;
    q_rs = 512;
    q_hs = 512 * 600;
    q_base = 64'h19_0000_0000;
    // A reset earlier in the run leaves reads the count never saw end
    in_flight = 0;
    in_flight_peak = 0;
    start_job();
    start_cycle = cycle;
    queue_q(0, 1, 0, 4);
    wait_quiet();
    cycles = cycle - start_cycle;
    end_job();
    ar_stall_pct = 20;
    r_gap_pct = 20;
    jitter = 60;
    dw_stall_pct = 20;
    checks++;
    if (in_flight_peak != 16)
      fail($sformatf("%0d reads in flight at most, expected 16", in_flight_peak));
    $display(
        "outstanding reads: peak %0d, 512 Q rows of 4 beats in %0d cycles, %0.2f beats per cycle",
        in_flight_peak, cycles, real'(slave_beats - beats_before) / real'(cycles));
  endtask

  // ------------------------------------------------------------------------
  // Epoch moves on while a fill's reads are outstanding and one of its
  // writes waits at the port: that write is withdrawn in the same cycle,
  // none of its beats is written, and a new fill of the same buffer lands
  // intact
  int withdrawn = 0;

  task automatic epoch_change();
    clear_faults();
    d = 128;
    group = 2;
    kv_heads = 1;
    len_q = 256;
    len_k = 256;
    bias = 0;
    q_rs = 256;
    q_hs = 256 * 300;
    k_rs = 256;
    k_hs = 256 * 300;
    v_rs = 256;
    v_hs = 256 * 300;
    q_base = 64'h81_0000_0000;
    k_base = 64'h82_0000_0000;
    v_base = 64'h83_0000_0000;
    start_job();
    for (int round = 0; round < 4; round++) begin
      int s = round % 4;
      int b = round % 2;
      kv_cmds.push_back('{b: s, kv_head: 0, block: 0, tile: round, no_wait: 0});
      q_cmds.push_back('{b: b, kv_head: 0, block: round % 2, tile: 0, no_wait: 0});
      while (kv_cmds.size() != 0 || q_cmds.size() != 0 || fill_port_busy) @(negedge clk);
      repeat (120 + 40 * round) @(negedge clk);

      // Hold the port until a write waits, then move both epochs on
      dw_stall_pct = 100;
      @(negedge clk);
      while (!dw_valid) @(negedge clk);
      kv_epoch[s] = kv_epoch[s] + 1;
      q_epoch[b]  = q_epoch[b] + 1;
      #1;
      checks++;
      if (dw_valid) fail("a write waiting at the port kept its valid after its epoch moved on");
      else withdrawn++;
      dw_stall_pct = 20;
      kv_cmds.push_back('{b: s, kv_head: 0, block: 0, tile: 8 + round, no_wait: 1});
      q_cmds.push_back('{b: b, kv_head: 0, block: 1 - round % 2, tile: 0, no_wait: 1});
      wait_quiet();
    end
    end_job();
    checks++;
    if (stale_dones != 8) fail($sformatf("%0d stale completions, expected 8", stale_dones));
    $display("epoch changes: %0d stale completions, %0d waiting writes withdrawn", stale_dones,
             withdrawn);
  endtask

  // SLVERR or DECERR in one K tile: rd_err with the failing burst's address,
  // no further fill reads, every fill answered, then idle
  task automatic read_errors(logic [1:0] kind);
    longint unsigned bad;
    int err_at = 0;
    int reads_after = 0;
    int bursts_at;
    clear_faults();
    d = 128;
    group = 1;
    kv_heads = 1;
    len_q = 128;
    len_k = 160;
    bias = 0;
    q_rs = 256;
    q_hs = 256 * 200;
    k_rs = 256;
    k_hs = 256 * 200;
    v_rs = 256;
    v_hs = 256 * 200;
    q_base = 64'h91_0000_0000;
    k_base = 64'h92_0000_0000;
    v_base = 64'h93_0000_0000;
    bad = k_base + 16 * 3 * k_rs + 5 * k_rs;
    if (kind == 2'b10) begin
      slverr_lo = bad;
      slverr_hi = bad + 64;
    end else begin
      decerr_lo = bad;
      decerr_hi = bad + 64;
    end
    image_checks = 0;
    start_job();
    queue_q(0, 1, 0, 1);
    queue_kv(0, 1, 0, 0, 10);
    begin
      begin
        @(posedge clk);
        while (!rd_err && cycle < 200000) @(posedge clk);
        err_at = int'(cycle);
        checks++;
        if (bad < rd_err_addr || bad >= rd_err_addr + 4096 || rd_err_addr[5:0] != 0) begin
          fail($sformatf("rd_err address %h does not name the burst holding %h", rd_err_addr, bad));
        end
        // Reads formed before the stop took effect may still appear
        repeat (3) @(negedge clk);
        bursts_at = ar_new;

        // The read DMA stops by itself, well before the job queue's abort
        repeat (40) @(negedge clk);
        job_abort = 1;
        stop_issuing = 1;
        q_cmds.delete();
        kv_cmds.delete();
      end
    end
    wait_quiet();
    reads_after = ar_new - bursts_at;
    checks++;
    if (err_at == 0) fail("no rd_err for a failing read");
    if (reads_after != 0) fail($sformatf("%0d reads issued after the error", reads_after));
    // Busy flags of fills answered while stopped
    for (int b = 0; b < 2; b++) q_busy[b] = 0;
    for (int s = 0; s < 4; s++) kv_busy[s] = 0;
    stop_issuing = 0;
    image_checks = 1;
    end_job();
    $display("read error %b: rd_err at cycle %0d, address %h", kind, err_at, rd_err_addr);
  endtask

  // Reset with fills and descriptor reads in flight, a descriptor request in
  // the first cycle after it, then a clean job
  task automatic reset_in_traffic();
    int dsc_before;
    clear_faults();
    d = 128;
    group = 2;
    kv_heads = 1;
    len_q = 256;
    len_k = 256;
    bias = 0;
    q_rs = 256;
    q_hs = 256 * 300;
    k_rs = 256;
    k_hs = 256 * 300;
    v_rs = 256;
    v_hs = 256 * 300;
    q_base = 64'hB1_0000_0000;
    k_base = 64'hB2_0000_0000;
    v_base = 64'hB3_0000_0000;
    start_job();
    queue_q(0, 1, 0, 2);
    queue_kv(0, 1, 0, 0, 8);
    dsc_to_send = 3;
    repeat (350) @(negedge clk);
    stop_issuing = 1;
    q_cmds.delete();
    kv_cmds.delete();
    while (fill_port_busy || dsc_driving) @(negedge clk);
    rst_n = 0;
    job_active = 0;
    repeat (3) @(negedge clk);
    for (int b = 0; b < 2; b++) q_busy[b] = 0;
    for (int s = 0; s < 4; s++) kv_busy[s] = 0;
    fills_done = fills_issued;
    dsc_expect.delete();
    dsc_beat = 0;
    dsc_to_send = 0;
    stop_issuing = 0;
    rst_n = 1;
    dsc_before = dsc_done;
    fetch_descriptor(64'h00_4000_0000 + 128 * 77);
    repeat (400) @(negedge clk);
    checks++;
    if (dsc_done != dsc_before + 1) fail("descriptor asked for right after reset not answered");
    checks++;
    if (!rd_idle) fail("read DMA not idle after reset and one descriptor");
    run_job("after reset", 1);
  endtask

  // A read error while the scratchpad refuses every write, as in its sweep
  // after a reset. The error is the last of the three beats of the first Q
  // burst, which then waits in the R skid (at_port 0), or the last of the
  // two of the second, which waits at the port (1). rd_err must name that burst
  // before the refusal ends, and the monitor above times the stop from the
  // response at the port.
  int error_beat_held = 0;
  always @(posedge clk) if (rst_n && rvalid && !rready && rresp[1]) error_beat_held++;

  task automatic read_error_writes_refused(bit at_port);
    longint unsigned bad_burst;
    int err_at = 0;
    bit refused = 0;
    int held_before = error_beat_held;
    clear_faults();
    d = 48;
    group = 2;
    kv_heads = 1;
    len_q = 64;
    len_k = 43;
    bias = 0;
    q_rs = 256;
    q_hs = 256 * 80;
    k_rs = 96;
    k_hs = 96 * 60;
    v_rs = 96;
    v_hs = 96 * 60;
    q_base = at_port ? 64'hC1_0000_0000 : 64'hC1_0000_0030;
    k_base = 64'hC2_0000_0000;
    v_base = 64'hC3_0000_0000;
    bad_burst = at_port ? q_base + q_rs : q_base & ~64'd63;
    slverr_lo = at_port ? bad_burst + 64 : bad_burst + 128;
    slverr_hi = slverr_lo + 64;
    image_checks = 0;
    // Bursts in order, so that the first one's beats come first
    jitter = 0;
    interleave = 0;
    r_gap_pct = 0;
    dw_stall_pct = 100;
    start_job();
    queue_q(0, 1, 0, 1);
    fork
      begin
        repeat (256) @(negedge clk);
        dw_stall_pct = 20;
      end
      begin
        while (!rd_err && cycle < 250000) @(posedge clk);
        err_at = int'(cycle);
        refused = dw_stall_pct == 100;
      end
    join
    checks++;
    if (err_at == 0) fail("no rd_err for a failing read");
    else if (rd_err_addr != 40'(bad_burst))
      fail($sformatf("rd_err address %h, expected %h", rd_err_addr, bad_burst));
    checks++;
    if (!refused) fail("rd_err only once the scratchpad took writes again");
    checks++;
    if (at_port && error_beat_held == held_before) fail("the error beat never waited at the port");
    repeat (40) @(negedge clk);
    job_abort = 1;
    stop_issuing = 1;
    q_cmds.delete();
    kv_cmds.delete();
    wait_quiet();
    for (int b = 0; b < 2; b++) q_busy[b] = 0;
    for (int s = 0; s < 4; s++) kv_busy[s] = 0;
    stop_issuing = 0;
    image_checks = 1;
    end_job();
    jitter = 60;
    interleave = 1;
    r_gap_pct = 20;
    $display("read error with writes refused, waiting at the %0s: rd_err at cycle %0d, address %h",
             at_port ? "port" : "skid", err_at, rd_err_addr);
  endtask

  // A queued continuation discarded in the cycle in which its chain's first
  // burst delivers its last beat, by job_abort (how 1) or by every epoch
  // moving on (how 2), in the K/V (stream 0) or the Q stream (1). The read
  // DMA must still answer every fill and reach rd_idle.
  int drop_arm = 0;
  int drop_stream = 0;
  bit drop_fired = 0;
  int drop_meets_done = 0;

  function automatic bit continuation_waits(int stream);
    if (stream == 0)
      return u_dut.u_issue.kv_chain_open && u_dut.u_issue.kv_br_chain_id == u_dut.burst_done_id &&
          u_dut.u_issue.kv_head_live && !u_dut.u_issue.kv_head_end && u_dut.u_issue.kv_br_chain_in;
    return u_dut.u_issue.q_chain_open && u_dut.u_issue.q_br_chain_id == u_dut.burst_done_id &&
        u_dut.u_issue.q_head_live && !u_dut.u_issue.q_head_end && u_dut.u_issue.q_br_chain_in;
  endfunction

  always @(posedge clk) begin
    if (rst_n && drop_arm != 0 && !drop_fired) begin
      #1;
      if (u_dut.burst_done && continuation_waits(drop_stream)) begin
        drop_fired = 1;
        if (drop_arm == 1) begin
          job_abort = 1;
        end else begin
          for (int b = 0; b < 2; b++) q_epoch[b] = q_epoch[b] + 1;
          for (int s = 0; s < 4; s++) kv_epoch[s] = kv_epoch[s] + 1;
        end
        #1;
        if (u_dut.burst_done && (drop_stream == 0 ? u_dut.u_issue.kv_chain_drop :
                                                    u_dut.u_issue.q_chain_drop))
          drop_meets_done++;
      end
    end
  end

  task automatic chain_drop_at_done(int how, int stream);
    int hits_before = drop_meets_done;
    int guard = 0;
    clear_faults();
    d = 48;
    group = 8;
    kv_heads = 1;
    len_q = 21;
    len_k = 96;
    bias = 0;
    k_rs = 96;
    k_hs = 96 * 100;
    v_rs = 96;
    v_hs = 96 * 100;
    q_rs = 96;
    q_hs = 96 * 40;
    q_base = 64'hD7_0000_0FF0;
    k_base = 64'hE7_0000_0FE0;
    v_base = 64'hF7_0000_0F90;
    // Fills cut short answer with their own epoch, so only the writes are
    // compared
    image_checks = 0;
    drop_fired = 0;
    drop_stream = stream;
    drop_arm = how;
    start_job();
    if (stream == 0) queue_kv(0, 1, 0, 0, 6);
    else queue_q(0, 1, 0, 1);
    while (!drop_fired && guard < 20000) begin
      @(negedge clk);
      guard++;
    end
    drop_arm = 0;
    stop_issuing = 1;
    q_cmds.delete();
    kv_cmds.delete();
    // Stale fills answer with their old epoch and keep their buffers busy
    if (how == 2) begin
      for (int b = 0; b < 2; b++) q_busy[b] = 0;
      for (int s = 0; s < 4; s++) kv_busy[s] = 0;
    end
    guard = 0;
    while ((fill_port_busy || fills_done != fills_issued || !rd_idle) && guard < 20000) begin
      @(negedge clk);
      guard++;
    end
    checks++;
    if (!drop_fired) fail($sformatf("no chained burst met its continuation (how %0d, stream %0d)", how, stream));
    else if (drop_meets_done == hits_before)
      fail($sformatf("the drop missed the last beat's cycle (how %0d, stream %0d)", how, stream));
    else if (guard >= 20000)
      fail($sformatf("read DMA not idle after a continuation dropped with its chain's last beat (how %0d, stream %0d): %0d of %0d fills done, IDs busy %b",
                     how, stream, fills_done, fills_issued, u_dut.id_busy));
    if (guard >= 20000) begin
      // Only a reset frees a stranded ID, and the cases after this need one
      rst_n = 0;
      job_active = 0;
      repeat (3) @(negedge clk);
      fills_done = fills_issued;
      rst_n = 1;
    end
    for (int b = 0; b < 2; b++) q_busy[b] = 0;
    for (int s = 0; s < 4; s++) kv_busy[s] = 0;
    stop_issuing = 0;
    end_job();
    image_checks = 1;
    $display("continuation dropped with its chain's last beat (how %0d, stream %0d): %0s", how, stream,
             guard >= 20000 ? "hung" : "idle");
  endtask

  // Sustained bandwidth of a head-major d = 128 K/V stream, no stalls,
  // beats of different IDs interleaved at random or returned burst by burst
  longint bf16_cycles;

  task automatic bandwidth(bit e4m3, bit mixed, output longint cycles);
    string format_name = e4m3 ? "E4M3" : "BF16";
    string order_name = mixed ? "interleaved" : "in order";
    longint start_cycle;
    int tiles = 64;
    int row = e4m3 ? 128 : 256;
    clear_faults();
    ar_stall_pct = 0;
    r_gap_pct = 0;
    jitter = 0;
    dw_stall_pct = 0;
    interleave = mixed;
    d = 128;
    group = 1;
    kv_heads = 1;
    len_q = 128;
    len_k = 16 * tiles;
    bias = 0;
    k_e4m3 = e4m3;
    v_e4m3 = e4m3;
    k_rs = row;
    k_hs = row * 16 * tiles;
    v_rs = row;
    v_hs = row * 16 * tiles;
    k_base = 64'hA2_0000_0000;
    v_base = 64'hA3_0000_0000;
    start_job();
    start_cycle = cycle;
    queue_kv(0, 1, 0, 0, tiles);
    wait_quiet();
    cycles = cycle - start_cycle;
    end_job();
    k_e4m3 = 0;
    v_e4m3 = 0;
    interleave = 1;
    $display(
        "bandwidth %s, %s: %0d K/V tiles of d = 128 in %0d cycles, %0.1f cycles per tile, %0.1f bytes read per cycle (%0.1f%% of 64)",
        format_name, order_name, tiles, cycles, real'(cycles) / real'(tiles),
        real'(tiles * 32 * row) / real'(cycles),
        100.0 * real'(tiles * 32 * row) / real'(cycles) / 64.0);
  endtask

  // E4M3 tensors: rows of d bytes, strides in bytes, elements converted
  // with the model's table before they are written and summed
  task automatic e4m3_jobs();
    clear_faults();
    d = 128;
    group = 2;
    kv_heads = 2;
    len_q = 200;
    len_k = 70;
    bias = 0;
    q_e4m3 = 1;
    k_e4m3 = 1;
    v_e4m3 = 1;
    q_rs = 128;
    q_hs = 128 * 210;
    k_rs = 128;
    k_hs = 128 * 80;
    v_rs = 128;
    v_hs = 128 * 80;
    q_base = 64'hC1_0000_0000;
    k_base = 64'hC2_0000_0000;
    v_base = 64'hC3_0000_0FC0;
    forbid_tails();
    run_job("E4M3 Q K V d=128 G=2", 2);

    clear_faults();
    d = 48;
    group = 4;
    kv_heads = 1;
    len_q = 45;
    len_k = 37;
    bias = 1;
    q_e4m3 = 1;
    k_e4m3 = 1;
    v_e4m3 = 0;
    q_rs = 48;
    q_hs = 48 * 50;
    k_rs = 48;
    k_hs = 48 * 40;
    v_rs = 96;
    v_hs = 96 * 40;
    q_base = 64'hD1_0000_0FE0;
    k_base = 64'hD2_0000_0FF0;
    v_base = 64'hD3_0000_0F90;
    b_base = 64'hD4_0000_0000;
    b_hs = 512 * 3 * 2;
    forbid_tails();
    run_job("E4M3 Q K d=48 G=4 page crossings, BF16 V, bias", 1);

    clear_faults();
    d = 112;
    group = 1;
    kv_heads = 1;
    len_q = 60;
    len_k = 40;
    bias = 0;
    q_e4m3 = 0;
    k_e4m3 = 0;
    v_e4m3 = 1;
    q_rs = 224;
    q_hs = 224 * 70;
    k_rs = 224;
    k_hs = 224 * 50;
    v_rs = 160;
    v_hs = 160 * 50;
    q_base = 64'hE1_0000_0000;
    k_base = 64'hE2_0000_0FF0;
    v_base = 64'hE3_0000_0F70;
    forbid_tails();
    run_job("E4M3 V d=112 strided", 1);
    v_e4m3 = 0;
  endtask

  // One accumulator copy disturbed for a cycle: the tile is fetched again
  // and its final words are the correct ones
  bit sum_fault_arm = 0;
  int sum_faults = 0;
  logic [31:0] sum_fault_value;

  generate
    if (HasSafety) begin : g_fault
      // A stuck sum: one column of copy A held at 2.0 while sum_stuck is set
      initial begin
        forever begin
          @(negedge clk);
          if (sum_stuck) begin
            force u_dut.g_sum.u_sum.u_copy_a.ksum[5] = 32'h4000_0000;
            while (sum_stuck) @(negedge clk);
            release u_dut.g_sum.u_sum.u_copy_a.ksum[5];
          end
        end
      end

      initial begin
        forever begin
          @(negedge clk);
          if (sum_fault_arm && u_dut.g_sum.u_sum.u_copy_a.l1_valid &&
              !u_dut.g_sum.u_sum.u_copy_a.l1_v && u_dut.g_sum.u_sum.u_copy_a.l1_base == 9'd0) begin
            // Force the sum just written to a wrong value for one cycle; an
            // exponent bit, so that later keys cannot round it away
            @(negedge clk);
            sum_fault_value = u_dut.g_sum.u_sum.u_copy_a.ksum[5] ^ 32'h4000_0000;
            force u_dut.g_sum.u_sum.u_copy_a.ksum[5] = sum_fault_value;
            @(negedge clk);
            release u_dut.g_sum.u_sum.u_copy_a.ksum[5];
            sum_fault_arm = 0;
            sum_faults++;
          end
        end
      end
    end
  endgenerate

  task automatic sum_fault();
    int refetches_before = refetches;
    clear_faults();
    d = 128;
    group = 1;
    kv_heads = 1;
    len_q = 128;
    len_k = 64;
    bias = 0;
    k_rs = 256;
    k_hs = 256 * 70;
    v_rs = 256;
    v_hs = 256 * 70;
    k_base = 64'hF2_0000_0000;
    v_base = 64'hF3_0000_0000;
    for (int i = 0; i < 4; i++) kv_sum_lenient[i] = 1;
    start_job();
    sum_fault_arm = 1;
    queue_kv(0, 1, 0, 0, 4);
    wait_quiet();
    end_job();
    for (int i = 0; i < 4; i++) kv_sum_lenient[i] = 0;
    checks++;
    if (sum_faults != 1) fail($sformatf("%0d accumulator faults placed, expected 1", sum_faults));
    checks++;
    if (refetches - refetches_before != 1)
      fail($sformatf("%0d refetches after one disturbed sum", refetches - refetches_before));
    $display("disturbed sum: %0d refetch", refetches - refetches_before);
  endtask

endmodule
