// Memory contents and fault ranges shared by the read DMA testbench and its slave model
package rdma_tb_pkg;

  localparam longint unsigned AddrMask = 64'hFF_FFFF_FFFF;

  // Element at an even byte address: a hash of the address with the top
  // exponent bit cleared, so no element is Inf or NaN unless poisoned
  localparam int Poisons = 8;
  longint unsigned poison_addr[Poisons];
  logic [15:0] poison_value[Poisons];

  // Response errors by address range, and ranges no beat may touch
  localparam int Ranges = 4;
  longint unsigned slverr_lo = 0;
  longint unsigned slverr_hi = 0;
  longint unsigned decerr_lo = 0;
  longint unsigned decerr_hi = 0;
  longint unsigned forbid_lo[Ranges];
  longint unsigned forbid_hi[Ranges];

  function automatic void clear_faults();
    for (int i = 0; i < Poisons; i++) begin
      poison_addr[i]  = 64'hFFFF_FFFF_FFFF_FFFF;
      poison_value[i] = 16'h0;
    end
    for (int i = 0; i < Ranges; i++) begin
      forbid_lo[i] = 0;
      forbid_hi[i] = 0;
    end
    slverr_lo = 0;
    slverr_hi = 0;
    decerr_lo = 0;
    decerr_hi = 0;
  endfunction

  function automatic logic [15:0] mem_elem(longint unsigned addr);
    logic [31:0] x;
    for (int i = 0; i < Poisons; i++) begin
      if (poison_addr[i] == (addr & AddrMask)) return poison_value[i];
    end
    x = 32'(addr >> 1) ^ 32'(addr >> 33);
    x = x * 32'h9E37_79B1;
    x = x ^ (x >> 15);
    x = x * 32'h85EB_CA6B;
    x = x ^ (x >> 13);
    return x[15:0] & 16'hBFFF;
  endfunction

  function automatic logic [511:0] mem_beat(longint unsigned addr);
    logic [511:0] beat;
    for (int k = 0; k < 32; k++) beat[16*k+:16] = mem_elem(addr + 2 * k);
    return beat;
  endfunction

  function automatic logic [1:0] mem_resp(longint unsigned addr);
    if (addr >= slverr_lo && addr < slverr_hi) return 2'b10;
    if (addr >= decerr_lo && addr < decerr_hi) return 2'b11;
    return 2'b00;
  endfunction

  function automatic bit mem_forbidden(longint unsigned addr);
    for (int i = 0; i < Ranges; i++) begin
      if (addr >= forbid_lo[i] && addr < forbid_hi[i]) return 1;
    end
    return 0;
  endfunction

endpackage
