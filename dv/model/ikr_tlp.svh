// TLP transaction: decoded fields, payload and wire form

typedef bit [7:0] ikr_bytes_t[$];

class ikr_tlp;
  localparam int unsigned DwordBytes = 4;
  localparam int unsigned MaxPayloadDwords = MaxPayloadBytes / DwordBytes;

  rand ikr_tlp_kind_e kind;
  rand bit ro;
  rand bit ido;
  rand bit ns;
  rand bit [LengthWidth-1:0] length;
  rand bit [IdWidth-1:0] requester_id;
  rand bit [TagWidth-1:0] tag;
  rand bit [AddrWidth-1:0] address;
  rand bit [3:0] first_be;
  rand bit [3:0] last_be;
  bit [IdWidth-1:0] completer_id;
  ikr_cpl_status_e status;
  bit [ByteCountWidth-1:0] byte_count;
  bit [6:0] lower_address;
  bit [7:0] payload[$];

  // Wire type byte forced by a misbehaving sender, zero when unused
  bit [7:0] raw_type;

  // Partner's send order. A TLP still queued in a requester sorts after every sent one, so a
  // write made in the cycles before the partner takes it never counts as ahead of a read.
  localparam int unsigned NotSent = 32'hFFFF_FFFF;
  int unsigned serial = NotSent;

  constraint c_length {
    length inside {[1 : MaxPayloadDwords]};
    kind inside {KindCfgRead, KindCfgWrite} -> length == 1;
    length == 1 -> last_be == 0;
    length > 1 -> last_be != 0;
    first_be != 0;
  }

  function void post_randomize();
    fill_payload();
  endfunction

  function void fill_payload();
    payload.delete();
    if (ikr_kind_has_data(kind))
      for (int i = 0; i < DwordBytes * int'(length); i++) payload.push_back(8'($urandom));
  endfunction

  function bit has_data();
    return ikr_kind_has_data(kind);
  endfunction

  function ikr_class_e tlp_class();
    return ikr_kind_class(kind);
  endfunction

  function bit four_dword_header();
    return kind inside {KindMemRead, KindMemWrite} && address[63:32] != 0;
  endfunction

  function int unsigned header_bytes();
    return four_dword_header() ? 16 : 12;
  endfunction

  function int unsigned payload_dwords();
    return has_data() ? (length == 0 ? 1024 : int'(length)) : 0;
  endfunction

  function int unsigned wire_bytes();
    return header_bytes() + DwordBytes * payload_dwords();
  endfunction

  // Data credit units
  function int unsigned data_units();
    return (DwordBytes * payload_dwords() + CreditUnitBytes - 1) / CreditUnitBytes;
  endfunction

  function bit [7:0] type_byte();
    if (raw_type != 0) return raw_type;
    unique case (kind)
      KindMemRead: return four_dword_header() ? TlpMrd64 : TlpMrd32;
      KindMemWrite: return four_dword_header() ? TlpMwr64 : TlpMwr32;
      KindCfgRead: return TlpCfgRd;
      KindCfgWrite: return TlpCfgWr;
      KindCpl: return TlpCpl;
      default: return TlpCplD;
    endcase
  endfunction

  static function bit header_size_of(bit [7:0] type_value, output int unsigned bytes,
                                     output ikr_tlp_kind_e kind);
    bytes = 12;
    unique case (type_value)
      TlpMrd32: kind = KindMemRead;
      TlpMrd64: begin
        kind  = KindMemRead;
        bytes = 16;
      end
      TlpMwr32: kind = KindMemWrite;
      TlpMwr64: begin
        kind  = KindMemWrite;
        bytes = 16;
      end
      TlpCfgRd: kind = KindCfgRead;
      TlpCfgWr: kind = KindCfgWrite;
      TlpCpl:   kind = KindCpl;
      TlpCplD:  kind = KindCplData;
      default:  return 1'b0;
    endcase
    return 1'b1;
  endfunction

  function void push_dword(ref ikr_bytes_t bytes, input bit [31:0] value);
    for (int i = 0; i < DwordBytes; i++) bytes.push_back(value[31-8*i-:8]);
  endfunction

  // Wire form: header DWs big-endian, then payload
  function ikr_bytes_t to_bytes();
    ikr_bytes_t bytes;
    bit [31:0] dword;
    dword = {type_byte(), 5'd0, ido, ro, ns, 6'd0, length};
    push_dword(bytes, dword);
    if (kind inside {KindCpl, KindCplData}) begin
      push_dword(bytes, {completer_id, 3'(status), 1'b0, byte_count});
      push_dword(bytes, {requester_id, tag, 1'b0, lower_address});
    end else begin
      push_dword(bytes, {requester_id, tag, last_be, first_be});
      if (kind inside {KindCfgRead, KindCfgWrite})
        push_dword(bytes, {address[27:12], 4'd0, address[11:2], 2'b00});
      else if (four_dword_header()) begin
        push_dword(bytes, address[63:32]);
        push_dword(bytes, {address[31:2], 2'b00});
      end else push_dword(bytes, {address[31:2], 2'b00});
    end
    foreach (payload[i]) bytes.push_back(payload[i]);
    for (int i = payload.size(); i < DwordBytes * payload_dwords(); i++) bytes.push_back(8'd0);
    return bytes;
  endfunction

  // Parse one TLP at offset; returns 0 when the type is unknown
  static function bit parse(const ref ikr_bytes_t bytes, input int offset, output ikr_tlp tlp,
                            output int unsigned consumed);
    bit [31:0] dword[4];
    int unsigned header;
    ikr_tlp_kind_e kind;
    tlp = null;
    consumed = 0;
    if (!header_size_of(bytes[offset], header, kind)) return 1'b0;
    for (int d = 0; d < 4; d++)
    for (int i = 0; i < DwordBytes; i++)
    dword[d] = {dword[d][23:0], (d * 4 + i < int'(header)) ? bytes[offset+d*4+i] : 8'd0};
    tlp = new();
    tlp.kind = kind;
    tlp.raw_type = 0;
    tlp.ido = dword[0][18];
    tlp.ro = dword[0][17];
    tlp.ns = dword[0][16];
    tlp.length = dword[0][9:0];
    if (kind inside {KindCpl, KindCplData}) begin
      tlp.completer_id = dword[1][31:16];
      tlp.status = ikr_cpl_status_e'(dword[1][15:13]);
      tlp.byte_count = dword[1][11:0];
      tlp.requester_id = dword[2][31:16];
      tlp.tag = dword[2][15:8];
      tlp.lower_address = dword[2][6:0];
    end else begin
      tlp.requester_id = dword[1][31:16];
      tlp.tag = dword[1][15:8];
      tlp.last_be = dword[1][7:4];
      tlp.first_be = dword[1][3:0];
      if (kind inside {KindCfgRead, KindCfgWrite})
        tlp.address = {36'd0, dword[2][31:16], dword[2][11:2], 2'b00};
      else if (header == 16) tlp.address = {dword[2], dword[3][31:2], 2'b00};
      else tlp.address = {32'd0, dword[2][31:2], 2'b00};
    end
    consumed = header + DwordBytes * tlp.payload_dwords();
    for (int i = int'(header); i < int'(consumed); i++) tlp.payload.push_back(bytes[offset+i]);
    return 1'b1;
  endfunction

  // Header-only wire bytes, zero-padded to 16, as the error log holds them
  function bit [HeaderWidth-1:0] header_log();
    ikr_bytes_t bytes;
    bit [HeaderWidth-1:0] value;
    bytes = to_bytes();
    for (int i = 0; i < HeaderBytes; i++)
    value = {value[HeaderWidth-9:0], (i < int'(header_bytes())) ? bytes[i] : 8'd0};
    return value;
  endfunction

  function ikr_tlp copy();
    ikr_tlp other = new();
    other.kind = kind;
    other.ro = ro;
    other.ido = ido;
    other.ns = ns;
    other.length = length;
    other.requester_id = requester_id;
    other.tag = tag;
    other.address = address;
    other.first_be = first_be;
    other.last_be = last_be;
    other.completer_id = completer_id;
    other.status = status;
    other.byte_count = byte_count;
    other.lower_address = lower_address;
    other.payload = payload;
    other.raw_type = raw_type;
    other.serial = serial;
    return other;
  endfunction

  function string describe();
    return $sformatf(
        "%s len=%0d req=%04h tag=%02h addr=%016h be=%h/%h cpl=%04h st=%0d bc=%0d la=%02h%s%s",
        kind.name(),
        length,
        requester_id,
        tag,
        address,
        last_be,
        first_be,
        completer_id,
        status,
        byte_count,
        lower_address,
        ro ? " RO" : "",
        ido ? " IDO" : ""
    );
  endfunction
endclass
