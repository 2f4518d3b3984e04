// Requester behind a port: DMA writes and reads, MSIs, several functions

class ikr_requester;
  typedef struct {
    ikr_tlp request;
    bit [7:0] data[$];
    int unsigned received;
    int unsigned expected;
    bit failed;
  } read_t;

  string name;
  bit [7:0] bus = 8'h01;
  int unsigned functions = 4;
  bit [AddrWidth-1:0] msi_address = 64'h0000_00FE_E000_0000;

  int unsigned tag_limit = 256;
  bit check_completer;
  bit [IdWidth-1:0] expected_completer;

  ikr_tlp outbound[$];
  ikr_tlp untagged[$];  // reads waiting for a free tag
  read_t outstanding[int];
  bit [TagWidth-1:0] next_tag;
  ikr_tlp writes[$];  // every write sent, in order
  read_t finished[$];  // reads whose completions all arrived
  int unsigned unexpected;
  int unsigned errors;

  function new(string name);
    this.name = name;
  endfunction

  function bit [IdWidth-1:0] function_id(int unsigned function_number);
    return {bus, 5'd0, 3'(function_number % functions)};
  endfunction

  // A request spans at most the maximum payload in DWs, so a misaligned one is cut short
  static function void set_enables(ikr_tlp tlp, bit [AddrWidth-1:0] address,
                                   ref int unsigned bytes);
    bit [AddrWidth-1:0] last;
    if (bytes + int'(address[1:0]) > MaxPayloadBytes) bytes = MaxPayloadBytes - int'(address[1:0]);
    last = address + AddrWidth'(bytes) - 1;
    tlp.address = address & ~AddrWidth'(3);
    tlp.length = LengthWidth'((last[AddrWidth-1:2] - address[AddrWidth-1:2]) + 1);
    tlp.first_be = 4'hF << address[1:0];
    tlp.last_be = 4'hF >> (3 - last[1:0]);
    if (tlp.length == 1) begin
      tlp.first_be &= tlp.last_be;
      tlp.last_be = 4'h0;
    end
  endfunction

  // DMA write of bytes at address; payload random
  function ikr_tlp write(bit [AddrWidth-1:0] address, int unsigned bytes,
                         int unsigned function_number, bit ro = 0, bit ido = 0);
    ikr_tlp tlp = new();
    tlp.kind = KindMemWrite;
    tlp.requester_id = function_id(function_number);
    tlp.ro = ro;
    tlp.ido = ido;
    set_enables(tlp, address, bytes);
    tlp.fill_payload();
    outbound.push_back(tlp);
    writes.push_back(tlp);
    return tlp;
  endfunction

  function ikr_tlp msi(int unsigned vector, int unsigned function_number);
    ikr_tlp tlp = new();
    int unsigned bytes = 4;
    tlp.kind = KindMemWrite;
    tlp.requester_id = function_id(function_number);
    set_enables(tlp, msi_address, bytes);
    tlp.fill_payload();
    tlp.payload[0] = 8'(vector);
    outbound.push_back(tlp);
    writes.push_back(tlp);
    return tlp;
  endfunction

  function ikr_tlp read(bit [AddrWidth-1:0] address, int unsigned bytes,
                        int unsigned function_number, bit ro = 0, bit ido = 0);
    ikr_tlp tlp = new();
    tlp.kind = KindMemRead;
    tlp.requester_id = function_id(function_number);
    tlp.ro = ro;
    tlp.ido = ido;
    set_enables(tlp, address, bytes);
    untagged.push_back(tlp);
    return tlp;
  endfunction

  function int unsigned reads_outstanding();
    return outstanding.size() + untagged.size();
  endfunction

  // Writes first; a read leaves once a tag is free, so later writes may pass it
  function bit pop_due(longint unsigned now, output ikr_tlp tlp);
    read_t entry;
    int unsigned first;
    tlp = null;
    if (outbound.size() != 0) begin
      tlp = outbound.pop_front();
      return 1'b1;
    end
    if (untagged.size() == 0 || outstanding.size() >= tag_limit) return 1'b0;
    tlp = untagged.pop_front();
    while (outstanding.exists(int'(next_tag))) next_tag++;
    tlp.tag = next_tag++;
    entry.request = tlp;
    entry.received = 0;
    ikr_completer::read_span(tlp, first, entry.expected);
    outstanding[int'(tlp.tag)] = entry;
    return 1'b1;
  endfunction

  // Completions in address order, byte count and lower address consistent
  function void take_completion(ikr_tlp cpl, longint unsigned now);
    read_t entry;
    int unsigned remaining;
    int unsigned offset;
    int unsigned take;
    if (!outstanding.exists(int'(cpl.tag))) begin
      unexpected++;
      ikr_model_error(
          $sformatf(
          "%s: completion for tag %02h that is not outstanding: %s", name, cpl.tag, cpl.describe()
          ));
      return;
    end
    entry = outstanding[int'(cpl.tag)];
    if (check_completer && cpl.completer_id != expected_completer)
      ikr_model_error($sformatf(
                      "%s: completer ID %04h, PORT_IDENTITY gives %04h",
                      name,
                      cpl.completer_id,
                      expected_completer
                      ));
    remaining = entry.expected - entry.received;
    if (cpl.requester_id != entry.request.requester_id || cpl.status != CplSuccess ||
        cpl.kind != KindCplData || (cpl.byte_count == 0 ? 4096 : int'(cpl.byte_count)) != remaining) begin
      errors++;
      entry.failed = 1;
      ikr_model_error($sformatf(
                      "%s: bad completion %s for %s, %0d bytes remaining",
                      name,
                      cpl.describe(),
                      entry.request.describe(),
                      remaining
                      ));
    end
    offset = int'(cpl.lower_address[1:0]);
    take   = 4 * int'(cpl.length) - offset;
    if (take > remaining) take = remaining;
    for (int unsigned i = 0; i < take; i++) entry.data.push_back(cpl.payload[offset+i]);
    entry.received += take;
    outstanding[int'(cpl.tag)] = entry;
    if (entry.received >= entry.expected || entry.failed) begin
      finished.push_back(entry);
      outstanding.delete(int'(cpl.tag));
    end
  endfunction
endclass
