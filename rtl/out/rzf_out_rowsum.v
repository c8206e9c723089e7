// Sum of one row of O as its words are written, four elements a word: two
// adds and one more give each word's pair sum b, b of words 4k, 4k+1 and of
// 4k+2, 4k+3 form c, the two c form the chunk's sum16, and the chunk sums are
// added in order. The array decodes the word position once for every row and
// drives the hold and total enables at the adder latencies.
module rzf_out_rowsum (
    input wire clk,
    input wire [127:0] in_word,
    input wire in_hold_b,
    input wire in_hold_c,
    input wire in_total_chunk,
    input wire in_total_sum,
    input wire in_final,
    output reg [31:0] out_total
);
  localparam ELEM_W = 32;

  // Word: two pair adds and the word's sum
  wire [ELEM_W-1:0] rs_low;
  wire [ELEM_W-1:0] rs_high;
  wire [ELEM_W-1:0] rs_word;

  rzf_acc_add u_low (
      .clk    (clk),
      .in_a   (in_word[0*ELEM_W+:ELEM_W]),
      .in_b   (in_word[1*ELEM_W+:ELEM_W]),
      .out_sum(rs_low)
  );

  rzf_acc_add u_high (
      .clk    (clk),
      .in_a   (in_word[2*ELEM_W+:ELEM_W]),
      .in_b   (in_word[3*ELEM_W+:ELEM_W]),
      .out_sum(rs_high)
  );

  rzf_acc_add u_word (
      .clk    (clk),
      .in_a   (rs_low),
      .in_b   (rs_high),
      .out_sum(rs_word)
  );

  // Word pairs, then the chunk
  reg  [ELEM_W-1:0] rs_hold_b;
  reg  [ELEM_W-1:0] rs_hold_c;
  reg  [ELEM_W-1:0] rs_total;
  wire [ELEM_W-1:0] rs_pair;
  wire [ELEM_W-1:0] rs_chunk;
  wire [ELEM_W-1:0] rs_sum;

  rzf_acc_add u_pair (
      .clk    (clk),
      .in_a   (rs_hold_b),
      .in_b   (rs_word),
      .out_sum(rs_pair)
  );

  rzf_acc_add u_chunk (
      .clk    (clk),
      .in_a   (rs_hold_c),
      .in_b   (rs_pair),
      .out_sum(rs_chunk)
  );

  // Running sum of the chunks. Chunk 0 is taken as it is, because adding it
  // to +0 would turn a -0 sum into +0.
  rzf_acc_add u_sum (
      .clk    (clk),
      .in_a   (rs_total),
      .in_b   (rs_chunk),
      .out_sum(rs_sum)
  );

  always @(posedge clk) begin
    if (in_hold_b) begin
      rs_hold_b <= rs_word;
    end
    if (in_hold_c) begin
      rs_hold_c <= rs_pair;
    end
    if (in_total_chunk) begin
      rs_total <= rs_chunk;
    end else if (in_total_sum) begin
      rs_total <= rs_sum;
    end
    if (in_final) begin
      out_total <= rs_sum;
    end
  end

endmodule
