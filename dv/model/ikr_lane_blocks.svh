// Lane test blocks: CRC-32/MPEG-2, bytes of a block and its check

class ikr_lane_blocks;
  static function bit [31:0] crc32(const ref bit [7:0] bytes[], input int unsigned count);
    bit [31:0] crc = LaneCrcInit;
    for (int unsigned i = 0; i < count; i++) begin
      crc ^= {bytes[i], 24'd0};
      repeat (8) crc = crc[31] ? (crc << 1) ^ LaneCrcPolynomial : crc << 1;
    end
    return crc;
  endfunction

  static function bit [31:0] block_crc(ikr_lane_block_t fields);
    bit [7:0] bytes[];
    bytes = new[LaneBlockCrcOffset];
    foreach (bytes[i]) bytes[i] = 8'd0;
    for (int i = 0; i < LaneBlockFieldBytes; i++) bytes[i] = fields[8*(LaneBlockFieldBytes-i)-1-:8];
    return crc32(bytes, LaneBlockCrcOffset);
  endfunction

  // Block byte k at bits 8k+7:8k
  static function bit [LaneBlockBytes*8-1:0] block_bytes(ikr_lane_block_t fields);
    bit [LaneBlockBytes*8-1:0] bytes = '0;
    bit [31:0] crc = block_crc(fields);
    for (int i = 0; i < LaneBlockFieldBytes; i++)
    bytes[8*i+:8] = fields[8*(LaneBlockFieldBytes-i)-1-:8];
    for (int i = 0; i < 4; i++) bytes[8*(LaneBlockCrcOffset+i)+:8] = crc[31-8*i-:8];
    return bytes;
  endfunction

  static function bit valid(bit [LaneBlockBytes*8-1:0] bytes, int unsigned lane,
                            output ikr_lane_block_t fields);
    bit [ 7:0] list[];
    bit [31:0] crc;
    for (int i = 0; i < LaneBlockFieldBytes; i++)
    fields[8*(LaneBlockFieldBytes-i)-1-:8] = bytes[8*i+:8];
    if (!(bytes[7:0] inside {LaneBlockLt0, LaneBlockLt1, LaneBlockLt2})) return 0;
    if (bytes[15:8] != 8'(lane)) return 0;
    list = new[LaneBlockCrcOffset];
    foreach (list[i]) list[i] = bytes[8*i+:8];
    for (int i = 0; i < 4; i++) crc[31-8*i-:8] = bytes[8*(LaneBlockCrcOffset+i)+:8];
    return crc == crc32(list, LaneBlockCrcOffset);
  endfunction

  // Bytes 6 to 27 and flag bits 7:1 of a good block are zero
  static function bit reserved_clear(bit [LaneBlockBytes*8-1:0] bytes);
    return bytes[8*LaneBlockCrcOffset-1:8*LaneBlockFieldBytes] == '0 &&
        bytes[8*LaneBlockFieldBytes-1:8*LaneBlockFieldBytes-7] == '0;
  endfunction

  // Some lane of the mask holds a good block in the first four cycles of a unit
  static function bit any_good(const ref bit [BeatWidth-1:0] cycles[$],
                               input ikr_lane_mask_t lanes);
    for (int lane = 0; lane < LaneCount; lane++) begin
      bit [LaneBlockBytes*8-1:0] bytes;
      ikr_lane_block_t fields;
      if (!lanes[lane]) continue;
      for (int c = 0; c < LaneBlockCycles; c++)
      bytes[LaneWidth*c+:LaneWidth] = cycles[c][LaneWidth*lane+:LaneWidth];
      if (valid(bytes, lane, fields)) return 1;
    end
    return 0;
  endfunction
endclass
