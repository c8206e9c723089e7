// Reference Hsiao code for the SECDED tests, built from the construction rule
package prim_secded_ref;

  localparam int DataBits = 64;
  localparam int CheckBits = 8;
  localparam int CodeBits = DataBits + CheckBits;
  localparam int WeightThreeColumns = 56;

  typedef logic [CheckBits-1:0] column_t;

  // Column of codeword bit `position`: data bits 0 to 63 take the weight-3
  // bytes in ascending order, then 8'h1f rotated left by 0 to 7, and the check
  // bits take the unit columns.
  function automatic column_t column(int position);
    int n = 0;
    if (position >= DataBits) return column_t'(1 << (position - DataBits));
    if (position >= WeightThreeColumns) begin
      int k = position - WeightThreeColumns;
      return column_t'((8'h1f << k) | (8'h1f >> (8 - k)));
    end
    for (int value = 0; value < 256; value++) begin
      if ($countones(value) == 3) begin
        if (n == position) return column_t'(value);
        n++;
      end
    end
    return '0;
  endfunction

endpackage
