// Four transpose buffers of eight 64-bit banks each. A write stores eight
// 64-bit units, one per bank, each at its own address. A read returns one
// output beat from all eight banks at one address, rotated into beat order.
// Units are skewed across the banks by the writer, so that the units of one
// O word and the pieces of one beat always sit in eight different banks.
module rzf_norm_buffer (
    input wire clk,
    input wire buf_wr_en,
    input wire [1:0] buf_wr_sel,
    input wire [2:0] buf_wr_rot,
    input wire [8*5-1:0] buf_wr_addr,
    input wire [8*64-1:0] buf_wr_data,
    input wire buf_rd_en,
    input wire [1:0] buf_rd_sel,
    input wire [4:0] buf_rd_addr,
    input wire [2:0] buf_rd_rot,
    output wire [8*64-1:0] buf_rd_data
);

  localparam BUFFERS = 4;
  localparam BANKS = 8;
  localparam BANK_W = 64;
  localparam ADDR_W = 5;
  localparam DEPTH = 32;
  localparam ROT_W = 3;

  // Unit u goes to bank (u + rot) mod 8
  reg [BANKS*ADDR_W-1:0] buf_bank_addr;
  reg [BANKS*BANK_W-1:0] buf_bank_data;
  integer bank;

  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      buf_bank_addr[ADDR_W*bank+:ADDR_W] =
          buf_wr_addr[ADDR_W*unit_of(bank[ROT_W-1:0], buf_wr_rot)+:ADDR_W];
      buf_bank_data[BANK_W*bank+:BANK_W] =
          buf_wr_data[BANK_W*unit_of(bank[ROT_W-1:0], buf_wr_rot)+:BANK_W];
    end
  end

  // The read side remembers which buffer and rotation its data belongs to
  reg [1:0] buf_rd_sel_q;
  reg [ROT_W-1:0] buf_rd_rot_q;

  always @(posedge clk) begin
    if (buf_rd_en) begin
      buf_rd_sel_q <= buf_rd_sel;
      buf_rd_rot_q <= buf_rd_rot;
    end
  end

  wire [BANKS*BANK_W-1:0] buf_bank_out[0:BUFFERS-1];

  genvar buffer;
  genvar ram;
  generate
    for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin : g_buffer
      wire buf_write = buf_wr_en && buf_wr_sel == buffer;
      wire buf_read = buf_rd_en && buf_rd_sel == buffer;

      for (ram = 0; ram < BANKS; ram = ram + 1) begin : g_bank
        rzf_sram_1p #(
            .DEPTH(DEPTH),
            .WIDTH(BANK_W)
        ) u_bank (
            .clk  (clk),
            .ce   (buf_write | buf_read),
            .we   (buf_write),
            .addr (buf_write ? buf_bank_addr[ADDR_W*ram+:ADDR_W] : buf_rd_addr),
            .wdata(buf_bank_data[BANK_W*ram+:BANK_W]),
            .rdata(buf_bank_out[buffer][BANK_W*ram+:BANK_W])
        );
      end
    end
  endgenerate

  // Beat piece q comes from bank (q + rot) mod 8
  reg [BANKS*BANK_W-1:0] buf_beat;
  integer piece;

  always @(*) begin
    for (piece = 0; piece < BANKS; piece = piece + 1) begin
      buf_beat[BANK_W*piece+:BANK_W] =
          buf_bank_out[buf_rd_sel_q][BANK_W*bank_of(piece[ROT_W-1:0], buf_rd_rot_q)+:BANK_W];
    end
  end

  assign buf_rd_data = buf_beat;

  function [ROT_W-1:0] unit_of;
    input [ROT_W-1:0] bank_index;
    input [ROT_W-1:0] rot;
    begin
      unit_of = bank_index - rot;
    end
  endfunction

  function [ROT_W-1:0] bank_of;
    input [ROT_W-1:0] piece_index;
    input [ROT_W-1:0] rot;
    begin
      bank_of = piece_index + rot;
    end
  endfunction

endmodule
