// Flit layer arithmetic: GF(2^8), RS(255,253) positions, CRC-64 and TLP header wire form
package ikr_flit_pkg;
  import ikr_pkg::*;

  localparam int unsigned DwordWidth = 32;
  localparam int unsigned BeatDwords = BeatBytes / 4;
  localparam int unsigned WideDwords = WideBytes / 4;
  localparam int unsigned RegionDwords = FlitTlpDwords;
  localparam int unsigned LastBeatDwords = RegionDwords - 3 * BeatDwords;
  localparam int unsigned CrcWidth = 64;
  localparam int unsigned CrcDataBytes = FlitCrcOffset;
  localparam int unsigned LastBeatCrcBytes = CrcDataBytes - 3 * BeatBytes;
  localparam int unsigned ControlWidth = 8 * FlitControlBytes;
  localparam int unsigned SyndromeWidth = 16 * FecCodewords;
  localparam int unsigned PayloadBeatsWidth = 7;
  localparam int unsigned HeaderDwords = 4;

  typedef logic [7:0] gf_t;
  typedef logic [DwordWidth-1:0] dword_t;
  typedef logic [CrcWidth-1:0] crc_t;

  // ---------------------------------------------------------------------------
  // GF(2^8) with polynomial 0x11D
  // ---------------------------------------------------------------------------
  function automatic gf_t gf_mul(gf_t a, gf_t b);
    gf_t product = '0;
    gf_t shifted = a;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      if (b[bit_index]) begin
        product ^= shifted;
      end
      shifted = {shifted[6:0], 1'b0} ^ (shifted[7] ? GfPolynomial[7:0] : 8'h00);
    end
    return product;
  endfunction

  function automatic gf_t gf_alpha_power(int unsigned exponent);
    gf_t value = 8'h01;
    for (int step = 0; step < int'(exponent % 255); step++) begin
      value = gf_mul(value, 8'h02);
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // RS(255,253) interleave: byte i is in codeword i mod 3 at degree (last - i) / 3
  // ---------------------------------------------------------------------------
  function automatic int unsigned rs_codeword(int unsigned position);
    return position % FecCodewords;
  endfunction

  function automatic int unsigned rs_degree(int unsigned position);
    int unsigned last;
    unique case (position % FecCodewords)
      0: last = 255;
      1: last = 253;
      default: last = 254;
    endcase
    return (last - position) / FecCodewords;
  endfunction

  // Parity position of codeword and degree (1 or 0)
  function automatic int unsigned rs_parity_position(int unsigned codeword, int unsigned degree);
    return FlitFecOffset + (codeword + 2) % FecCodewords + (degree == 0 ? FecCodewords : 0);
  endfunction

  // x^degree mod g(x) = high x + low, g(x) = x^2 + 3x + 2
  function automatic logic [15:0] rs_remainder(int unsigned degree);
    gf_t high = 8'h00;
    gf_t low = 8'h01;
    gf_t next_high;
    for (int step = 0; step < int'(degree); step++) begin
      next_high = gf_mul(high, 8'h03) ^ low;
      low = gf_mul(high, 8'h02);
      high = next_high;
    end
    return {high, low};
  endfunction

  // Constant tables by flit byte position
  typedef logic [FlitBytes-1:0][7:0] ikr_byte_table_t;

  function automatic ikr_byte_table_t rs_alpha_table();
    ikr_byte_table_t table_value;
    for (int position = 0; position < FlitBytes; position++) begin
      table_value[position] = gf_alpha_power(rs_degree(position));
    end
    return table_value;
  endfunction


  localparam ikr_byte_table_t RsAlphaTable = rs_alpha_table();

  // ---------------------------------------------------------------------------
  // Linear maps as constant row masks: output bit r is the XOR of the input bits set in row r.
  // Each row is a small constant, so synthesis builds one balanced XOR tree per output bit.
  // ---------------------------------------------------------------------------

  function automatic gf_t gf_times_alpha(gf_t value);
    return {value[6:0], 1'b0} ^ (value[7] ? GfPolynomial[7:0] : 8'h00);
  endfunction

  // x * (high x + low) mod g(x)
  function automatic logic [15:0] rs_remainder_times_x(logic [15:0] remainder);
    gf_t high = remainder[15:8];
    return {gf_times_alpha(high) ^ high ^ remainder[7:0], gf_times_alpha(high)};
  endfunction

  // Highest flit position of a codeword below first + count
  function automatic int rs_last_position(int unsigned codeword, int unsigned first,
                                          int unsigned count);
    int position = int'(first + count) - 1;
    while (position % FecCodewords != int'(codeword)) begin
      position--;
    end
    return position;
  endfunction

  // Parity bit out_bit (codeword c high byte at 16c+8.., low byte at 16c..) from flit bytes
  // [first, first + count) held as data byte k at [8k+7:8k]. The walk goes down in position, so
  // each step raises the degree by one.
  function automatic logic [BeatWidth-1:0] rs_parity_row(int unsigned out_bit, int unsigned first,
                                                         int unsigned count);
    logic [BeatWidth-1:0] mask = '0;
    int unsigned codeword = out_bit / 16;
    int position = rs_last_position(codeword, first, count);
    logic [15:0] remainder = rs_remainder(rs_degree(position));
    gf_t multiple;
    while (position >= int'(first)) begin
      multiple = (out_bit % 16 >= 8) ? remainder[15:8] : remainder[7:0];
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        mask[8*(position-int'(first))+bit_index] = multiple[out_bit%8];
        multiple = gf_times_alpha(multiple);
      end
      remainder = rs_remainder_times_x(remainder);
      position -= FecCodewords;
    end
    return mask;
  endfunction

  // Syndrome bit out_bit (codeword c S1 at 16c+8.., S0 at 16c..) from one beat at flit byte first
  function automatic logic [BeatWidth-1:0] rs_syndrome_row(int unsigned out_bit,
                                                           int unsigned first);
    logic [BeatWidth-1:0] mask = '0;
    int unsigned codeword = out_bit / 16;
    int position = rs_last_position(codeword, first, BeatBytes);
    gf_t weight = gf_alpha_power(rs_degree(position));
    gf_t multiple;
    while (position >= int'(first)) begin
      multiple = (out_bit % 16 >= 8) ? weight : 8'h01;
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        mask[8*(position-int'(first))+bit_index] = multiple[out_bit%8];
        multiple = gf_times_alpha(multiple);
      end
      weight = gf_times_alpha(weight);
      position -= FecCodewords;
    end
    return mask;
  endfunction

  // ---------------------------------------------------------------------------
  // CRC-64 over byte_count bytes from data[7:0] up, each byte most significant bit first
  // ---------------------------------------------------------------------------
  function automatic crc_t crc64_shift(crc_t state);
    return {state[CrcWidth-2:0], 1'b0} ^ (state[CrcWidth-1] ? CrcPolynomial : '0);
  endfunction

  // Data part from a zero register: the bit fed k bits before the end adds shift^k(polynomial)
  function automatic logic [FlitWidth-1:0] crc64_data_row(logic [$clog2(CrcWidth)-1:0] row,
                                                          int unsigned byte_count);
    logic [FlitWidth-1:0] mask = '0;
    crc_t column = CrcPolynomial;
    for (int k = 0; k < 8 * int'(byte_count); k++) begin
      mask[8*(int'(byte_count)-1-k/8)+k%8] = column[row];
      column = crc64_shift(column);
    end
    return mask;
  endfunction

  // Register part: bit m of the starting value ends as shift^(n-63+m) of bit 63, n the bit count
  function automatic crc_t crc64_state_row(logic [$clog2(CrcWidth)-1:0] row,
                                           int unsigned byte_count);
    crc_t mask = '0;
    crc_t column = crc_t'(1) << (CrcWidth - 1);
    int   first = 8 * int'(byte_count) - (CrcWidth - 1);
    for (int k = 0; k <= 8 * int'(byte_count); k++) begin
      if (k >= first) begin
        mask[k-first] = column[row];
      end
      column = crc64_shift(column);
    end
    return mask;
  endfunction

  function automatic crc_t crc64_shift_bytes(crc_t state, int unsigned byte_count);
    crc_t value = state;
    for (int k = 0; k < 8 * int'(byte_count); k++) begin
      value = crc64_shift(value);
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // A DW slot of the TLP region holds flit byte 4k at [7:0], while wire DWs are big-endian
  // ---------------------------------------------------------------------------
  function automatic dword_t swap_bytes(dword_t value);
    return {value[7:0], value[15:8], value[23:16], value[31:24]};
  endfunction

  function automatic logic [47:0] swap_control(logic [47:0] value);
    logic [47:0] swapped;
    for (int k = 0; k < FlitControlBytes; k++) begin
      swapped[8*k+:8] = value[8*(FlitControlBytes-1-k)+:8];
    end
    return swapped;
  endfunction


  // ---------------------------------------------------------------------------
  // TLP header wire form
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [HeaderDwords-1:0][DwordWidth-1:0] dwords;  // DW k at [k], big-endian value
    logic four_dwords;
  } ikr_wire_header_t;

  // Only the kind and the upper address bits choose the type
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [7:0] tlp_type_byte(ikr_tlp_hdr_t header);
    logic wide_address = (header.address[AddrWidth-1:32] != '0);
    unique case (header.kind)
      KindMemRead: return wide_address ? TlpMrd64 : TlpMrd32;
      KindMemWrite: return wide_address ? TlpMwr64 : TlpMwr32;
      KindCfgRead: return TlpCfgRd;
      KindCfgWrite: return TlpCfgWr;
      KindCpl: return TlpCpl;
      default: return TlpCplD;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic ikr_wire_header_t tlp_wire_header(ikr_tlp_hdr_t header);
    ikr_wire_header_t wire_form;
    logic [7:0] type_byte = tlp_type_byte(header);
    wire_form.dwords = '0;
    wire_form.four_dwords = (type_byte == TlpMrd64) || (type_byte == TlpMwr64);
    wire_form.dwords[0] = {type_byte, 5'b0, header.ido, header.ro, header.ns, 6'b0, header.length};

    if (header.kind inside {KindCpl, KindCplData}) begin
      wire_form.dwords[1] = {header.completer_id, header.status, 1'b0, header.byte_count};
      wire_form.dwords[2] = {header.requester_id, header.tag, 1'b0, header.lower_address};
    end else begin
      wire_form.dwords[1] = {header.requester_id, header.tag, header.last_be, header.first_be};
      if (header.kind inside {KindCfgRead, KindCfgWrite}) begin
        wire_form.dwords[2] = {header.address[27:12], 4'b0, header.address[11:2], 2'b00};
      end else if (wire_form.four_dwords) begin
        wire_form.dwords[2] = header.address[63:32];
        wire_form.dwords[3] = {header.address[31:2], 2'b00};
      end else begin
        wire_form.dwords[2] = {header.address[31:2], 2'b00};
      end
    end
    return wire_form;
  endfunction

  // Payload beats of 64 bytes, length 0 encoding 1024 DW
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PayloadBeatsWidth-1:0] tlp_payload_beats(ikr_tlp_hdr_t header);
    logic [LengthWidth:0] length = {header.length == '0, header.length};
    if (!ikr_kind_has_data(header.kind)) begin
      return '0;
    end
    return PayloadBeatsWidth'((length + (LengthWidth + 1)'(BeatDwords - 1)) >> $clog2(BeatDwords));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Receive delineation
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic known;
    logic four_dwords;
    logic has_payload;
  } ikr_type_info_t;

  function automatic ikr_type_info_t tlp_type_info(logic [7:0] type_byte);
    ikr_type_info_t info;
    info.known = type_byte inside {TlpMrd32, TlpMrd64, TlpCfgRd, TlpCpl, TlpMwr32, TlpMwr64,
                                   TlpCfgWr, TlpCplD};
    info.four_dwords = (type_byte == TlpMrd64) || (type_byte == TlpMwr64);
    info.has_payload = type_byte[6];
    return info;
  endfunction

endpackage
