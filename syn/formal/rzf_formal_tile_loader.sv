// Properties of rzf_tile_loader: the key counter is written by the start of a
// load before anything reads it, so its value after a clear or restart is dead
module rzf_formal_tile_loader (
    input logic clk,
    input logic rst_n,
    input logic tl_clear,
    input logic tl_restart,
    input logic tl_start,
    input logic tl_loading,
    input logic rd_en
);

  // Reset in the first cycle
  logic first_cycle = 1'b1;
  always_ff @(posedge clk) first_cycle <= 1'b0;
  always_comb if (first_cycle) assume (!rst_n);

  // The key counter holds a value written by a load start since the last
  // reset, clear or restart
  logic key_set;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) key_set <= 1'b0;
    else if (tl_clear || tl_restart) key_set <= 1'b0;
    else if (tl_start) key_set <= 1'b1;
  end

  always_comb begin
    if (rst_n && !first_cycle) begin
      f_loading_keyed : assert (!tl_loading || key_set);
      f_read_keyed : assert (!rd_en || key_set);
    end
  end

endmodule
