// Lane test block bytes and their CRC-32
package ikr_lane_pkg;
  import ikr_pkg::*;

  localparam int unsigned LaneCrcWidth = 32;
  localparam int unsigned LaneCrcBytes = LaneCrcWidth / 8;
  localparam int unsigned LaneBlockTailBytes = LaneBytes - LaneCrcBytes;
  localparam int unsigned LaneBlockFieldWidth = 8 * LaneBlockFieldBytes;

  typedef logic [LaneCrcWidth-1:0] lane_crc_t;
  typedef logic [LaneWidth-1:0] lane_word_t;
  typedef logic [$clog2(LaneBlockCycles)-1:0] block_cycle_t;

  // ---------------------------------------------------------------------------
  // CRC-32/MPEG-2, byte 0 of the data at bits 7:0, each byte most significant bit first
  // ---------------------------------------------------------------------------
  // Synthesis keeps a serial chain as written, and the transmitter's missed 400 MHz that way. So
  // each CRC bit is one XOR tree over the bits that reach it, and the serial form only builds maps.
  function automatic lane_crc_t lane_crc_byte(lane_crc_t state, logic [7:0] data);
    lane_crc_t crc = state ^ {data, 24'h0};
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      crc = {crc[LaneCrcWidth-2:0], 1'b0} ^ (crc[LaneCrcWidth-1] ? LaneCrcPolynomial : '0);
    end
    return crc;
  endfunction

  function automatic lane_crc_t lane_crc_serial(lane_crc_t state, lane_word_t data,
                                                int unsigned data_bytes, int unsigned zero_bytes);
    lane_crc_t crc = state;
    for (int k = 0; k < int'(data_bytes); k++) begin
      crc = lane_crc_byte(crc, data[8*k+:8]);
    end
    for (int k = 0; k < int'(zero_bytes); k++) begin
      crc = lane_crc_byte(crc, 8'h00);
    end
    return crc;
  endfunction

  // Row r holds the data bits that reach CRC bit r from a zero register
  typedef logic [LaneCrcWidth-1:0][LaneWidth-1:0] lane_data_map_t;
  typedef logic [LaneCrcWidth-1:0][LaneCrcWidth-1:0] lane_state_map_t;

  function automatic lane_data_map_t lane_data_map(int unsigned data_bytes,
                                                   int unsigned zero_bytes);
    lane_data_map_t map = '0;
    for (int b = 0; b < 8 * int'(data_bytes); b++) begin
      lane_crc_t column = lane_crc_serial('0, lane_word_t'(1) << b, data_bytes, zero_bytes);
      for (int r = 0; r < LaneCrcWidth; r++) begin
        map[r][b] = column[r];
      end
    end
    return map;
  endfunction

  function automatic lane_state_map_t lane_state_map(int unsigned data_bytes);
    lane_state_map_t map = '0;
    for (int m = 0; m < LaneCrcWidth; m++) begin
      lane_crc_t column = lane_crc_serial(lane_crc_t'(1) << m, '0, data_bytes, 0);
      for (int r = 0; r < LaneCrcWidth; r++) begin
        map[r][m] = column[r];
      end
    end
    return map;
  endfunction

  localparam lane_data_map_t LaneWordDataMap = lane_data_map(LaneBytes, 0);
  localparam lane_state_map_t LaneWordStateMap = lane_state_map(LaneBytes);
  localparam lane_data_map_t LaneTailDataMap = lane_data_map(LaneBlockTailBytes, 0);
  localparam lane_state_map_t LaneTailStateMap = lane_state_map(LaneBlockTailBytes);
  localparam lane_data_map_t LaneFieldMap = lane_data_map(
      LaneBlockFieldBytes, LaneBlockCrcOffset - LaneBlockFieldBytes
  );
  // CRC of a block whose bytes 0 to 27 are all zero
  localparam lane_crc_t LaneZeroBlockCrc = lane_crc_serial(LaneCrcInit, '0, 0, LaneBlockCrcOffset);

  function automatic lane_crc_t lane_crc_word(lane_crc_t state, lane_word_t word);
    lane_crc_t crc;
    for (int r = 0; r < LaneCrcWidth; r++) begin
      crc[r] = ^(word & LaneWordDataMap[r]) ^ ^(state & LaneWordStateMap[r]);
    end
    return crc;
  endfunction

  // Last cycle of a block: bytes 24 to 27 only
  function automatic lane_crc_t lane_crc_tail(lane_crc_t state,
                                              logic [8*LaneBlockTailBytes-1:0] tail);
    lane_crc_t crc;
    for (int r = 0; r < LaneCrcWidth; r++) begin
      crc[r] = ^(tail & LaneTailDataMap[r][8*LaneBlockTailBytes-1:0])
          ^ ^(state & LaneTailStateMap[r]);
    end
    return crc;
  endfunction

  // ---------------------------------------------------------------------------
  // Block bytes
  // ---------------------------------------------------------------------------
  // Field bytes in lane order, byte 0 (kind) at bits 7:0
  function automatic logic [LaneBlockFieldWidth-1:0] lane_field_bytes(ikr_lane_block_t fields);
    logic [LaneBlockFieldWidth-1:0] packed_fields = fields;
    logic [LaneBlockFieldWidth-1:0] bytes;
    for (int k = 0; k < LaneBlockFieldBytes; k++) begin
      bytes[8*k+:8] = packed_fields[8*(LaneBlockFieldBytes-1-k)+:8];
    end
    return bytes;
  endfunction

  function automatic ikr_lane_block_t lane_fields_from_bytes(logic [LaneBlockFieldWidth-1:0] bytes);
    logic [LaneBlockFieldWidth-1:0] packed_fields;
    for (int k = 0; k < LaneBlockFieldBytes; k++) begin
      packed_fields[8*(LaneBlockFieldBytes-1-k)+:8] = bytes[8*k+:8];
    end
    return ikr_lane_block_t'(packed_fields);
  endfunction

  function automatic ikr_lane_block_t lane_block_for(ikr_lane_block_t fields, logic [7:0] lane);
    ikr_lane_block_t block = fields;
    block.lane = lane;
    return block;
  endfunction

  function automatic lane_word_t lane_first_word(ikr_lane_block_t fields);
    return lane_word_t'(lane_field_bytes(fields));
  endfunction

  // Bytes 6 to 27 are zero, so only the field bits vary
  function automatic lane_crc_t lane_block_crc(ikr_lane_block_t fields);
    logic [LaneBlockFieldWidth-1:0] bytes = lane_field_bytes(fields);
    lane_crc_t crc;
    for (int r = 0; r < LaneCrcWidth; r++) begin
      crc[r] = LaneZeroBlockCrc[r] ^ ^(bytes & LaneFieldMap[r][LaneBlockFieldWidth-1:0]);
    end
    return crc;
  endfunction

  // CRC bits 31:24 go out as byte 28
  function automatic logic [8*LaneCrcBytes-1:0] lane_crc_wire(lane_crc_t crc);
    logic [8*LaneCrcBytes-1:0] bytes;
    for (int k = 0; k < LaneCrcBytes; k++) begin
      bytes[8*k+:8] = crc[8*(LaneCrcBytes-1-k)+:8];
    end
    return bytes;
  endfunction

  function automatic lane_word_t lane_last_word(lane_crc_t crc);
    return {lane_crc_wire(crc), {8 * LaneBlockTailBytes{1'b0}}};
  endfunction

  function automatic logic lane_kind_known(logic [7:0] kind);
    return kind inside {LaneBlockLt0, LaneBlockLt1, LaneBlockLt2};
  endfunction

  // Cycles of one beat at a width
  function automatic int unsigned lane_beat_cycles(ikr_width_e width);
    unique case (width)
      WidthX4: return 2;
      WidthX2: return 4;
      default: return 1;
    endcase
  endfunction

endpackage
