// Leading-zero count as a binary tree, so the depth grows with log2 of the
// width. An all-zero input counts WIDTH.
module rzf_lzc #(
    parameter WIDTH   = 32,
    parameter COUNT_W = $clog2(WIDTH + 1)
) (
    input  wire [  WIDTH-1:0] in_value,
    output wire [COUNT_W-1:0] out_zeros
);

  localparam LEVELS = $clog2(WIDTH);
  localparam SPAN = 1 << LEVELS;

  // Pad with ones below the value so a zero value counts exactly WIDTH
  wire [SPAN-1:0] lzc_padded;
  generate
    if (SPAN > WIDTH) begin : g_pad
      assign lzc_padded = {in_value, {(SPAN - WIDTH) {1'b1}}};
    end else begin : g_no_pad
      assign lzc_padded = in_value;
    end
  endgenerate

  // Level l holds SPAN >> l nodes, each a found bit and an l-bit count
  genvar level;
  genvar node;
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam NODES = SPAN >> level;
      wire [NODES-1:0] found;
      wire [NODES*level-1:0] count;

      if (level == 1) begin : g_pairs
        for (node = 0; node < NODES; node = node + 1) begin : g_node
          wire left = lzc_padded[SPAN-1-2*node];
          assign found[node] = left | lzc_padded[SPAN-2-2*node];
          assign count[node] = ~left;
        end
      end else begin : g_merge
        for (node = 0; node < NODES; node = node + 1) begin : g_node
          wire left = g_level[level-1].found[2*node];
          wire [level-2:0] left_count = g_level[level-1].count[(2*node)*(level-1)+:(level-1)];
          wire [level-2:0] right_count = g_level[level-1].count[(2*node+1)*(level-1)+:(level-1)];
          assign found[node] = left | g_level[level-1].found[2*node+1];
          assign count[node*level+:level] = left ? {1'b0, left_count} : {1'b1, right_count};
        end
      end
    end
  endgenerate

  // With padding the tree always finds a one, and the mux folds away
  wire [COUNT_W-1:0] lzc_count;
  generate
    if (COUNT_W > LEVELS) begin : g_count_wide
      assign lzc_count = {{(COUNT_W - LEVELS) {1'b0}}, g_level[LEVELS].count};
    end else begin : g_count_exact
      assign lzc_count = g_level[LEVELS].count;
    end
  endgenerate

  assign out_zeros = g_level[LEVELS].found ? lzc_count : WIDTH[COUNT_W-1:0];

endmodule
