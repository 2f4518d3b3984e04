// AXI4 memory slave on a DMA master: random ready, in-order responses, write log

class ikr_axi_memory;
  typedef struct {
    ikr_axi_ax_t ax;
    int unsigned beat;
    longint unsigned due;
  } burst_t;

  typedef struct {
    bit [AddrWidth-1:0] address;
    bit [7:0] data;
    bit [AxiIdWidth-1:0] id;
    longint unsigned cycle;
  } byte_write_t;

  string name;
  virtual ikr_axi_if vif;
  int unsigned ready_rate = 800;  // per 1,000 cycles
  int unsigned latency_min = 1;
  int unsigned latency_max = 20;
  bit [1:0] write_resp = AxiRespOkay;

  bit [7:0] memory[bit [AddrWidth-1:0]];
  typedef struct {
    bit [AddrWidth-1:0] address;
    longint unsigned aw_cycle;
    longint unsigned b_cycle;
  } burst_log_t;

  byte_write_t writes[$];
  burst_log_t bursts[$];  // every write burst in AW order
  int unsigned b_logged;
  ikr_axi_ax_t reads[$];
  burst_t aw_queue[$];
  ikr_axi_w_t w_queue[$];
  burst_t b_queue[$];
  burst_t r_queue[$];
  int unsigned protocol_errors;
  int unsigned writes_done;
  int unsigned reads_done;
  longint unsigned cycle;

  function new(string name, virtual ikr_axi_if vif);
    this.name = name;
    this.vif  = vif;
  endfunction

  static function bit [7:0] fill_byte(bit [AddrWidth-1:0] address);
    return address[7:0] ^ address[19:12] ^ 8'hC3;
  endfunction

  function bit [7:0] read_byte(bit [AddrWidth-1:0] address);
    return memory.exists(address) ? memory[address] : fill_byte(address);
  endfunction

  function bit [AddrWidth-1:0] beat_address(ikr_axi_ax_t ax, int unsigned beat);
    bit [AddrWidth-1:0] size_bytes;
    size_bytes = AddrWidth'(1) << ax.size;
    if (ax.burst == AxiBurstFixed) return ax.addr;
    return (ax.addr & ~(size_bytes - 1)) + AddrWidth'(beat) * size_bytes;
  endfunction

  function void error(string what);
    protocol_errors++;
    $error("%s: %s", name, what);
  endfunction

  function void step();
    ikr_axi_req_t req;
    ikr_axi_resp_t resp;
    burst_t burst;
    cycle++;
    req  = vif.req;
    resp = vif.resp;

    // Handshakes of this edge
    if (req.aw_valid && resp.aw_ready) begin
      burst.ax   = req.aw;
      burst.beat = 0;
      burst.due  = 0;
      if (req.aw.burst != AxiBurstIncr) error($sformatf("AW burst type %0d", req.aw.burst));
      if (((req.aw.addr & 64'hFFF) + (64'(req.aw.len) + 1) * (64'd1 << req.aw.size)) > 64'h1000 + (req.aw.addr & ((64'd1 << req.aw.size) - 1)))
        error($sformatf("AW crosses 4 KB: %016h len %0d", req.aw.addr, req.aw.len));
      aw_queue.push_back(burst);
      bursts.push_back('{address: req.aw.addr, aw_cycle: cycle, b_cycle: 0});
    end
    if (req.w_valid && resp.w_ready) w_queue.push_back(req.w);
    if (req.ar_valid && resp.ar_ready) begin
      burst.ax   = req.ar;
      burst.beat = 0;
      burst.due  = cycle + longint'($urandom_range(latency_max, latency_min));
      reads.push_back(req.ar);
      r_queue.push_back(burst);
    end
    if (resp.b_valid && req.b_ready) begin
      void'(b_queue.pop_front());
      bursts[b_logged].b_cycle = cycle;
      b_logged++;
      writes_done++;
    end
    if (resp.r_valid && req.r_ready) begin
      r_queue[0].beat++;
      if (r_queue[0].beat == int'(r_queue[0].ax.len) + 1) begin
        void'(r_queue.pop_front());
        reads_done++;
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
    vif.resp.aw_ready <= $urandom_range(999) < ready_rate;
    vif.resp.w_ready  <= $urandom_range(999) < ready_rate;
    vif.resp.ar_ready <= $urandom_range(999) < ready_rate;
    if (b_queue.size() != 0 && b_queue[0].due <= cycle) begin
      ikr_axi_b_t b;
      b.id   = b_queue[0].ax.id;
      b.resp = write_resp;
      vif.resp.b <= b;
      vif.resp.b_valid <= 1'b1;
    end else vif.resp.b_valid <= 1'b0;
    if (r_queue.size() != 0 && r_queue[0].due <= cycle) begin
      ikr_axi_r_t r;
      bit [AddrWidth-1:0] base;
      r = '0;
      r.id = r_queue[0].ax.id;
      base = beat_address(r_queue[0].ax, r_queue[0].beat) & ~AddrWidth'(63);
      for (int k = 0; k < 64; k++) r.data[8*k+:8] = read_byte(base + AddrWidth'(k));
      r.resp = AxiRespOkay;
      r.last = r_queue[0].beat == int'(r_queue[0].ax.len);
      vif.resp.r <= r;
      vif.resp.r_valid <= 1'b1;
    end else vif.resp.r_valid <= 1'b0;
  endfunction

  task run();
    vif.resp <= '0;
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask
endclass
