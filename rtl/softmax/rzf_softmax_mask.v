// Visible keys of one score row, three stages behind its command fields. Key
// j is visible when key_base + j < L_k and, with the causal mask on, when
// key_base + j <= row_pos + row + offset (offset signed).
module rzf_softmax_mask (
    input wire clk,
    input wire en,
    input wire [31:0] mask_len_k,
    input wire [31:0] mask_offset,
    input wire mask_causal,
    input wire [31:0] mask_key_base,
    input wire [31:0] mask_row_pos,
    input wire [3:0] mask_row,
    output wire [15:0] mask_visible
);

  localparam KEYS = 16;
  localparam POS_W = 32;
  localparam ROOM_W = POS_W + 3;
  localparam KEY_W = 4;
  localparam signed [ROOM_W-1:0] NEXT = 1;

  // Stage 1: row position and room before L_k
  reg [POS_W:0] mask_pos_s1;
  reg signed [ROOM_W-1:0] mask_len_room_s1;
  reg [POS_W-1:0] mask_key_base_s1;

  always @(posedge clk) begin
    if (en) begin
      mask_pos_s1 <= {1'b0, mask_row_pos} + {{(POS_W - 3) {1'b0}}, mask_row};
      mask_len_room_s1 <= $signed({3'b000, mask_len_k}) - $signed({3'b000, mask_key_base});
      mask_key_base_s1 <= mask_key_base;
    end
  end

  // Stage 2: first hidden position, key-length mask
  reg signed [ROOM_W-1:0] mask_limit_s2;
  reg [KEYS-1:0] mask_len_ok_s2;
  reg [POS_W-1:0] mask_key_base_s2;

  always @(posedge clk) begin
    if (en) begin
      mask_limit_s2 <= $signed(
          {2'b00, mask_pos_s1}
      ) + $signed(
          {{3{mask_offset[POS_W-1]}}, mask_offset}
      ) + NEXT;
      mask_len_ok_s2 <= keys_below(mask_len_room_s1);
      mask_key_base_s2 <= mask_key_base_s1;
    end
  end

  // Stage 3: causal mask
  wire signed [ROOM_W-1:0] mask_causal_room = mask_limit_s2 - $signed({3'b000, mask_key_base_s2});

  reg [KEYS-1:0] mask_visible_s3;

  always @(posedge clk) begin
    if (en) begin
      mask_visible_s3 <= mask_len_ok_s2 &
          (mask_causal ? keys_below(mask_causal_room) : {KEYS{1'b1}});
    end
  end

  assign mask_visible = mask_visible_s3;

  // Bit j set where j < room
  function [KEYS-1:0] keys_below;
    input signed [ROOM_W-1:0] room;
    integer key;
    begin
      keys_below = {KEYS{1'b0}};
      for (key = 0; key < KEYS; key = key + 1) begin
        if (room[ROOM_W-1]) begin
          keys_below[key] = 1'b0;
        end else if (room[ROOM_W-2:KEY_W+1] != 0) begin
          keys_below[key] = 1'b1;
        end else begin
          keys_below[key] = key[KEY_W:0] < room[KEY_W:0];
        end
      end
    end
  endfunction

endmodule
