// Shared primitive constants

// Each including module uses only some of these.
/* verilator lint_off UNUSEDPARAM */

// SECDED(72,64) codeword
localparam SECDED_DATA_BITS = 64;
localparam SECDED_CHECK_BITS = 8;
localparam SECDED_CODE_BITS = SECDED_DATA_BITS + SECDED_CHECK_BITS;

// Hsiao parity-check rows, one 64-bit data mask per check bit (row 0 in the
// low word). Data bits 0 to 55 take the 56 weight-3 bytes in ascending order
// (8'h07, 8'h0b, 8'h0d, ...) as their columns, data bit 56+k takes 8'h1f
// rotated left by k, and check bit j has the unit column 1 << j. Every row
// holds 26 data bits.
localparam [SECDED_CHECK_BITS*SECDED_DATA_BITS-1:0] SECDED_ROW_MASKS = {
  64'hf8fffff800000000,
  64'h7cfc0007fff00000,
  64'h3e83e007c00ffc00,
  64'h1f421e043c0f03f0,
  64'h8f2111c22388e38e,
  64'hc710893112649a6d,
  64'he30844a88952555b,
  64'hf104225844b12cb7
};

// Interleaved 256-bit scratchpad word
localparam ECC_CODEWORDS = 4;
localparam ECC_DATA_BITS = ECC_CODEWORDS * SECDED_DATA_BITS;
localparam ECC_CHECK_BITS = ECC_CODEWORDS * SECDED_CHECK_BITS;
localparam ECC_STORED_BITS = ECC_DATA_BITS + ECC_CHECK_BITS;

// Address-qualified check bits: the column of address bit k in codeword c
// is byte 11c + k, lowest byte first. Every column has even weight, so a
// syndrome made of them never equals a stored column and is never corrected.
// The codewords take different columns, chosen so that every difference of
// one to four address bits is non-zero in all four codewords and every
// other difference in at least three.
localparam ECC_ADDR_BITS = 11;
localparam [ECC_CODEWORDS*ECC_ADDR_BITS*SECDED_CHECK_BITS-1:0] ECC_ADDR_COLUMNS = {
  8'h81, 8'h90, 8'h88, 8'h7b, 8'hb7, 8'h84, 8'h82, 8'ha0, 8'hed, 8'hc0, 8'h47,
  8'h88, 8'hb7, 8'hed, 8'h90, 8'ha0, 8'h84, 8'hc0, 8'h82, 8'h47, 8'h7b, 8'h81,
  8'h90, 8'hed, 8'h7b, 8'h82, 8'h84, 8'hb7, 8'h47, 8'hc0, 8'h88, 8'ha0, 8'h81,
  8'hc0, 8'ha0, 8'h90, 8'h88, 8'h84, 8'h82, 8'h81, 8'h47, 8'h7b, 8'hed, 8'hb7
};

// ECC bank
localparam ECC_BANK_DEPTH = 256;
localparam ECC_BANK_ADDR_BITS = 8;
localparam ECC_BANK_LATENCY = 2;

// RAM macros and the flop limit for everything else
localparam SRAM_MACRO_DEPTH = 256;
localparam SRAM_MACRO_WIDE_BITS = 256;
localparam SRAM_MACRO_NARROW_BITS = 32;
localparam SRAM_FLOP_MAX_BITS = 4096;
/* verilator lint_on UNUSEDPARAM */
