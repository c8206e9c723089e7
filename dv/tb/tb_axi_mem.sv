// AXI4 memory slave with random backpressure, out-of-order reads and a protocol monitor
module tb_axi_mem (
    input logic clk,
    input logic rst_n,

    input  logic         arvalid,
    output logic         arready,
    input  logic [  3:0] arid,
    input  logic [ 39:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    input  logic [  3:0] arcache,
    input  logic [  2:0] arprot,
    output logic         rvalid,
    input  logic         rready,
    output logic [  3:0] rid,
    output logic [511:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,

    input  logic         awvalid,
    output logic         awready,
    input  logic [  3:0] awid,
    input  logic [ 39:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic [  3:0] awcache,
    input  logic [  2:0] awprot,
    input  logic         wvalid,
    output logic         wready,
    input  logic [511:0] wdata,
    input  logic [ 63:0] wstrb,
    input  logic         wlast,
    output logic         bvalid,
    input  logic         bready,
    output logic [  3:0] bid,
    output logic [  1:0] bresp,

    output int errors
);

  localparam int BEAT_BYTES = 64;
  localparam int MAX_BEATS = 64;
  localparam int RD_IDS = 16;
  localparam int WR_OUTSTANDING = 8;
  localparam logic [2:0] SIZE_64 = 3'd6;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MODIFIABLE = 4'b0011;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam longint PAGE_BYTES = 4096;

  typedef struct packed {
    logic [3:0]  id;
    logic [39:0] addr;
    logic [8:0]  beats;
    logic [8:0]  sent;
    longint      ready_at;
    logic        err;
  } rd_req_t;

  typedef struct packed {
    logic [3:0]  id;
    logic [39:0] addr;
    logic [8:0]  beats;
    logic [8:0]  taken;
    logic        err;
  } wr_req_t;

  typedef struct packed {
    logic [511:0] data;
    logic [63:0]  strb;
    logic         last;
  } wr_beat_t;

  typedef struct packed {
    logic [3:0]  id;
    logic [39:0] addr;
    logic [1:0]  resp;
    longint      ready_at;
  } wr_rsp_t;

  // A range with nth > 0 fails only the nth burst of its side that touches it
  typedef struct packed {
    logic        write;
    logic        beat;
    logic [39:0] lo;
    logic [39:0] hi;
    int          nth;
    int          seen;
  } err_range_t;

  typedef struct packed {
    logic [39:0] lo;
    logic [39:0] hi;
    int          latency;
  } slow_range_t;

  // Settings
  int rd_latency = 200;
  int rd_latency_max = 0;
  int wr_latency = 16;
  int ar_ready_pct = 80;
  int r_valid_pct = 80;
  int aw_ready_pct = 80;
  int w_ready_pct = 80;
  int b_valid_pct = 80;
  logic [7:0] poison = 8'hFF;
  string image_file = "";
  string dump_file = "";
  string trace_file = "";
  int trace_fd = 0;
  bit trace_beats = 0;

  // Storage
  logic [511:0] mem[bit [33:0]];
  err_range_t err_ranges[$];
  slow_range_t slow_ranges[$];

  // Channel state
  rd_req_t rd_q[$];
  wr_req_t aw_q[$];
  wr_beat_t w_q[$];
  wr_rsp_t b_q[$];
  logic [RD_IDS-1:0] rd_busy;
  logic [3:0] r_cur_id;
  int wr_outstanding;
  longint cycle;

  // Monitor state
  logic ar_hold, aw_hold, w_hold, w_in_burst;
  longint ar_since, aw_since;
  logic [ 56:0] ar_held;
  logic [ 56:0] aw_held;
  logic [576:0] w_held;

  // Counters for the testbench
  longint ar_count, aw_count, w_beats, b_count, rd_err_count, wr_err_count;

  // Write log, dumped at the end
  longint dump_cycle[$];
  logic [39:0] dump_addr[$];
  logic [63:0] dump_strb[$];
  logic [511:0] dump_data[$];
  logic dump_err[$];

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("TB ERROR mem cycle %0d: %s", cycle, what);
  endtask

  function automatic logic [511:0] poison_line();
    return {BEAT_BYTES{poison}};
  endfunction

  function automatic logic [511:0] read_line(logic [39:6] line);
    if (mem.exists(line)) return mem[line];
    return poison_line();
  endfunction

  // Called once per accepted burst, since it counts the bursts of nth ranges
  function automatic logic in_error_range(logic write, logic [39:6] line, logic [8:0] beats);
    logic [40:0] first, last;
    logic hit;
    first = {1'b0, line, 6'd0};
    last  = first + 41'(beats) * BEAT_BYTES - 1;
    hit   = 1'b0;
    foreach (err_ranges[i]) begin
      if (err_ranges[i].write == write && !err_ranges[i].beat &&
          first <= {1'b0, err_ranges[i].hi} && last >= {1'b0, err_ranges[i].lo}) begin
        if (err_ranges[i].nth == 0) begin
          hit = 1'b1;
        end else begin
          err_ranges[i].seen++;
          if (err_ranges[i].seen == err_ranges[i].nth) hit = 1'b1;
        end
      end
    end
    return hit;
  endfunction

  // A beat range fails only the read beats whose line it touches
  function automatic logic in_beat_range(logic [39:6] line);
    logic [39:0] first, last;
    first = {line, 6'd0};
    last  = first + 40'(BEAT_BYTES - 1);
    foreach (err_ranges[i]) begin
      if (err_ranges[i].beat && first <= err_ranges[i].hi && last >= err_ranges[i].lo)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Read latency of a burst: that of the first slow range it overlaps, else the drawn one
  function automatic int burst_latency(logic [39:6] line, logic [8:0] beats, int drawn);
    logic [40:0] first, last;
    first = {1'b0, line, 6'd0};
    last  = first + 41'(beats) * BEAT_BYTES - 1;
    foreach (slow_ranges[i]) begin
      if (first <= {1'b0, slow_ranges[i].hi} && last >= {1'b0, slow_ranges[i].lo})
        return slow_ranges[i].latency;
    end
    return drawn;
  endfunction

  // Burst rules of the Interface chapter, shared by AR and AW
  task automatic check_burst(string channel, logic [39:0] addr, logic [7:0] len, logic [2:0] size,
                             logic [1:0] burst, logic [3:0] cache, logic [2:0] prot);
    longint first, last;
    if (size != SIZE_64) fail($sformatf("%s size %0d, expected 6", channel, size));
    if (burst != BURST_INCR) fail($sformatf("%s burst type %0d, expected INCR", channel, burst));
    if (cache != CACHE_MODIFIABLE) fail($sformatf("%s cache %b, expected 0011", channel, cache));
    if (prot != 3'd0) fail($sformatf("%s prot %b, expected 000", channel, prot));
    if (int'(len) + 1 > MAX_BEATS) fail($sformatf("%s burst of %0d beats", channel, int'(len) + 1));
    first = longint'(addr);
    last  = longint'({addr[39:6], 6'd0}) + (longint'(len) + 1) * BEAT_BYTES - 1;
    if (first / PAGE_BYTES != last / PAGE_BYTES)
      fail($sformatf("%s burst at %h of %0d beats crosses 4 KiB", channel, addr, int'(len) + 1));
  endtask

  task automatic load_image(string path);
    int fd, count;
    string line, kind, side, scope;
    logic [39:0] addr, lo, hi;
    logic [511:0] data;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open memory image %s", path));
      return;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      count = $sscanf(line, "%s", kind);
      if (kind == "M") begin
        count = $sscanf(line, "%s %h %h", kind, addr, data);
        if (count != 3 || addr[5:0] != 0) fail($sformatf("bad image line: %s", line));
        else mem[addr[39:6]] = data;
      end else if (kind == "E") begin
        int nth;
        count = $sscanf(line, "%s %s %h %h", kind, side, lo, hi);
        // Optional scope words, "beat" or "burst N"; $sscanf gives -1 when the line ends early
        if ($sscanf(line, "%s %s %h %h %s", kind, side, lo, hi, scope) != 5) scope = "";
        if (scope != "burst" || $sscanf(
                line, "%s %s %h %h %s %d", kind, side, lo, hi, scope, nth
            ) != 6)
          nth = 0;
        if (count != 4 || !(side == "R" || side == "W") ||
            !(scope == "" || scope == "beat" || (scope == "burst" && nth > 0)) ||
            (scope == "beat" && side == "W"))
          fail($sformatf("bad image line: %s", line));
        else
          err_ranges.push_back('{write: side == "W", beat: scope == "beat", lo: lo, hi: hi,
                               nth: nth, seen: 0});
      end else if (kind == "L") begin
        int latency;
        count = $sscanf(line, "%s %h %h %d", kind, lo, hi, latency);
        if (count != 4 || latency < 0) fail($sformatf("bad image line: %s", line));
        else slow_ranges.push_back('{lo: lo, hi: hi, latency: latency});
      end else begin
        fail($sformatf("bad image line: %s", line));
      end
    end
    $fclose(fd);
  endtask

  function automatic void write_dump();
    int fd;
    if (dump_file == "") return;
    fd = $fopen(dump_file, "w");
    foreach (dump_addr[i])
    $fdisplay(
        fd,
        "W %0d %010h %016h %0128h %0d",
        dump_cycle[i],
        dump_addr[i],
        dump_strb[i],
        dump_data[i],
        dump_err[i]
    );
    $fclose(fd);
  endfunction

  // Nothing in flight and nothing half sent
  function automatic bit idle();
    return rd_q.size() == 0 && aw_q.size() == 0 && w_q.size() == 0 && b_q.size() == 0 &&
        !w_in_burst;
  endfunction

  initial begin
    logic [39:0] plus_lo, plus_hi;
    errors = 0;
    void'($value$plusargs("rd_latency=%d", rd_latency));
    void'($value$plusargs("rd_latency_max=%d", rd_latency_max));
    void'($value$plusargs("wr_latency=%d", wr_latency));
    void'($value$plusargs("ar_ready_pct=%d", ar_ready_pct));
    void'($value$plusargs("r_valid_pct=%d", r_valid_pct));
    void'($value$plusargs("aw_ready_pct=%d", aw_ready_pct));
    void'($value$plusargs("w_ready_pct=%d", w_ready_pct));
    void'($value$plusargs("b_valid_pct=%d", b_valid_pct));
    void'($value$plusargs("poison=%h", poison));
    void'($value$plusargs("mem_dump=%s", dump_file));
    if ($value$plusargs("mem_trace=%s", trace_file)) trace_fd = $fopen(trace_file, "w");
    trace_beats = $test$plusargs("trace_beats");
    if ($value$plusargs("mem_image=%s", image_file)) load_image(image_file);
    if ($value$plusargs("slverr_rd_lo=%h", plus_lo) && $value$plusargs("slverr_rd_hi=%h", plus_hi))
      err_ranges.push_back('{write: 1'b0, beat: 1'b0, lo: plus_lo, hi: plus_hi, nth: 0,
                           seen: 0});
    if ($value$plusargs("slverr_wr_lo=%h", plus_lo) && $value$plusargs("slverr_wr_hi=%h", plus_hi))
      err_ranges.push_back('{write: 1'b1, beat: 1'b0, lo: plus_lo, hi: plus_hi, nth: 0,
                           seen: 0});
    $display(
        "TB MEM lines=%0d error_ranges=%0d slow_ranges=%0d rd_latency=%0d to %0d ready_pct=%0d/%0d/%0d/%0d/%0d",
        mem.size(), err_ranges.size(), slow_ranges.size(), rd_latency, rd_latency_max > rd_latency ?
        rd_latency_max : rd_latency, ar_ready_pct, r_valid_pct, aw_ready_pct, w_ready_pct, b_valid_pct);
  end

  final begin
    write_dump();
    if (trace_fd != 0) $fclose(trace_fd);
  end

  always @(posedge clk) cycle <= cycle + 1;
  initial cycle = 0;

  // Read side
  always @(posedge clk or negedge rst_n) read_side();

  task automatic read_side();
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid <= 1'b0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
      rlast <= 1'b0;
      rd_q.delete();
      rd_busy  = '0;
      ar_hold  = 1'b0;
      ar_since = 0;
    end else begin
      int pick;
      int eligible[$];
      logic [RD_IDS-1:0] seen;
      eligible.delete();

      // Address
      if (ar_hold && (!arvalid || {arid, araddr, arlen, arsize, arburst} != ar_held))
        fail("AR valid dropped or payload changed before ready");
      if (arvalid && arready) begin
        logic err;
        int latency;
        check_burst("AR", araddr, arlen, arsize, arburst, arcache, arprot);
        if (rd_busy[arid]) fail($sformatf("AR id %0d reused while outstanding", arid));
        if (rd_q.size() >= RD_IDS) fail("more than 16 reads outstanding");
        err = in_error_range(1'b0, araddr[39:6], 9'(arlen) + 1);
        latency = rd_latency_max > rd_latency ? int'($urandom_range(rd_latency_max, rd_latency)) :
            rd_latency;
        rd_q.push_back('{id: arid, addr: araddr, beats: 9'(arlen) + 1, sent: 0,
                       ready_at: cycle + longint'(burst_latency(araddr[39:6], 9'(arlen) + 1, latency)),
                       err: err});
        rd_busy[arid] = 1'b1;
        ar_count++;
        if (err) rd_err_count++;
        if (trace_fd != 0)
          $fdisplay(
              trace_fd,
              "AR %0d %0d %010h %0d %0d %0d",
              cycle,
              arid,
              araddr,
              int'(arlen) + 1,
              err,
              ar_hold ? ar_since : cycle
          );
      end
      if (arvalid && !ar_hold) ar_since = cycle;
      ar_hold = arvalid && !arready;
      ar_held = {arid, araddr, arlen, arsize, arburst};
      arready <= ($urandom_range(99) < ar_ready_pct);

      // Data: retire the accepted beat
      if (rvalid && rready) begin
        foreach (rd_q[i]) begin
          if (rd_q[i].id == r_cur_id) begin
            if (trace_beats && trace_fd != 0)
              $fdisplay(
                  trace_fd,
                  "RB %0d %0d %010h %0d",
                  cycle,
                  rd_q[i].id,
                  {rd_q[i].addr[39:6] + 34'(rd_q[i].sent), 6'd0},
                  rresp
              );
            if (rresp != RESP_OKAY && trace_fd != 0)
              $fdisplay(trace_fd, "RE %0d %0d %010h", cycle, rd_q[i].id, rd_q[i].addr);
            rd_q[i].sent++;
            if (rd_q[i].sent == rd_q[i].beats && trace_fd != 0)
              $fdisplay(trace_fd, "RL %0d %0d %010h", cycle, rd_q[i].id, rd_q[i].addr);
            if (rd_q[i].sent == rd_q[i].beats) begin
              rd_busy[rd_q[i].id] = 1'b0;
              rd_q.delete(i);
            end
            break;
          end
        end
      end

      // Data: pick any ready burst, oldest per ID, so IDs interleave
      if (!rvalid || rready) begin
        seen = '0;
        foreach (rd_q[i]) begin
          if (!seen[rd_q[i].id] && rd_q[i].ready_at <= cycle) eligible.push_back(i);
          seen[rd_q[i].id] = 1'b1;
        end
        if (eligible.size() > 0 && $urandom_range(99) < r_valid_pct) begin
          logic [39:6] line;
          pick = eligible[$urandom_range(eligible.size()-1)];
          line = rd_q[pick].addr[39:6] + 34'(rd_q[pick].sent);
          rvalid <= 1'b1;
          rid <= rd_q[pick].id;
          r_cur_id = rd_q[pick].id;
          rdata <= read_line(line);
          rresp <= rd_q[pick].err || in_beat_range(line) ? RESP_SLVERR : RESP_OKAY;
          rlast <= (rd_q[pick].sent + 1 == rd_q[pick].beats);
        end else begin
          rvalid <= 1'b0;
        end
      end
    end
  endtask

  // Write side
  always @(posedge clk or negedge rst_n) write_side();

  task automatic write_side();
    if (!rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      bid <= '0;
      bresp <= '0;
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      wr_outstanding = 0;
      aw_hold = 1'b0;
      aw_since = 0;
      w_hold = 1'b0;
      w_in_burst = 1'b0;
    end else begin
      // Address
      if (aw_hold && (!awvalid || {awid, awaddr, awlen, awsize, awburst} != aw_held))
        fail("AW valid dropped or payload changed before ready");
      if (awvalid && awready) begin
        logic err;
        check_burst("AW", awaddr, awlen, awsize, awburst, awcache, awprot);
        if (awid != 4'd0) fail($sformatf("AW id %0d, expected 0", awid));
        if (wr_outstanding >= WR_OUTSTANDING) fail("more than 8 writes outstanding");
        err = in_error_range(1'b1, awaddr[39:6], 9'(awlen) + 1);
        aw_q.push_back('{id: awid, addr: awaddr, beats: 9'(awlen) + 1, taken: 0, err: err});
        wr_outstanding++;
        aw_count++;
        if (err) wr_err_count++;
        if (trace_fd != 0)
          $fdisplay(
              trace_fd,
              "AW %0d %0d %010h %0d %0d %0d",
              cycle,
              awid,
              awaddr,
              int'(awlen) + 1,
              err,
              aw_hold ? aw_since : cycle
          );
      end
      if (awvalid && !aw_hold) aw_since = cycle;
      aw_hold = awvalid && !awready;
      aw_held = {awid, awaddr, awlen, awsize, awburst};
      awready <= ($urandom_range(99) < aw_ready_pct);

      // Data, which may arrive before its address
      if (w_hold && (!wvalid || {wdata, wstrb, wlast} != w_held))
        fail("W valid dropped or payload changed before ready");
      if (w_in_burst && !wvalid) fail("gap in W data inside a burst");
      if (wvalid && wready) begin
        w_q.push_back('{data: wdata, strb: wstrb, last: wlast});
        w_in_burst = !wlast;
        w_beats++;
      end
      w_hold = wvalid && !wready;
      w_held = {wdata, wstrb, wlast};
      wready <= ($urandom_range(99) < w_ready_pct);

      // Pair data beats with addresses in order
      while (aw_q.size() > 0 && w_q.size() > 0) begin
        wr_beat_t beat;
        logic [39:0] line_addr;
        logic [511:0] line;
        beat = w_q.pop_front();
        line_addr = {aw_q[0].addr[39:6], 6'd0} + 40'(aw_q[0].taken) * BEAT_BYTES;
        if (aw_q[0].taken == 0 && aw_q[0].addr[5:0] != 0 &&
            (beat.strb & ((64'd1 << aw_q[0].addr[5:0]) - 1)) != 0)
          fail($sformatf("W strobes below the start address %h", aw_q[0].addr));
        if (beat.last != (aw_q[0].taken + 1 == aw_q[0].beats))
          fail($sformatf(
               "WLAST %0d on beat %0d of a %0d-beat burst at %h",
               beat.last,
               aw_q[0].taken,
               aw_q[0].beats,
               aw_q[0].addr
               ));
        if (!aw_q[0].err) begin
          line = read_line(line_addr[39:6]);
          for (int b = 0; b < BEAT_BYTES; b++) if (beat.strb[b]) line[8*b+:8] = beat.data[8*b+:8];
          mem[line_addr[39:6]] = line;
        end
        dump_cycle.push_back(cycle);
        dump_addr.push_back(line_addr);
        dump_strb.push_back(beat.strb);
        dump_data.push_back(beat.data);
        dump_err.push_back(aw_q[0].err);
        aw_q[0].taken++;
        if (aw_q[0].taken == aw_q[0].beats) begin
          b_q.push_back('{id: aw_q[0].id, addr: aw_q[0].addr,
                        resp: aw_q[0].err ? RESP_SLVERR : RESP_OKAY,
                        ready_at: cycle + longint'(wr_latency)});
          void'(aw_q.pop_front());
        end
      end

      // Response, in order
      if (bvalid && bready) begin
        if (trace_fd != 0)
          $fdisplay(trace_fd, "B %0d %0d %010h %0d", cycle, b_q[0].id, b_q[0].addr, b_q[0].resp);
        void'(b_q.pop_front());
        wr_outstanding--;
        b_count++;
      end
      if (!bvalid || bready) begin
        if (b_q.size() > 0 && b_q[0].ready_at <= cycle && $urandom_range(99) < b_valid_pct) begin
          bvalid <= 1'b1;
          bid <= b_q[0].id;
          bresp <= b_q[0].resp;
        end else begin
          bvalid <= 1'b0;
        end
      end
    end
  endtask

endmodule
