// AXI4 memory slave on a port's DMA master: random ready and latency, responses in order per ID,
// R beats of different IDs interleaved, write log

class ikr_axi_memory;
  typedef struct {
    ikr_dma_ax_t ax;
    int unsigned beat;
    longint unsigned due;
    int unsigned serial;
  } burst_t;

  typedef struct {
    bit [AddrWidth-1:0] address;
    bit [7:0] data;
    bit [DmaIdWidth-1:0] id;
    longint unsigned cycle;
  } byte_write_t;

  typedef struct {
    bit [AddrWidth-1:0] address;
    longint unsigned aw_cycle;
    longint unsigned b_cycle;
    bit [DmaIdWidth-1:0] id;
    int unsigned serial;
  } burst_log_t;

  string name;
  virtual ikr_dma_if vif;

  // Backpressure per 1,000 cycles; a channel's own rate below zero takes ready_rate
  int unsigned ready_rate = 800;
  int aw_ready_rate = -1;
  int w_ready_rate = -1;
  int ar_ready_rate = -1;
  int unsigned latency_min = 1;  // cycles from AR, or from the last W beat, to the response
  int unsigned latency_max = 20;
  int unsigned r_gap_rate = 0;  // R valid low between beats, per 1,000 cycles
  bit interleave = 1'b1;  // R beats of different IDs mix, B of different IDs pass each other
  bit [1:0] write_resp = AxiRespOkay;

  bit [7:0] memory[bit [AddrWidth-1:0]];
  byte_write_t writes[$];
  burst_log_t bursts[$];  // every write burst in AW order
  int unsigned b_logged;  // bursts before this one all have their B
  ikr_dma_ax_t reads[$];
  burst_t aw_queue[$];
  ikr_axi_w_t w_queue[$];
  burst_t b_queue[$];  // in the order of their last W beat
  burst_t r_queue[$];  // in AR order
  int unsigned protocol_errors;
  int unsigned writes_done;
  int unsigned reads_done;
  int unsigned interleaved_beats;  // R beats whose ID differs from the beat before, mid-burst
  int unsigned passed_b;  // B sent ahead of an older write of another ID
  int unsigned next_serial;
  longint unsigned cycle;

  // Serial of the response on offer on R and B, held until its handshake or until a test drops it
  int r_offered = -1;
  int b_offered = -1;
  bit [DmaIdWidth-1:0] last_r_id;
  bit r_open;  // a burst has beats left after the last beat sent

  function new(string name, virtual ikr_dma_if vif);
    this.name = name;
    this.vif  = vif;
  endfunction

  static function bit [7:0] fill_byte(bit [AddrWidth-1:0] address);
    return address[7:0] ^ address[19:12] ^ 8'hC3;
  endfunction

  function bit [7:0] read_byte(bit [AddrWidth-1:0] address);
    return memory.exists(address) ? memory[address] : fill_byte(address);
  endfunction

  function bit [AddrWidth-1:0] beat_address(ikr_dma_ax_t ax, int unsigned beat);
    bit [AddrWidth-1:0] size_bytes;
    size_bytes = AddrWidth'(1) << ax.size;
    if (ax.burst == AxiBurstFixed) return ax.addr;
    return (ax.addr & ~(size_bytes - 1)) + AddrWidth'(beat) * size_bytes;
  endfunction

  function void error(string what);
    protocol_errors++;
    $error("%s: %s", name, what);
  endfunction

  function bit ready_draw(int rate);
    return $urandom_range(999) < (rate < 0 ? ready_rate : rate);
  endfunction

  function burst_t response(bit read, int index);
    return read ? r_queue[index] : b_queue[index];
  endfunction

  function int responses(bit read);
    return read ? r_queue.size() : b_queue.size();
  endfunction

  // Oldest response of each ID that is due; the one to send is the oldest of them unless
  // interleaving draws another
  function int pick_due(bit read);
    int candidates[$];
    bit [DmaIdWidth-1:0] seen[$];
    for (int i = 0; i < responses(read); i++) begin
      burst_t entry = response(read, i);
      bit older = 0;
      foreach (seen[j]) if (seen[j] == entry.ax.id) older = 1;
      if (older) continue;
      seen.push_back(entry.ax.id);
      if (entry.due <= cycle) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    if (candidates.size() == 1 || !interleave) return candidates[0];
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function int oldest_of(bit read, bit [DmaIdWidth-1:0] id);
    for (int i = 0; i < responses(read); i++) if (response(read, i).ax.id == id) return i;
    return -1;
  endfunction

  function bit offered(bit read, int serial);
    if (serial < 0) return 0;
    for (int i = 0; i < responses(read); i++) if (response(read, i).serial == serial) return 1;
    return 0;
  endfunction

  function void log_b(int unsigned serial);
    for (int unsigned i = b_logged; i < bursts.size(); i++)
    if (bursts[i].serial == serial) begin
      bursts[i].b_cycle = cycle;
      break;
    end
    while (b_logged < bursts.size() && bursts[b_logged].b_cycle != 0) b_logged++;
  endfunction

  function void step();
    ikr_dma_req_t req;
    ikr_dma_resp_t resp;
    burst_t burst;
    int at;
    cycle++;
    req  = vif.req;
    resp = vif.resp;

    // Handshakes of this edge
    if (req.aw_valid && resp.aw_ready) begin
      burst.ax = req.aw;
      burst.beat = 0;
      burst.due = 0;
      burst.serial = next_serial++;
      if (req.aw.burst != AxiBurstIncr) error($sformatf("AW burst type %0d", req.aw.burst));
      if (((req.aw.addr & 64'hFFF) + (64'(req.aw.len) + 1) * (64'd1 << req.aw.size)) > 64'h1000 + (req.aw.addr & ((64'd1 << req.aw.size) - 1)))
        error($sformatf("AW crosses 4 KB: %016h len %0d", req.aw.addr, req.aw.len));
      aw_queue.push_back(burst);
      bursts.push_back('{address: req.aw.addr, aw_cycle: cycle, b_cycle: 0, id: req.aw.id,
                       serial: burst.serial});
    end
    if (req.w_valid && resp.w_ready) w_queue.push_back(req.w);
    if (req.ar_valid && resp.ar_ready) begin
      burst.ax = req.ar;
      burst.beat = 0;
      burst.due = cycle + longint'($urandom_range(latency_max, latency_min));
      burst.serial = next_serial++;
      reads.push_back(req.ar);
      r_queue.push_back(burst);
    end
    if (resp.b_valid && req.b_ready) begin
      b_offered = -1;
      at = oldest_of(0, resp.b.id);
      if (at >= 0) begin
        if (at != 0 && b_queue[0].ax.id != resp.b.id) passed_b++;
        log_b(b_queue[at].serial);
        b_queue.delete(at);
        writes_done++;
      end
    end
    if (resp.r_valid && req.r_ready) begin
      r_offered = -1;
      at = oldest_of(1, resp.r.id);
      if (at >= 0) begin
        if (r_open && resp.r.id != last_r_id) interleaved_beats++;
        last_r_id = resp.r.id;
        r_queue[at].beat++;
        r_open = r_queue[at].beat != int'(r_queue[at].ax.len) + 1;
        if (!r_open) begin
          r_queue.delete(at);
          reads_done++;
        end
      end
    end

    // Write data into memory once its address is known
    while (aw_queue.size() != 0 && w_queue.size() != 0) begin
      ikr_axi_w_t w;
      bit [AddrWidth-1:0] base;
      w = w_queue.pop_front();
      base = beat_address(aw_queue[0].ax, aw_queue[0].beat) & ~AddrWidth'(63);
      for (int k = 0; k < 64; k++)
      if (w.strb[k]) begin
        byte_write_t entry;
        entry.address = base + AddrWidth'(k);
        entry.data = w.data[8*k+:8];
        entry.id = aw_queue[0].ax.id;
        entry.cycle = cycle;
        memory[entry.address] = entry.data;
        writes.push_back(entry);
      end
      aw_queue[0].beat++;
      if (w.last != (aw_queue[0].beat == int'(aw_queue[0].ax.len) + 1))
        error($sformatf("W last on beat %0d of %0d", aw_queue[0].beat, aw_queue[0].ax.len + 1));
      if (w.last) begin
        burst = aw_queue.pop_front();
        burst.due = cycle + longint'($urandom_range(latency_max, latency_min));
        b_queue.push_back(burst);
      end
    end

    // Drive
    vif.resp.aw_ready <= ready_draw(aw_ready_rate);
    vif.resp.w_ready  <= ready_draw(w_ready_rate);
    vif.resp.ar_ready <= ready_draw(ar_ready_rate);
    drive_b();
    drive_r();
  endfunction

  // A response offered stays until taken; the next one is picked only after that
  function void drive_b();
    ikr_dma_b_t b;
    int at;
    if (offered(0, b_offered)) return;
    at = pick_due(0);
    if (at < 0) begin
      vif.resp.b_valid <= 1'b0;
      return;
    end
    b.id   = b_queue[at].ax.id;
    b.resp = write_resp;
    vif.resp.b <= b;
    vif.resp.b_valid <= 1'b1;
    b_offered = b_queue[at].serial;
  endfunction

  function void drive_r();
    ikr_dma_r_t r;
    bit [AddrWidth-1:0] base;
    int at;
    if (offered(1, r_offered)) return;
    at = -1;
    if (r_gap_rate == 0 || $urandom_range(999) >= r_gap_rate) at = pick_due(1);
    if (at < 0) begin
      vif.resp.r_valid <= 1'b0;
      return;
    end
    r = '0;
    r.id = r_queue[at].ax.id;
    base = beat_address(r_queue[at].ax, r_queue[at].beat) & ~AddrWidth'(63);
    for (int k = 0; k < 64; k++) r.data[8*k+:8] = read_byte(base + AddrWidth'(k));
    r.resp = AxiRespOkay;
    r.last = r_queue[at].beat == int'(r_queue[at].ax.len);
    vif.resp.r <= r;
    vif.resp.r_valid <= 1'b1;
    r_offered = r_queue[at].serial;
  endfunction

  task run();
    vif.resp <= '0;
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask
endclass
