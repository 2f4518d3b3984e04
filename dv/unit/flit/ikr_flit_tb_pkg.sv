// Reference arithmetic and TLP model for the flit unit testbench
package ikr_flit_tb_pkg;
  import ikr_pkg::*;

  typedef byte unsigned flit_bytes_t[FlitBytes];

  // ---------------------------------------------------------------------------
  // CRC-64, bit-serial
  // ---------------------------------------------------------------------------
  function automatic logic [63:0] reference_crc(const ref flit_bytes_t flit, input int count);
    logic [63:0] crc = '1;
    for (int i = 0; i < count; i++) begin
      for (int bit_index = 7; bit_index >= 0; bit_index--) begin
        if (crc[63] ^ flit[i][bit_index]) begin
          crc = (crc << 1) ^ 64'h42F0_E1EB_A9EA_3693;
        end else begin
          crc = crc << 1;
        end
      end
    end
    return crc;
  endfunction

  // ---------------------------------------------------------------------------
  // GF(2^8) by log and antilog tables, RS parity by polynomial division
  // ---------------------------------------------------------------------------
  class galois_field;
    static byte unsigned exp_table[512];
    static int log_table[256];
    static bit ready;

    static function void build();
      int value = 1;
      if (ready) return;
      for (int i = 0; i < 255; i++) begin
        exp_table[i] = byte'(value);
        log_table[value] = i;
        value = value << 1;
        if (value & 'h100) value = value ^ 'h11D;
      end
      for (int i = 255; i < 512; i++) exp_table[i] = exp_table[i-255];
      ready = 1;
    endfunction

    static function byte unsigned multiply(byte unsigned a, byte unsigned b);
      build();
      if (a == 0 || b == 0) return 0;
      return exp_table[log_table[a]+log_table[b]];
    endfunction
  endclass

  // Parity positions, higher degree first
  function automatic int parity_position(int codeword, int which);
    int positions[3][2] = '{'{252, 255}, '{250, 253}, '{251, 254}};
    return positions[codeword][which];
  endfunction

  function automatic void reference_parity(const ref flit_bytes_t flit,
                                           output byte unsigned parity[3][2]);
    for (int codeword = 0; codeword < 3; codeword++) begin
      byte unsigned high = 0;
      byte unsigned low = 0;
      for (int i = codeword; i < FlitFecOffset; i += 3) begin
        byte unsigned feedback = flit[i] ^ high;
        high = low ^ galois_field::multiply(feedback, 3);
        low  = galois_field::multiply(feedback, 2);
      end
      parity[codeword][0] = high;
      parity[codeword][1] = low;
    end
  endfunction

  // Complete flit: CRC and parity over bytes 0..241
  function automatic void reference_encode(ref flit_bytes_t flit, input bit fec_enable);
    logic [63:0] crc = reference_crc(flit, FlitCrcOffset);
    byte unsigned parity[3][2];
    for (int k = 0; k < 8; k++) flit[FlitCrcOffset+k] = crc[8*(7-k)+:8];
    reference_parity(flit, parity);
    for (int codeword = 0; codeword < 3; codeword++) begin
      for (int which = 0; which < 2; which++) begin
        flit[parity_position(codeword, which)] = fec_enable ? parity[codeword][which] : 8'h00;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Beats in flit byte order, byte 64b+m at bits 8m+7:8m of beat b
  // ---------------------------------------------------------------------------
  function automatic logic [BeatWidth-1:0] flit_beat(const ref flit_bytes_t flit, input int beat);
    logic [BeatWidth-1:0] data;
    for (int m = 0; m < BeatBytes; m++) data[8*m+:8] = flit[BeatBytes*beat+m];
    return data;
  endfunction

  function automatic void put_beat(ref flit_bytes_t flit, input logic [BeatWidth-1:0] data,
                                   input int beat);
    for (int m = 0; m < BeatBytes; m++) flit[BeatBytes*beat+m] = data[8*m+:8];
  endfunction

  // ---------------------------------------------------------------------------
  // TLPs
  // ---------------------------------------------------------------------------
  class tb_tlp;
    ikr_tlp_hdr_t header;
    byte unsigned payload[];
    byte unsigned wire_bytes[16];
    int header_dwords;

    function void randomize_tlp(int large_share);
      int pick = $urandom_range(99);
      int length;
      header = '0;
      header.ro = 1'($urandom);
      header.ido = 1'($urandom);
      header.ns = 1'($urandom);
      header.requester_id = 16'($urandom);
      header.completer_id = 16'($urandom);
      header.tag = 8'($urandom);
      header.first_be = 4'($urandom);
      header.last_be = 4'($urandom);
      header.status = ikr_cpl_status_e'(3'($urandom_range(1) ? 0 : 4));
      header.byte_count = 12'($urandom);
      header.lower_address = 7'($urandom);
      header.address = {($urandom_range(1) ? 32'h0 : 32'($urandom)), 32'($urandom)} & ~64'h3;
      length = $urandom_range(1, 128);
      if (pick < large_share) begin
        header.kind = KindMemWrite;
        length = 128;
      end else begin
        header.kind = ikr_tlp_kind_e'($urandom_range(5));
      end
      if (header.kind inside {KindCfgRead, KindCfgWrite}) begin
        header.address = {36'h0, 28'($urandom)} & ~64'h3;
        length = 1;
      end
      if (header.kind == KindMemRead) begin
        header.length = 10'(length);
        payload = new[0];
      end else if (ikr_kind_has_data(header.kind)) begin
        header.length = 10'(length);
        payload = new[4 * length];
        foreach (payload[i]) payload[i] = 8'($urandom);
      end else begin
        header.length = 10'($urandom_range(1, 1023));
        payload = new[0];
      end
      encode_wire();
    endfunction

    // Wire header from the specification tables
    function void encode_wire();
      logic [31:0] dword[4];
      logic [7:0] type_byte;
      bit wide = header.address[63:32] != 0;
      case (header.kind)
        KindMemRead: type_byte = wide ? 8'h02 : 8'h01;
        KindMemWrite: type_byte = wide ? 8'h42 : 8'h41;
        KindCfgRead: type_byte = 8'h04;
        KindCfgWrite: type_byte = 8'h44;
        KindCpl: type_byte = 8'h0A;
        default: type_byte = 8'h4A;
      endcase
      header_dwords = (type_byte == 8'h02 || type_byte == 8'h42) ? 4 : 3;
      foreach (dword[k]) dword[k] = 0;
      dword[0] = {type_byte, 5'b0, header.ido, header.ro, header.ns, 6'b0, header.length};
      if (header.kind inside {KindCpl, KindCplData}) begin
        dword[1] = {header.completer_id, 3'(header.status), 1'b0, header.byte_count};
        dword[2] = {header.requester_id, header.tag, 1'b0, header.lower_address};
      end else begin
        dword[1] = {header.requester_id, header.tag, header.last_be, header.first_be};
        if (header.kind inside {KindCfgRead, KindCfgWrite}) begin
          dword[2] = {
            header.address[27:20],
            header.address[19:15],
            header.address[14:12],
            4'b0,
            header.address[11:2],
            2'b0
          };
        end else if (wide) begin
          dword[2] = header.address[63:32];
          dword[3] = {header.address[31:2], 2'b0};
        end else begin
          dword[2] = {header.address[31:2], 2'b0};
        end
      end
      for (int k = 0; k < 4; k++) begin
        for (int b = 0; b < 4; b++) wire_bytes[4*k+b] = dword[k][8*(3-b)+:8];
      end
    endfunction

    function int beat_count();
      return (payload.size() + 63) / 64;
    endfunction
  endclass

  // Hex text to bytes
  function automatic void hex_to_bytes(string text, ref byte unsigned values[], input int count);
    values = new[count];
    for (int i = 0; i < count; i++) begin
      string pair = text.substr(2 * i, 2 * i + 1);
      values[i] = 8'(pair.atohex());
    end
  endfunction

endpackage
