// E4M3 to BF16 converter: every code in every lane against the model's table
module tb_fp8_conv;

  localparam int WideLanes = 64;
  localparam int OddLanes = 3;
  localparam int Codes = 256;
  // Lane l sees code (step + Stride * l) mod 256, so across 256 steps every lane sees every
  // code and neighbouring lanes never carry the same one
  localparam int Stride = 37;

  logic [8*WideLanes-1:0] wide_e4m3;
  logic [16*WideLanes-1:0] wide_bf16;
  logic [8*OddLanes-1:0] odd_e4m3;
  logic [16*OddLanes-1:0] odd_bf16;

  logic [15:0] table_bf16[Codes];
  int checks = 0;
  int errors = 0;

  rzf_fp8 #(
      .LANES(WideLanes)
  ) u_wide (
      .e4m3(wide_e4m3),
      .bf16(wide_bf16)
  );

  rzf_fp8 #(
      .LANES(OddLanes)
  ) u_odd (
      .e4m3(odd_e4m3),
      .bf16(odd_bf16)
  );

  task automatic load_table();
    string path, dir;
    int fd, code, value, count;
    if (!$value$plusargs("vectors=%s", dir)) begin
      $display("FAIL no +vectors= given");
      $finish;
    end
    path = {dir, "/e4m3.txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s", path);
      $finish;
    end
    count = 0;
    while ($fscanf(
        fd, "%h %h", code, value
    ) == 2) begin
      table_bf16[code[7:0]] = value[15:0];
      count++;
    end
    $fclose(fd);
    if (count != Codes) begin
      $display("FAIL %s holds %0d codes, expected %0d", path, count, Codes);
      $finish;
    end
  endtask

  function automatic logic [7:0] lane_code(int step, int lane);
    return 8'((step + Stride * lane) % Codes);
  endfunction

  task automatic check_lane(string unit, int lane, logic [7:0] code, logic [15:0] got);
    checks++;
    if (got !== table_bf16[code]) begin
      errors++;
      if (errors <= 20)
        $display(
            "ERROR %s lane %0d code %02h: %04h, expected %04h",
            unit,
            lane,
            code,
            got,
            table_bf16[code]
        );
    end
  endtask

  initial begin
    load_table();
    for (int step = 0; step < Codes; step++) begin
      for (int lane = 0; lane < WideLanes; lane++) wide_e4m3[8*lane+:8] = lane_code(step, lane);
      for (int lane = 0; lane < OddLanes; lane++) odd_e4m3[8*lane+:8] = lane_code(step, lane);
      #1;
      for (int lane = 0; lane < WideLanes; lane++)
      check_lane("wide", lane, lane_code(step, lane), wide_bf16[16*lane+:16]);
      for (int lane = 0; lane < OddLanes; lane++)
      check_lane("odd", lane, lane_code(step, lane), odd_bf16[16*lane+:16]);
    end

    if (errors == 0 && checks == Codes * (WideLanes + OddLanes))
      $display("PASS %0d checks", checks);
    else $display("FAIL %0d of %0d checks failed", errors, checks);
    $finish;
  end

endmodule
