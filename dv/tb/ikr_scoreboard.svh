// Scoreboard of the top-level tests: delivery, data, ordering and invariants

typedef class ikr_host_request;

// Monitor snapshots of the AXI structs and port numbers are read only in part.
// verilator lint_off UNUSEDSIGNAL
class ikr_scoreboard;
  // A write burst on the port's master, as the W beats meet it
  typedef struct {
    bit mine;  // of this scoreboard's link
    int unsigned epoch;
    bit drainable;  // its link was reset while the burst was owed, so its beats may be empty
    bit drained;  // an empty beat came, so every later one must be empty too
  } w_owner_t;

  ikr_env env;
  int link;  // LinkA or LinkB of each port
  ikr_link_partner partner[PortCount];
  ikr_completer completer[PortCount];
  ikr_requester requester[PortCount];
  w_owner_t w_owners[PortCount][$];
  ikr_axi_w_t w_waiting[PortCount][$];  // beats ahead of their AW, which the AXI checker reports
  int unsigned epoch[PortCount];
  int unsigned drained_bursts[PortCount];
  int unsigned max_payload[PortCount];
  int unsigned max_read[PortCount];
  bit write_fence[PortCount];
  bit [AddrWidth-1:0] msi_base = ikr_env::MsiBase;
  bit [AddrWidth-1:0] msi_limit = ikr_env::MsiLimit;

  // Host requests in channel order
  ikr_host_request host_writes[PortCount][$];
  ikr_host_request host_reads[PortCount][$];
  ikr_host_request config_writes[PortCount][$];
  ikr_host_request config_reads[PortCount][$];
  ikr_host_request ar_order[$];
  int unsigned mwr_total[PortCount];

  // Partner requests and their AXI side
  ikr_tlp dma_reads[PortCount][$];
  int unsigned write_base[PortCount];
  bit [7:0] epoch_memory[PortCount][bit [AddrWidth-1:0]];  // AXI memory when the epoch began  // index of the epoch's first partner write
  int unsigned aw_count[PortCount];
  int unsigned w_beat[PortCount];
  int unsigned w_burst[PortCount];
  int unsigned b_count[PortCount];
  int unsigned b_bucket[PortCount][BucketCount];
  int unsigned ar_count[PortCount];

  // Partner-side invariants
  int unsigned received_seen[PortCount];
  int unsigned requests_seen[PortCount];
  int unsigned header_used[PortCount][3];
  int unsigned data_used[PortCount][3];
  int unsigned completer_base[PortCount];
  int unsigned requests_base[PortCount];
  int unsigned received_start[PortCount];
  int unsigned owed[PortCount][256];
  int owed_order[PortCount][$];
  int unsigned completions_seen[PortCount];
  int unsigned completions_left[PortCount];

  // Throughput counters
  longint unsigned tx_payload_bytes[PortCount];  // MWr payload the partner received
  longint unsigned rx_payload_bytes[PortCount];  // DMA write bytes taken on AXI
  longint unsigned cycle;
  int unsigned errors;
  bit stopped;

  // One scoreboard checks one link of each port, so a bifurcated system has two
  function new(ikr_env environment, int link = LinkA);
    env = environment;
    this.link = link;
    for (int p = 0; p < PortCount; p++) begin
      max_payload[p] = 512;
      max_read[p] = 512;
      partner[p] = env.link_partner(target(p));
      completer[p] = env.link_completer(target(p));
      requester[p] = env.link_requester(target(p));
    end
  endfunction

  function int target(int port);
    return LinkCount * port + link;
  endfunction

  // Port DMA IDs name the link core in their top bit
  function bit own_id(bit [DmaIdWidth-1:0] id);
    return int'(id[DmaIdWidth-1]) == link;
  endfunction

  function void error(string what);
    errors++;
    env.error({link == LinkA ? "scoreboard: " : "scoreboard of link B: ", what});
  endfunction

  // ---------------------------------------------------------------------------
  // Host bridge reference
  // ---------------------------------------------------------------------------
  // Bytes a burst covers, from its address to the end of its last beat
  static function void burst_range(ikr_axi_transfer transfer, output longint unsigned first,
                                   output longint unsigned last);
    longint unsigned size_bytes = longint'(1) << transfer.size;
    first = longint'(transfer.address);
    last  = (first & ~(size_bytes - 1)) + longint'(transfer.beats()) * size_bytes - 1;
    if (transfer.size != 3'd6) last = (first & ~(size_bytes - 1)) + size_bytes - 1;
  endfunction

  // Strobe of each byte the host drives, as the host agent builds its beats
  static function bit byte_strobe(ikr_axi_transfer transfer, longint unsigned address);
    int beat;
    longint unsigned offset;
    if (address < longint'(transfer.address) ||
        address >= longint'(transfer.address) + longint'(transfer.bytes))
      return 1'b0;
    beat = int'((address >> 6) - (longint'(transfer.address) >> 6));
    if (beat < transfer.strobe_mask.size()) return transfer.strobe_mask[beat][6'(address)];
    offset = address - longint'(transfer.address);
    return offset < longint'(transfer.bytes);
  endfunction

  // MWr TLPs of one MMIO write (Host AXI4 slave, MMIO writes)
  static function void split_write(ikr_axi_transfer transfer, int unsigned payload_limit,
                                   ref ikr_tlp tlps[$]);
    longint unsigned first;
    longint unsigned last;
    ikr_tlp tlp;
    tlp = null;
    burst_range(transfer, first, last);
    for (longint unsigned dword = first & ~longint'(3); dword <= last; dword += 4) begin
      bit [3:0] enables;
      for (int k = 0; k < 4; k++) enables[k] = byte_strobe(transfer, dword + longint'(k));

      // Ends before this DW, which must start at byte 0 to join the TLP
      if (tlp != null && (!(enables inside {4'h1, 4'h3, 4'h7, 4'hF}) ||
                          dword % longint'(payload_limit) == 0)) begin
        tlps.push_back(tlp);
        tlp = null;
      end
      if (enables == 4'h0) continue;

      if (tlp == null) begin
        tlp = new();
        tlp.kind = KindMemWrite;
        tlp.address = AddrWidth'(dword);
        tlp.length = 0;
        tlp.first_be = enables;
        tlp.last_be = 4'h0;
      end else tlp.last_be = enables;
      tlp.length++;
      for (int k = 0; k < 4; k++) begin
        longint index = longint'(dword + longint'(k)) - longint'(transfer.address);
        tlp.payload.push_back(enables[k] ? transfer.data[index] : 8'h00);
      end

      // A DW whose bytes do not run up to byte 3 ends the TLP
      if (!(enables inside {4'hF, 4'hE, 4'hC, 4'h8})) begin
        tlps.push_back(tlp);
        tlp = null;
      end
    end
    if (tlp != null) tlps.push_back(tlp);
  endfunction

  // MRd TLPs of one MMIO read (Host AXI4 slave, Reads)
  static function void split_read(ikr_axi_transfer transfer, int unsigned read_limit,
                                  ref ikr_tlp tlps[$]);
    longint unsigned first;
    longint unsigned last;
    longint unsigned start;
    burst_range(transfer, first, last);
    start = first;
    while (start <= last) begin
      longint unsigned stop;
      ikr_tlp tlp = new();
      stop = ((start / longint'(read_limit)) + 1) * longint'(read_limit) - 1;
      if (stop > last) stop = last;
      tlp.kind = KindMemRead;
      tlp.address = AddrWidth'(start & ~longint'(3));
      tlp.length = LengthWidth'(((stop >> 2) - (start >> 2)) + 1);
      tlp.first_be = 4'hF << start[1:0];
      tlp.last_be = 4'hF >> (3 - stop[1:0]);
      if (tlp.length == 1) begin
        tlp.first_be &= tlp.last_be;
        tlp.last_be = 4'h0;
      end
      tlps.push_back(tlp);
      start = stop + 1;
    end
  endfunction

  // Byte enable rules of the TLP headers chapter
  static function bit enables_legal(ikr_tlp tlp);
    if (tlp.length == 1) return tlp.last_be == 4'h0;
    if (tlp.first_be == 4'h0 || tlp.last_be == 4'h0) return 1'b0;
    if (tlp.length == 2) return 1'b1;
    return tlp.first_be inside {4'hF, 4'hE, 4'hC, 4'h8} && tlp.last_be inside {4'h1, 4'h3, 4'h7, 4'hF};
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus wrappers that record what was issued
  // ---------------------------------------------------------------------------
  function ikr_host_request host_write(int port, bit [AddrWidth-1:0] address, ikr_bytes_t data,
                                       bit [AxiIdWidth-1:0] id, bit [BeatBytes-1:0] strobe[$] = {});
    ikr_host_request request = new();
    request.port = port;
    request.transfer = env.host.write(address, data, id);
    request.transfer.strobe_mask = strobe;
    split_write(request.transfer, max_payload[port], request.expected);
    mwr_total[port] += request.expected.size();
    request.tlp_end = mwr_total[port];
    host_writes[port].push_back(request);
    return request;
  endfunction

  function ikr_host_request host_read(int port, bit [AddrWidth-1:0] address, int unsigned bytes,
                                      bit [AxiIdWidth-1:0] id);
    ikr_host_request request = new();
    request.port = port;
    request.transfer = env.host.read(address, bytes, id);
    split_read(request.transfer, max_read[port], request.expected);
    host_reads[port].push_back(request);
    ar_order.push_back(request);
    return request;
  endfunction

  // One DW of configuration space; lanes of the DW at offset
  function ikr_host_request config_write(int port, bit [27:0] offset, bit [31:0] value,
                                         bit [3:0] enables, bit [AxiIdWidth-1:0] id);
    ikr_host_request request = new();
    ikr_bytes_t data;
    bit [BeatBytes-1:0] mask;
    ikr_tlp tlp = new();
    for (int k = 0; k < 4; k++) data.push_back(value[8*k+:8]);
    mask = BeatBytes'(enables) << (4 * offset[5:2]);
    request.port = port;
    request.config_space = 1;
    request.transfer =
        env.host.write(ikr_env::link_config_base(target(port)) + AddrWidth'({port[0], offset[27:2], 2'b00}),
                       data, id);
    request.transfer.size = 3'd2;
    request.transfer.strobe_mask.push_back(mask);
    tlp.kind = KindCfgWrite;
    tlp.address = AddrWidth'({offset[27:2], 2'b00});
    tlp.length = 1;
    tlp.first_be = enables;
    tlp.last_be = 4'h0;
    tlp.payload = data;
    request.expected.push_back(tlp);
    config_writes[port].push_back(request);
    return request;
  endfunction

  function ikr_host_request config_read(int port, bit [27:0] offset, bit [AxiIdWidth-1:0] id);
    ikr_host_request request = new();
    ikr_tlp tlp = new();
    request.port = port;
    request.config_space = 1;
    request.transfer =
        env.host.read(ikr_env::link_config_base(target(port)) + AddrWidth'({port[0], offset[27:2], 2'b00}),
                      4, id);
    request.transfer.size = 3'd2;
    tlp.kind = KindCfgRead;
    tlp.address = AddrWidth'({offset[27:2], 2'b00});
    tlp.length = 1;
    tlp.first_be = 4'hF;
    tlp.last_be = 4'h0;
    request.expected.push_back(tlp);
    config_reads[port].push_back(request);
    ar_order.push_back(request);
    return request;
  endfunction

  function ikr_tlp dma_read(int port, bit [AddrWidth-1:0] address, int unsigned bytes,
                            int unsigned function_number, bit ro = 0, bit ido = 0);
    ikr_tlp tlp = requester[port].read(address, bytes, function_number, ro, ido);
    dma_reads[port].push_back(tlp);
    return tlp;
  endfunction

  function ikr_tlp dma_write(int port, bit [AddrWidth-1:0] address, int unsigned bytes,
                             int unsigned function_number, bit ro = 0, bit ido = 0);
    return requester[port].write(address, bytes, function_number, ro, ido);
  endfunction

  // Start a new epoch on a port after a reset or a release: old traffic is forgotten
  function void restart(int port);
    epoch[port]++;
    host_writes[port].delete();
    host_reads[port].delete();
    config_writes[port].delete();
    config_reads[port].delete();
    mwr_total[port] = 0;
    dma_reads[port].delete();
    write_base[port] = requester[port].writes.size();
    aw_count[port] = 0;
    w_beat[port] = 0;
    w_burst[port] = 0;
    b_count[port] = 0;
    for (int b = 0; b < BucketCount; b++) b_bucket[port][b] = 0;
    ar_count[port] = 0;
    requests_seen[port] = completer[port].requests.size();
    epoch_memory[port]  = env.memory[port].memory;
    resync_owed(port);
    mark(port);
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle monitor
  // ---------------------------------------------------------------------------
  function bit in_msi_window(bit [AddrWidth-1:0] address);
    return address >= msi_base && address <= msi_limit;
  endfunction

  // Partner write that the k-th AXI write of the epoch carries
  function ikr_tlp partner_write(int port, int unsigned index);
    int unsigned at = write_base[port] + index;
    if (at >= requester[port].writes.size()) return null;
    return requester[port].writes[at];
  endfunction

  // Posted writes of the partner sent ahead of a TLP, in total or in its bucket
  function int unsigned posted_before(int port, ikr_tlp tlp, bit bucket_only);
    int unsigned count;
    for (int unsigned i = write_base[port]; i < requester[port].writes.size(); i++) begin
      ikr_tlp write = requester[port].writes[i];
      if (write.serial >= tlp.serial) break;
      if (!bucket_only || write.requester_id[2:0] == tlp.requester_id[2:0]) count++;
    end
    return count;
  endfunction

  // The link's core was reset: bursts it still owed may end in empty beats from the merge's drain
  function void link_reset(int port);
    for (int i = 0; i < w_owners[port].size(); i++)
      if (w_owners[port][i].mine) w_owners[port][i].drainable = 1;
  endfunction

  // Data and strobes of one beat, in the burst of the oldest AW still owed beats. Only bursts of
  // this scoreboard's link and epoch are checked.
  function void take_w(int port, ikr_axi_w_t w);
    ikr_tlp write;
    bit own_beat = w_owners[port][0].mine && w_owners[port][0].epoch == epoch[port];

    // A burst owed at a link reset may end in empty beats, and then only in empty beats
    if (w_owners[port][0].mine && w_owners[port][0].drainable && w.strb == '0)
      w_owners[port][0].drained = 1;
    else if (w_owners[port][0].drained)
      error($sformatf("port %0d link %0d W beat with strobes %016h after an empty beat", port, link,
                      w.strb));
    if (w_owners[port][0].drained) own_beat = 0;
    if (w.last) begin
      if (w_owners[port][0].drained) drained_bursts[port]++;
      if (w_owners[port][0].drained && w_owners[port][0].epoch == epoch[port]) begin
        w_beat[port] = 0;
        w_burst[port]++;
      end
      void'(w_owners[port].pop_front());
    end

    if (own_beat) begin
      write = partner_write(port, w_burst[port]);
      if (write != null) begin
        longint unsigned base = (longint'(write.address) & ~longint'(63)) + 64 * w_beat[port];
        for (int k = 0; k < 64; k++) begin
          longint unsigned address = base + longint'(k);
          int index = int'(address - longint'(write.address));
          bit expected = index >= 0 && index < write.payload.size() && ikr_completer::byte_enabled(
              write, index
          );
          if (w.strb[k] != expected) begin
            error($sformatf(
                  "port %0d W beat %0d of %s: strobe of byte %016h is %0d",
                  port,
                  w_beat[port],
                  write.describe(),
                  address,
                  w.strb[k]
                  ));
            break;
          end
          if (expected && w.data[8*k+:8] != write.payload[index]) begin
            error($sformatf(
                  "port %0d W byte %016h is %02h, partner wrote %02h",
                  port,
                  address,
                  w.data[8*k+:8],
                  write.payload[index]
                  ));
            break;
          end
          if (expected) rx_payload_bytes[port]++;
        end
      end
      w_beat[port]++;
      if (w.last) begin
        w_beat[port] = 0;
        w_burst[port]++;
      end
    end
  endfunction

  function void monitor_dma(int port);
    ikr_dma_req_t req = env.memory[port].vif.req;
    ikr_dma_resp_t resp = env.memory[port].vif.resp;
    ikr_tlp write;

    // The port's master loses every burst in a reset of the whole datapath
    if (env.memory[port].vif.rst_n !== 1'b1) begin
      w_owners[port].delete();
      w_waiting[port].delete();
      return;
    end

    if (resp.b_valid && req.b_ready && own_id(resp.b.id)) begin
      write = partner_write(port, b_count[port]);
      b_count[port]++;
      if (write != null) b_bucket[port][write.requester_id[2:0]]++;
    end

    // Writes in arrival order, MSI and fenced writes after every earlier B
    if (req.aw_valid && resp.aw_ready)
      w_owners[port].push_back('{mine: own_id(req.aw.id), epoch: epoch[port], drainable: 0,
                                drained: 0});
    if (req.aw_valid && resp.aw_ready && own_id(req.aw.id)) begin
      write = partner_write(port, aw_count[port]);
      if (write == null)
        error($sformatf("port %0d AXI write %016h with no partner write", port, req.aw.addr));
      else begin
        if (req.aw.addr != write.address)
          error($sformatf(
                "port %0d AXI write %0d at %016h, partner write %0d is %s",
                port,
                aw_count[port],
                req.aw.addr,
                aw_count[port],
                write.describe()
                ));
        if (int'(req.aw.len) != ((int'(write.address[5:0]) + 4 * int'(write.length) - 1) >> 6))
          error($sformatf("port %0d AW LEN %0d for %s", port, req.aw.len, write.describe()));
        if (req.aw.prot != 3'b010) error($sformatf("port %0d AW PROT not non-secure data", port));
        if ((in_msi_window(
                write.address
            ) || (write_fence[port] && !write.ro)) && b_count[port] != aw_count[port])
          error($sformatf(
                "port %0d write %s issued with %0d earlier writes still without B",
                port,
                write.describe(),
                aw_count[port] - b_count[port]
                ));
      end
      aw_count[port]++;
    end

    // W beats in AW order, each once the AW of its burst is in
    if (req.w_valid && resp.w_ready) w_waiting[port].push_back(req.w);
    while (w_waiting[port].size() != 0 && w_owners[port].size() != 0)
      take_w(port, w_waiting[port].pop_front());

    // Reads wait for the B of every earlier write, IDO for those of its bucket
    if (req.ar_valid && resp.ar_ready && own_id(req.ar.id)) begin
      if (ar_count[port] >= dma_reads[port].size())
        error($sformatf("port %0d AXI read %016h with no partner read", port, req.ar.addr));
      else begin
        ikr_tlp read = dma_reads[port][ar_count[port]];
        int unsigned needed = posted_before(port, read, read.ido);
        int unsigned seen = read.ido ? b_bucket[port][read.requester_id[2:0]] : b_count[port];
        if (req.ar.addr != read.address)
          error($sformatf(
                "port %0d AXI read at %016h, partner read is %s", port, req.ar.addr, read.describe()
                ));
        if (seen < needed)
          error($sformatf(
                "port %0d read %s issued after %0d of the %0d earlier writes had B",
                port,
                read.describe(),
                seen,
                needed
                ));
      end
      ar_count[port]++;
    end
  endfunction

  // Partner credits and tags as the partner sees the design
  function void monitor_partner(int port);
    ikr_link_partner partner = this.partner[port];
    ikr_completer completer = this.completer[port];
    int unsigned popped;
    int unsigned queued;

    // Training from detect starts the credit count again
    if (partner.state inside {PartnerDetect, PartnerPolling}) begin
      for (int c = 0; c < 3; c++) begin
        header_used[port][c] = 0;
        data_used[port][c]   = 0;
      end
      received_seen[port] = partner.received.size();
    end

    while (received_seen[port] < partner.received.size()) begin
      ikr_tlp tlp = partner.received[received_seen[port]];
      int c = int'(tlp.tlp_class());
      received_seen[port]++;
      header_used[port][c]++;
      data_used[port][c] += tlp.data_units();
      if (tlp.kind == KindMemWrite) begin
        tx_payload_bytes[port] += 4 * tlp.length;
        if (!enables_legal(tlp))
          error($sformatf(
                "port %0d sent %s, byte enables break the TLP header rules", port, tlp.describe()));
      end
    end

    // Sent within the credit the partner gave: room never exceeds the initial credit
    for (int c = 0; c < 3; c++) begin
      bit [HeaderCreditWidth-1:0] header_room;
      bit [  DataCreditWidth-1:0] data_room;
      header_room = partner.own_header_limit[c] - HeaderCreditWidth'(header_used[port][c]);
      data_room   = partner.own_data_limit[c] - DataCreditWidth'(data_used[port][c]);
      if (partner.knobs.own_credit[c].header != 0 && header_room > partner.knobs.own_credit[c].header)
        error($sformatf(
              "port %0d sent class %0d past the partner's header credit (limit %0d, used %0d)",
              port,
              c,
              partner.own_header_limit[c],
              header_used[port][c]
              ));
      if (partner.knobs.own_credit[c].data != 0 && data_room > partner.knobs.own_credit[c].data)
        error($sformatf(
              "port %0d sent class %0d past the partner's data credit (limit %0d, used %0d)",
              port,
              c,
              partner.own_data_limit[c],
              data_used[port][c]
              ));
    end

    // Mirror of the completions the partner still owes, by tag, in its send order
    popped = (completer.completions_sent - completer.pending.size()) - completions_left[port];
    queued = completer.completions_sent - completions_seen[port];

    // A tag belongs to one request until its last completion has left the partner
    while (requests_seen[port] < completer.requests.size()) begin
      ikr_tlp request = completer.requests[requests_seen[port]];
      requests_seen[port]++;
      if (request.requester_id == design_id(port) && owed[port][request.tag] != 0)
        error($sformatf(
              "port %0d reused tag %02h for %s while the partner still owes a completion",
              port,
              request.tag,
              request.describe()
              ));
    end
    for (int unsigned i = 0; i < popped && owed_order[port].size() != 0; i++) begin
      int tag = owed_order[port].pop_front();
      if (tag >= 0) owed[port][tag]--;
      completions_left[port]++;
    end
    for (int unsigned i = 0; i < queued; i++) begin
      int at = int'(completer.pending.size()) - int'(queued) + int'(i);
      int tag = -1;
      if (at >= 0 && completer.pending[at].tlp.requester_id == design_id(port)) begin
        tag = int'(completer.pending[at].tlp.tag);
        owed[port][tag]++;
      end
      owed_order[port].push_back(tag);
    end
    completions_seen[port] = completer.completions_sent;
  endfunction

  // Requester ID the environment gives each port
  function bit [IdWidth-1:0] design_id(int port);
    return ikr_env::link_requester_id(target(port));
  endfunction

  // Start the mirror again from the partner's queue as it stands
  function void resync_owed(int port);
    ikr_completer completer = this.completer[port];
    owed_order[port].delete();
    for (int t = 0; t < 256; t++) owed[port][t] = 0;
    foreach (completer.pending[i]) begin
      int tag = -1;
      if (completer.pending[i].tlp.requester_id == design_id(port)) begin
        tag = int'(completer.pending[i].tlp.tag);
        owed[port][tag]++;
      end
      owed_order[port].push_back(tag);
    end
    completions_seen[port] = completer.completions_sent;
    completions_left[port] = completer.completions_sent - completer.pending.size();
  endfunction

  // Host reads: record the MWr that must precede each read's first MRd
  function void monitor_host();
    ikr_axi_req_t  req = env.host.vif.req;
    ikr_axi_resp_t resp = env.host.vif.resp;
    // The AR taken is the oldest one of this scoreboard not yet seen, if it is ours at all
    if (req.ar_valid && resp.ar_ready) begin
      foreach (ar_order[i])
      if (!ar_order[i].ar_seen) begin
        ikr_host_request read = ar_order[i];
        if (read.transfer.address != req.ar.addr || read.transfer.id != req.ar.id) break;
        read.ar_seen = 1;
        read.mwr_needed = 0;
        if (!read.config_space)
          for (int j = 0; j < host_writes[read.port].size(); j++) begin
            ikr_axi_transfer write = host_writes[read.port][j].transfer;
            if (write.done && write.resp == AxiRespOkay && host_writes[read.port][j].tlp_end > read.mwr_needed)
              read.mwr_needed = host_writes[read.port][j].tlp_end;
          end
        break;
      end
    end
  endfunction

  task run();
    forever begin
      @(posedge env.pipe_vif[0].clk);
      cycle++;
      if (stopped) continue;
      for (int p = 0; p < PortCount; p++) begin
        monitor_dma(p);
        monitor_partner(p);
      end
      monitor_host();
    end
  endtask

  // ---------------------------------------------------------------------------
  // End-of-test checks
  // ---------------------------------------------------------------------------
  function bit same_tlp(ikr_tlp want, ikr_tlp got);
    if (got.kind != want.kind || got.address != want.address || got.length != want.length ||
        got.first_be != want.first_be || got.last_be != want.last_be)
      return 1'b0;
    if (want.kind inside {KindMemWrite, KindCfgWrite})
      for (int k = 0; k < 4 * int'(want.length); k++)
      if (ikr_completer::byte_enabled(want, k) && got.payload[k] != want.payload[k]) return 1'b0;
    return 1'b1;
  endfunction

  // Match received TLPs of one kind against the expected list in order. With drops allowed an
  // expected TLP may be missing (containment), but nothing arrives twice, unasked or out of order.
  function void match_in_order(int port, string what, ref ikr_tlp want[$], ref ikr_tlp got[$],
                               input bit allow_drops);
    int unsigned next;
    int unsigned dropped;
    foreach (got[j]) begin
      int unsigned search = next;
      while (search < want.size() && !same_tlp(want[search], got[j])) search++;
      if (search >= want.size()) begin
        error($sformatf(
              "port %0d %s %0d is %s, expected %s",
              port,
              what,
              j,
              got[j].describe(),
              next < want.size() ? want[next].describe() : "nothing more"
              ));
        return;
      end
      if (search != next && !allow_drops) begin
        error(
            $sformatf(
            "port %0d %s %s missing before %s", port, what, want[next].describe(), got[j].describe()
            ));
        return;
      end
      dropped += search - next;
      next = search + 1;
    end
    if (next < want.size() && !allow_drops)
      error($sformatf(
            "port %0d %0d of %0d %s never arrived, first %s",
            port,
            want.size() - next,
            want.size(),
            what,
            want[next].describe()
            ));
    if (allow_drops)
      $display(
          "scoreboard: port %0d %s %0d expected, %0d arrived, %0d dropped",
          port,
          what,
          want.size(),
          got.size(),
          dropped + want.size() - next
      );
  endfunction

  // A request the bridge answered without sending a TLP: DECERR always, SLVERR where the test
  // refuses requests. Under containment an SLVERR request may have sent its TLP before the cut.
  static function bit refused(ikr_axi_transfer transfer, bit allow_drops, bit allow_refused);
    if (!transfer.done) return 0;
    if (transfer.resp == AxiRespDecerr) return 1;
    return transfer.resp == AxiRespSlverr && allow_refused && !allow_drops;
  endfunction

  // Every host write and request reached the partner once, in order, with its bytes
  function void check_host_requests(int port, bit allow_drops = 0, bit allow_refused = 0);
    ikr_tlp want[$];
    ikr_tlp got[$];
    int unsigned mwr_seen;

    // MWr in AW order; writes refused by the bridge send nothing
    for (int i = 0; i < host_writes[port].size(); i++) begin
      ikr_axi_transfer transfer = host_writes[port][i].transfer;
      if (!transfer.done)
        error($sformatf("port %0d write to %016h has no B", port, transfer.address));
      if (transfer.done && transfer.resp == AxiRespDecerr) continue;
      // Containment may cut a write after some of its MWr left, so with drops allowed an
      // SLVERR write may still have sent a prefix of its TLPs
      if (transfer.done && transfer.resp == AxiRespSlverr && !allow_drops) begin
        if (!allow_refused)
          error($sformatf("port %0d write to %016h answered SLVERR", port, transfer.address));
        continue;
      end
      for (int k = 0; k < host_writes[port][i].expected.size(); k++)
      want.push_back(host_writes[port][i].expected[k]);
    end
    for (int unsigned i = completer_base[port]; i < completer[port].writes.size(); i++)
    got.push_back(completer[port].writes[i]);
    match_in_order(port, "MWr", want, got, allow_drops);

    // MRd in AR order
    want.delete();
    got.delete();
    for (int i = 0; i < host_reads[port].size(); i++) begin
      ikr_axi_transfer transfer = host_reads[port][i].transfer;
      if (!transfer.done)
        error($sformatf("port %0d read of %016h has no R", port, transfer.address));
      if (refused(transfer, allow_drops, allow_refused)) continue;
      for (int k = 0; k < host_reads[port][i].expected.size(); k++)
      want.push_back(host_reads[port][i].expected[k]);
    end
    for (int unsigned i = requests_seen_base(port); i < completer[port].requests.size(); i++)
    if (completer[port].requests[i].kind == KindMemRead)
      got.push_back(completer[port].requests[i]);
    match_in_order(port, "MRd", want, got, allow_drops);

    // Configuration requests
    want.delete();
    got.delete();
    for (int i = 0; i < config_writes[port].size(); i++)
    if (!refused(config_writes[port][i].transfer, allow_drops, allow_refused))
      want.push_back(config_writes[port][i].expected[0]);
    for (int unsigned i = requests_seen_base(port); i < completer[port].requests.size(); i++)
    if (completer[port].requests[i].kind == KindCfgWrite)
      got.push_back(completer[port].requests[i]);
    match_in_order(port, "CfgWr", want, got, allow_drops);
    want.delete();
    got.delete();
    for (int i = 0; i < config_reads[port].size(); i++)
    if (!refused(config_reads[port][i].transfer, allow_drops, allow_refused))
      want.push_back(config_reads[port][i].expected[0]);
    for (int unsigned i = requests_seen_base(port); i < completer[port].requests.size(); i++)
    if (completer[port].requests[i].kind == KindCfgRead)
      got.push_back(completer[port].requests[i]);
    match_in_order(port, "CfgRd", want, got, allow_drops);

    // A read issued after a write's B is sent after that write's MWr
    if (allow_drops) return;
    begin
      int unsigned first_mrd  [$];
      int unsigned reader     [$];
      int unsigned mrd_count;
      int unsigned read_index;
      for (int r = 0; r < host_reads[port].size(); r++) begin
        if (refused(host_reads[port][r].transfer, allow_drops, allow_refused)) continue;
        first_mrd.push_back(mrd_count);
        reader.push_back(r);
        mrd_count += host_reads[port][r].expected.size();
      end
      mrd_count = 0;
      for (int unsigned i = received_base(port); i < partner[port].received.size(); i++) begin
        ikr_tlp tlp = partner[port].received[i];
        if (tlp.kind == KindMemWrite) mwr_seen++;
        if (tlp.kind != KindMemRead) continue;
        while (read_index < first_mrd.size() && first_mrd[read_index] < mrd_count) read_index++;
        if (read_index < first_mrd.size() && first_mrd[read_index] == mrd_count &&
            mwr_seen < host_reads[port][reader[read_index]].mwr_needed)
          error($sformatf(
                "port %0d MRd %s passed %0d MWr whose B came before its AR",
                port,
                tlp.describe(),
                host_reads[port][reader[read_index]].mwr_needed - mwr_seen
                ));
        mrd_count++;
      end
    end
  endfunction

  // MWr of host writes answered OKAY that have not reached the partner yet
  function int unsigned posted_owed(int port);
    int unsigned expected;
    int unsigned arrived;
    for (int i = 0; i < host_writes[port].size(); i++)
    if (host_writes[port][i].transfer.done && host_writes[port][i].transfer.resp == AxiRespOkay)
      expected += host_writes[port][i].expected.size();
    arrived = completer[port].writes.size() - completer_base[port];
    return expected > arrived ? expected - arrived : 0;
  endfunction

  function int unsigned requests_seen_base(int port);
    return requests_base[port];
  endfunction

  function int unsigned received_base(int port);
    return received_start[port];
  endfunction

  // Mark the epoch's first request and received TLP, for the end-of-test checks
  function void mark(int port);
    requests_base[port]  = completer[port].requests.size();
    received_start[port] = partner[port].received.size();
    completer_base[port] = completer[port].writes.size();
  endfunction

  // Host read data against the partner's memory; false for an error response
  function void check_host_read(ikr_host_request request, bit allow_error = 0);
    ikr_axi_transfer transfer = request.transfer;
    if (!transfer.done) begin
      error($sformatf("read of %016h has no response", transfer.address));
      return;
    end
    if (transfer.resp != AxiRespOkay) begin
      if (!allow_error)
        error($sformatf("read of %016h answered %0d", transfer.address, transfer.resp));
      return;
    end
    if (transfer.data.size() != transfer.bytes) begin
      error($sformatf(
            "read of %016h returned %0d of %0d bytes",
            transfer.address,
            transfer.data.size(),
            transfer.bytes
            ));
      return;
    end
    foreach (transfer.data[k]) begin
      bit [7:0] want;
      if (request.config_space) begin
        bit [31:0] value = completer[request.port].read_config(
            request.expected[0].address[27:0]
        );
        want = value[8*k+:8];
      end else want = completer[request.port].read_byte(transfer.address + AddrWidth'(k));
      if (transfer.data[k] != want) begin
        error($sformatf(
              "read of %016h byte %0d is %02h, partner memory holds %02h",
              transfer.address,
              k,
              transfer.data[k],
              want
              ));
        return;
      end
    end
  endfunction

  // Partner reads against AXI memory, replaying the partner's earlier writes over the fill. The
  // two links of a port share its memory, so their DMA traffic must keep to addresses of its own.
  function void check_dma_reads(int port, bit allow_missing = 0);
    int unsigned finished;
    for (int i = 0; i < requester[port].finished.size(); i++) begin
      ikr_tlp request = requester[port].finished[i].request;
      int unsigned first;
      int unsigned count;
      bit tracked = 0;
      bit [AddrWidth-1:0] low;
      ikr_tlp touching[$];
      for (int j = 0; j < dma_reads[port].size(); j++)
      if (dma_reads[port][j] == request) tracked = 1;
      if (!tracked) continue;
      finished++;
      if (requester[port].finished[i].failed) begin
        error($sformatf("port %0d DMA read %s failed", port, request.describe()));
        continue;
      end
      ikr_completer::read_span(request, first, count);

      // Writes that touch the read, in list order, picked once per read instead of once per byte
      low = request.address + AddrWidth'(first);
      for (int unsigned w = write_base[port]; w < requester[port].writes.size(); w++) begin
        ikr_tlp write = requester[port].writes[w];
        if (write.address < low + AddrWidth'(count) &&
            write.address + AddrWidth'(write.payload.size()) > low)
          touching.push_back(write);
      end
      for (int unsigned k = 0; k < count; k++) begin
        bit [AddrWidth-1:0] address = request.address + AddrWidth'(first + k);
        bit [7:0] want = epoch_memory[port].exists(
            address
        ) ? epoch_memory[port][address] : ikr_axi_memory::fill_byte(
            address
        );
        bit [7:0] got = requester[port].finished[i].data[k];
        bit later_match = 0;

        // Every earlier write is seen; a later one may pass the read, as posted writes may
        foreach (touching[w]) begin
          ikr_tlp write = touching[w];
          int index = int'(address - write.address);
          if (index < 0 || index >= write.payload.size() || !ikr_completer::byte_enabled(
                  write, index
              ))
            continue;
          if (write.serial < request.serial) want = write.payload[index];
          else if (write.payload[index] == got) later_match = 1;
        end
        if (got != want && !later_match) begin
          error($sformatf(
                "port %0d DMA read %s byte %0d is %02h, memory model gives %02h",
                port,
                request.describe(),
                k,
                requester[port].finished[i].data[k],
                want
                ));
          break;
        end
      end
    end
    if (!allow_missing && finished != dma_reads[port].size())
      error($sformatf(
            "port %0d %0d of %0d DMA reads finished", port, finished, dma_reads[port].size()));
  endfunction

  // Every partner write reached AXI exactly once (order and data were checked per beat)
  function void check_dma_writes(int port, bit allow_drops = 0);
    int unsigned sent = requester[port].writes.size() - write_base[port];
    if (aw_count[port] > sent)
      error($sformatf("port %0d %0d AXI writes for %0d partner writes", port, aw_count[port], sent
            ));
    else if (!allow_drops && (aw_count[port] != sent || b_count[port] != sent))
      error($sformatf(
            "port %0d %0d partner writes, %0d AW and %0d B on AXI",
            port,
            sent,
            aw_count[port],
            b_count[port]
            ));
  endfunction
endclass

// verilator lint_on UNUSEDSIGNAL

// One host MMIO or configuration request as the tests issued it. It lives beside the
// scoreboard, its only user, rather than in a file of its own.
// verilator lint_off DECLFILENAME
class ikr_host_request;
  int port;
  bit config_space;
  ikr_axi_transfer transfer;
  ikr_tlp expected[$];  // TLPs the host bridge chapter gives for it
  int unsigned tlp_end;  // MWr count of the port up to and including this write
  int unsigned mwr_needed;  // MWr of the port that must precede this read
  bit ar_seen;
endclass
// verilator lint_on DECLFILENAME
