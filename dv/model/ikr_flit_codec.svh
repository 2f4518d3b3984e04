// Flit CRC-64, Reed-Solomon parity and correction, PIPE striping

typedef bit [7:0] ikr_flit_t[FlitBytes];

typedef enum int {
  CodewordClean     = 0,
  CodewordCorrected = 1,
  CodewordDetected  = 2
} ikr_codeword_status_e;

class ikr_flit_codec;
  localparam bit [7:0] AlphaPlusOne = 8'd3;
  localparam int unsigned CodedBytes = FlitFecOffset;
  localparam int unsigned StripeBits = LaneWidth;
  localparam ikr_nak_kind_e NakRepeat = ikr_nak_kind_e'(2'd3);  // repeat NAK of E

  static bit [7:0] gf_exp[512];
  static bit [7:0] gf_log[256];
  static bit [63:0] crc_table[256];
  static bit tables_ready;

  // Parity positions per codeword, higher degree first
  static function int parity_high(int codeword);
    return FlitFecOffset + ((codeword + 2) % 3);
  endfunction

  static function int parity_low(int codeword);
    return parity_high(codeword) + FecCodewords;
  endfunction

  static function int data_count(int codeword);
    return (CodedBytes - codeword + FecCodewords - 1) / FecCodewords;
  endfunction

  static function void build_tables();
    bit [ 8:0] value;
    bit [63:0] crc;
    if (tables_ready) return;

    // GF(2^8) exponent and logarithm
    value = 9'd1;
    for (int i = 0; i < 255; i++) begin
      gf_exp[i] = value[7:0];
      gf_exp[i+255] = value[7:0];
      gf_log[value[7:0]] = 8'(i);
      value = value << 1;
      if (value[8]) value ^= GfPolynomial;
    end
    gf_exp[510] = gf_exp[0];
    gf_exp[511] = gf_exp[1];

    // CRC-64 byte table
    for (int b = 0; b < 256; b++) begin
      crc = 64'(b) << 56;
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        if (crc[63]) crc = (crc << 1) ^ CrcPolynomial;
        else crc = crc << 1;
      end
      crc_table[b] = crc;
    end
    tables_ready = 1'b1;
  endfunction

  static function bit [7:0] gf_mul(bit [7:0] a, bit [7:0] b);
    if (a == 0 || b == 0) return 8'd0;
    return gf_exp[int'(gf_log[a])+int'(gf_log[b])];
  endfunction

  static function bit [7:0] gf_div(bit [7:0] a, bit [7:0] b);
    if (a == 0) return 8'd0;
    return gf_exp[int'(gf_log[a])+255-int'(gf_log[b])];
  endfunction

  static function bit [7:0] gf_pow_alpha(int degree);
    return gf_exp[degree%255];
  endfunction

  static function bit [63:0] crc64(const ref ikr_flit_t flit);
    bit [63:0] crc;
    build_tables();
    crc = CrcInit;
    for (int i = 0; i < FlitCrcOffset; i++) crc = (crc << 8) ^ crc_table[crc[63:56]^flit[i]];
    return crc;
  endfunction

  static function bit [63:0] stored_crc(const ref ikr_flit_t flit);
    bit [63:0] crc;
    for (int i = 0; i < FlitCrcBytes; i++) crc = {crc[55:0], flit[FlitCrcOffset+i]};
    return crc;
  endfunction

  // Syndromes of one codeword: S0 = c(1), S1 = c(alpha)
  static function void syndromes(const ref ikr_flit_t flit, input int codeword, output bit [7:0] s0,
                                 output bit [7:0] s1);
    int degree;
    degree = data_count(codeword) + 1;
    s0 = 0;
    s1 = 0;
    for (int i = codeword; i < CodedBytes; i += FecCodewords) begin
      s0 ^= flit[i];
      s1 ^= gf_mul(flit[i], gf_pow_alpha(degree));
      degree--;
    end
    s0 ^= flit[parity_high(codeword)] ^ flit[parity_low(codeword)];
    s1 ^= gf_mul(flit[parity_high(codeword)], gf_pow_alpha(1)) ^ flit[parity_low(codeword)];
  endfunction

  // CRC, then FEC parity, or zero parity without FEC
  static function void encode(ref ikr_flit_t flit, input bit fec_enable);
    bit [63:0] crc;
    bit [ 7:0] s0;
    bit [ 7:0] s1;
    bit [ 7:0] high;
    crc = crc64(flit);
    for (int i = 0; i < FlitCrcBytes; i++) flit[FlitCrcOffset+i] = crc[63-8*i-:8];
    for (int codeword = 0; codeword < FecCodewords; codeword++) begin
      flit[parity_high(codeword)] = 8'd0;
      flit[parity_low(codeword)]  = 8'd0;
      if (fec_enable) begin
        syndromes(flit, codeword, s0, s1);
        high = gf_div(s0 ^ s1, AlphaPlusOne);
        flit[parity_high(codeword)] = high;
        flit[parity_low(codeword)] = s0 ^ high;
      end
    end
  endfunction

  // Single-symbol correction per codeword, then the CRC check
  static function bit decode(ref ikr_flit_t flit, input bit fec_enable,
                             output ikr_codeword_status_e status[FecCodewords]);
    bit [7:0] s0;
    bit [7:0] s1;
    int n;
    int degree;
    int index;
    build_tables();
    for (int codeword = 0; codeword < FecCodewords; codeword++) begin
      status[codeword] = CodewordClean;
      if (!fec_enable) continue;
      syndromes(flit, codeword, s0, s1);
      if (s0 == 0 && s1 == 0) continue;
      status[codeword] = CodewordDetected;
      if (s0 == 0 || s1 == 0) continue;
      n = data_count(codeword) + 2;
      degree = (int'(gf_log[s1]) - int'(gf_log[s0]) + 255) % 255;
      if (degree >= n) continue;
      if (degree == 1) index = parity_high(codeword);
      else if (degree == 0) index = parity_low(codeword);
      else index = codeword + FecCodewords * (n - 1 - degree);
      flit[index] ^= s0;
      status[codeword] = CodewordCorrected;
    end
    return crc64(flit) == stored_crc(flit);
  endfunction

  // PIPE beat: lane L at data[64L+63:64L], its byte j is flit byte 64b+8j+L
  static function bit [BeatWidth-1:0] stripe(const ref ikr_flit_t flit, input int beat);
    bit [BeatWidth-1:0] data;
    for (int k = 0; k < BeatBytes; k++)
    data[StripeBits*(k%LaneCount)+8*(k/LaneCount)+:8] = flit[BeatBytes*beat+k];
    return data;
  endfunction

  static function void unstripe(ref ikr_flit_t flit, input int beat,
                                input bit [BeatWidth-1:0] data);
    for (int k = 0; k < BeatBytes; k++)
    flit[BeatBytes*beat+k] = data[StripeBits*(k%LaneCount)+8*(k/LaneCount)+:8];
  endfunction

  // Link control, byte 236 holds bits 47:40
  static function ikr_link_control_t get_control(const ref ikr_flit_t flit);
    bit [8*FlitControlBytes-1:0] value;
    for (int i = 0; i < FlitControlBytes; i++) value = {value[39:0], flit[FlitControlOffset+i]};
    return ikr_link_control_t'(value);
  endfunction

  static function void put_control(ref ikr_flit_t flit, input ikr_link_control_t control);
    bit [8*FlitControlBytes-1:0] value;
    value = control;
    for (int i = 0; i < FlitControlBytes; i++) flit[FlitControlOffset+i] = value[47-8*i-:8];
  endfunction
endclass
