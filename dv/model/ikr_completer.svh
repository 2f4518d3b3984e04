// Completer behind a port: memory, configuration space and split completions

class ikr_completer;
  typedef struct {
    ikr_tlp tlp;
    longint unsigned due;
  } timed_t;

  string name;
  ikr_partner_knobs knobs;
  bit [IdWidth-1:0] completer_id = 16'h0100;
  int unsigned latency_min = 4;
  int unsigned latency_max = 400;  // cycles; 1,600 is the 4 us of the use cases
  int unsigned max_payload = MaxPayloadBytes;
  int unsigned ur_rate = 0;  // per 10,000 requests

  bit [7:0] memory[bit [AddrWidth-1:0]];
  bit [31:0] config_space[bit [27:0]];
  timed_t pending[$];
  ikr_tlp writes[$];  // every posted write taken, in arrival order
  ikr_tlp requests[$];  // every non-posted request taken
  int unsigned completions_sent;

  function new(string name, ikr_partner_knobs knobs);
    this.name  = name;
    this.knobs = knobs;
  endfunction

  // Value of memory never written
  static function bit [7:0] fill_byte(bit [AddrWidth-1:0] address);
    return address[7:0] ^ address[15:8] ^ address[23:16] ^ 8'h5A;
  endfunction

  function bit [7:0] read_byte(bit [AddrWidth-1:0] address);
    return memory.exists(address) ? memory[address] : fill_byte(address);
  endfunction

  function bit [31:0] read_config(bit [27:0] offset);
    return config_space.exists(offset) ? config_space[offset] : {offset[27:12], 16'hC0DE};
  endfunction

  // Byte enable of payload byte index for a request
  static function bit byte_enabled(ikr_tlp tlp, int index);
    int dword;
    dword = index / 4;
    if (dword == 0) return tlp.first_be[index%4];
    if (dword == int'(tlp.length) - 1) return tlp.last_be[index%4];
    return 1'b1;
  endfunction

  // Bytes a read returns, from the first to the last enabled byte
  static function void read_span(ikr_tlp tlp, output int unsigned first, output int unsigned count);
    int unsigned last;
    first = 0;
    while (first < 3 && !tlp.first_be[first]) first++;
    last = 4 * tlp.length - 1;
    if (tlp.length > 1) while (last > 4 * (int'(tlp.length) - 1) && !tlp.last_be[last%4]) last--;
    else while (last > first && !tlp.first_be[last%4]) last--;
    count = last - first + 1;
  endfunction

  function longint unsigned latency(longint unsigned now);
    return now + longint'($urandom_range(latency_max, latency_min));
  endfunction

  function void queue(ikr_tlp tlp, longint unsigned due);
    timed_t entry;
    entry.tlp = tlp;
    entry.due = due;
    pending.push_back(entry);
    completions_sent++;
  endfunction

  function ikr_tlp completion(ikr_tlp request, ikr_cpl_status_e status, bit data);
    ikr_tlp cpl = new();
    cpl.kind = data ? KindCplData : KindCpl;
    cpl.requester_id = request.requester_id;
    cpl.tag = request.tag;
    cpl.completer_id = completer_id;
    cpl.status = status;
    cpl.ro = request.ro;
    cpl.ido = request.ido;
    cpl.length = 0;
    cpl.byte_count = 4;
    return cpl;
  endfunction

  function void take_request(ikr_tlp tlp, longint unsigned now);
    if (tlp.kind == KindMemWrite) begin
      writes.push_back(tlp);
      for (int i = 0; i < tlp.payload.size(); i++)
      if (byte_enabled(tlp, i)) memory[tlp.address+AddrWidth'(i)] = tlp.payload[i];
      return;
    end
    requests.push_back(tlp);
    if (knobs.withhold_completions) return;
    if (ur_rate != 0 && $urandom_range(9999) < ur_rate) begin
      queue(completion(tlp, CplUnsupported, 0), latency(now));
      return;
    end
    unique case (tlp.kind)
      KindMemRead: complete_read(tlp, now);
      KindCfgRead: begin
        ikr_tlp cpl = completion(tlp, CplSuccess, 1);
        bit [31:0] value = read_config(tlp.address[27:0]);
        cpl.length = 1;
        cpl.byte_count = 4;
        for (int i = 0; i < 4; i++) cpl.payload.push_back(value[8*i+:8]);
        queue(cpl, latency(now));
      end
      KindCfgWrite: begin
        bit [31:0] value = read_config(tlp.address[27:0]);
        for (int i = 0; i < 4; i++) if (tlp.first_be[i]) value[8*i+:8] = tlp.payload[i];
        config_space[tlp.address[27:0]] = value;
        queue(completion(tlp, CplSuccess, 0), latency(now));
      end
      default: ;
    endcase
  endfunction

  // Completions split at the read completion boundary, in address order
  function void complete_read(ikr_tlp request, longint unsigned now);
    int unsigned first;
    int unsigned count;
    bit [AddrWidth-1:0] address;
    bit [AddrWidth-1:0] end_address;
    bit [AddrWidth-1:0] dword_address;
    longint unsigned due;
    int unsigned remaining;
    ikr_tlp cpl;
    read_span(request, first, count);
    address = request.address + AddrWidth'(first);
    end_address = address + AddrWidth'(count);
    remaining = count;
    due = latency(now);
    while (address < end_address) begin
      bit [AddrWidth-1:0] stop;
      int unsigned chunks;
      chunks = $urandom_range(max_payload / ReadCompletionBoundary, 1);
      stop = (address & ~AddrWidth'(ReadCompletionBoundary - 1)) + AddrWidth'(chunks * ReadCompletionBoundary);
      if (stop > end_address) stop = end_address;
      cpl = completion(request, CplSuccess, 1);
      cpl.byte_count = ByteCountWidth'(remaining);
      cpl.lower_address = address[6:0];
      dword_address = address & ~AddrWidth'(3);
      cpl.length = LengthWidth'((stop - dword_address + 3) / 4);
      for (int i = 0; i < 4 * int'(cpl.length); i++)
      cpl.payload.push_back(read_byte(dword_address + AddrWidth'(i)));
      misbehave(cpl, due);
      queue(cpl, due);
      due += longint'($urandom_range(8));
      remaining -= int'(stop - address);
      address = stop;
    end
  endfunction

  function void misbehave(ikr_tlp cpl, longint unsigned due);
    if ($urandom_range(9999) < knobs.duplicate_cpl_rate) queue(cpl.copy(), due + 1);
    // Byte count one DW short, length kept consistent with it
    if ($urandom_range(9999) < knobs.wrong_length_cpl_rate && cpl.byte_count > 4) begin
      int unsigned dwords;
      cpl.byte_count -= 4;
      dwords = (int'(cpl.lower_address[1:0]) + int'(cpl.byte_count) + 3) / 4;
      if (int'(cpl.length) > dwords) begin
        cpl.length = LengthWidth'(dwords);
        while (cpl.payload.size() > 4 * dwords) void'(cpl.payload.pop_back());
      end
    end
    if ($urandom_range(9999) < knobs.unexpected_cpl_rate) begin
      ikr_tlp stray = cpl.copy();
      stray.tag = stray.tag ^ 8'h80;
      stray.requester_id = stray.requester_id ^ 16'h0007;
      queue(stray, due);
    end
  endfunction

  // Small unexpected completions all at once
  function void flood(int unsigned count, bit [IdWidth-1:0] requester_id, longint unsigned now);
    for (int unsigned i = 0; i < count; i++) begin
      ikr_tlp cpl = new();
      cpl.kind = KindCpl;
      cpl.requester_id = requester_id;
      cpl.completer_id = completer_id;
      cpl.tag = 8'($urandom);
      cpl.status = CplSuccess;
      cpl.byte_count = 4;
      queue(cpl, now);
    end
  endfunction

  // The first due completion whose request has nothing older pending, so completions of
  // different requests pass each other and those of one request stay in address order
  function bit pop_due(longint unsigned now, output ikr_tlp tlp);
    bit [IdWidth+TagWidth-1:0] blocked[$];
    tlp = null;
    foreach (pending[i]) begin
      bit [IdWidth+TagWidth-1:0] key;
      key = {pending[i].tlp.requester_id, pending[i].tlp.tag};
      if (pending[i].due <= now && !(key inside {blocked})) begin
        tlp = pending[i].tlp;
        pending.delete(i);
        return 1'b1;
      end
      blocked.push_back(key);
      if (blocked.size() > 64) break;
    end
    return 1'b0;
  endfunction
endclass
