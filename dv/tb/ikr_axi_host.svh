// AXI4 host master: queued writes and reads, responses matched by ID in order

class ikr_axi_transfer;
  bit write;
  bit [AxiIdWidth-1:0] id;
  bit [AddrWidth-1:0] address;
  int unsigned bytes;
  bit [7:0] data[$];  // write data, or read data as returned from address on
  bit [1:0] resp;
  bit done;
  longint unsigned issued;
  longint unsigned finished;
  bit [2:0] size = 3'd6;
  bit [BeatBytes-1:0] strobe_mask[$];  // per beat, no mask where empty

  // Beats of 2^size bytes covering [address, address + bytes)
  function int unsigned beats();
    return int'(((address + AddrWidth'(bytes) - 1) >> size) - (address >> size)) + 1;
  endfunction

  // Bytes of one beat that lie in the transfer, [first, last)
  function void beat_span(int unsigned beat, output bit [AddrWidth-1:0] first,
                          output bit [AddrWidth-1:0] last);
    bit [AddrWidth-1:0] container = ((address >> size) + AddrWidth'(beat)) << size;
    first = beat == 0 ? address : container;
    last  = container + (AddrWidth'(1) << size);
    if (last > address + AddrWidth'(bytes)) last = address + AddrWidth'(bytes);
  endfunction
endclass

class ikr_axi_host;
  virtual ikr_axi_if vif;
  ikr_axi_transfer aw_queue[$];
  ikr_axi_transfer w_queue[$];
  ikr_axi_transfer ar_queue[$];
  ikr_axi_transfer b_wait[int][$];
  ikr_axi_transfer r_wait[int][$];
  int unsigned w_beat;
  int unsigned r_beat[int];
  int unsigned outstanding;
  int unsigned ready_rate = 1000;  // B and R ready, per 1,000 cycles
  bit b_hold;  // B ready low while set
  bit r_hold;
  int unsigned protocol_errors;
  longint unsigned cycle;

  function new(virtual ikr_axi_if vif);
    this.vif = vif;
  endfunction

  function ikr_axi_transfer write(bit [AddrWidth-1:0] address, bit [7:0] data[$],
                                  bit [AxiIdWidth-1:0] id);
    ikr_axi_transfer transfer = new();
    transfer.write = 1;
    transfer.id = id;
    transfer.address = address;
    transfer.bytes = data.size();
    transfer.data = data;
    aw_queue.push_back(transfer);
    w_queue.push_back(transfer);
    outstanding++;
    return transfer;
  endfunction

  function ikr_axi_transfer read(bit [AddrWidth-1:0] address, int unsigned bytes,
                                 bit [AxiIdWidth-1:0] id);
    ikr_axi_transfer transfer = new();
    transfer.write = 0;
    transfer.id = id;
    transfer.address = address;
    transfer.bytes = bytes;
    ar_queue.push_back(transfer);
    outstanding++;
    return transfer;
  endfunction

  function ikr_axi_ax_t address_beat(ikr_axi_transfer transfer);
    ikr_axi_ax_t ax;
    ax = '0;
    ax.id = transfer.id;
    ax.addr = transfer.address;
    ax.len = AxiLenWidth'(transfer.beats() - 1);
    ax.size = transfer.size;
    ax.burst = AxiBurstIncr;
    return ax;
  endfunction

  function ikr_axi_w_t data_beat(ikr_axi_transfer transfer, int unsigned beat);
    ikr_axi_w_t w;
    bit [AddrWidth-1:0] base;
    bit [AddrWidth-1:0] first;
    bit [AddrWidth-1:0] last;
    w = '0;
    transfer.beat_span(beat, first, last);
    base = first & ~AddrWidth'(63);
    for (int k = 0; k < 64; k++) begin
      bit [AddrWidth-1:0] address;
      int index;
      address = base + AddrWidth'(k);
      index   = int'(address - transfer.address);
      if (address >= first && address < last) begin
        w.data[8*k+:8] = transfer.data[index];
        w.strb[k] = 1'b1;
      end
    end
    if (beat < transfer.strobe_mask.size()) w.strb &= transfer.strobe_mask[beat];
    w.last = beat == transfer.beats() - 1;
    return w;
  endfunction

  function void error(string what);
    protocol_errors++;
    $error("host AXI: %s", what);
  endfunction

  // One clock: take handshakes of this edge, then drive the next cycle
  function void step();
    ikr_axi_req_t req;
    ikr_axi_resp_t resp;
    ikr_axi_transfer transfer;
    int id;
    bit b_open;
    bit r_open;
    cycle++;
    req  = vif.req;
    resp = vif.resp;

    if (req.aw_valid && resp.aw_ready) begin
      transfer = aw_queue.pop_front();
      transfer.issued = cycle;
      b_wait[int'(transfer.id)].push_back(transfer);
    end
    if (req.w_valid && resp.w_ready) begin
      w_beat++;
      if (req.w.last) begin
        void'(w_queue.pop_front());
        w_beat = 0;
      end
    end
    if (req.ar_valid && resp.ar_ready) begin
      transfer = ar_queue.pop_front();
      transfer.issued = cycle;
      r_wait[int'(transfer.id)].push_back(transfer);
    end
    if (resp.b_valid && req.b_ready) begin
      id = int'(resp.b.id);
      if (!b_wait.exists(id) || b_wait[id].size() == 0) error($sformatf("B for idle ID %02h", id));
      else begin
        transfer = b_wait[id].pop_front();
        transfer.resp = resp.b.resp;
        transfer.done = 1;
        transfer.finished = cycle;
        outstanding--;
      end
    end
    if (resp.r_valid && req.r_ready) begin
      id = int'(resp.r.id);
      if (!r_wait.exists(id) || r_wait[id].size() == 0) error($sformatf("R for idle ID %02h", id));
      else begin
        bit [AddrWidth-1:0] base;
        bit [AddrWidth-1:0] first;
        bit [AddrWidth-1:0] last;
        transfer = r_wait[id][0];
        if (!r_beat.exists(id)) r_beat[id] = 0;
        transfer.beat_span(r_beat[id], first, last);
        base = first & ~AddrWidth'(63);
        for (int k = 0; k < 64; k++) begin
          bit [AddrWidth-1:0] address;
          address = base + AddrWidth'(k);
          if (address >= first && address < last) transfer.data.push_back(resp.r.data[8*k+:8]);
        end
        if (resp.r.resp != AxiRespOkay || r_beat[id] == 0) transfer.resp |= resp.r.resp;
        r_beat[id]++;
        if (resp.r.last != (r_beat[id] == transfer.beats()))
          error($sformatf("R last on beat %0d of %0d, ID %02h", r_beat[id], transfer.beats(), id));
        if (resp.r.last) begin
          void'(r_wait[id].pop_front());
          r_beat[id] = 0;
          transfer.done = 1;
          transfer.finished = cycle;
          outstanding--;
        end
      end
    end

    // Drive
    vif.req.aw_valid <= aw_queue.size() != 0;
    if (aw_queue.size() != 0) vif.req.aw <= address_beat(aw_queue[0]);
    vif.req.w_valid <= w_queue.size() != 0;
    if (w_queue.size() != 0) vif.req.w <= data_beat(w_queue[0], w_beat);
    vif.req.ar_valid <= ar_queue.size() != 0;
    if (ar_queue.size() != 0) vif.req.ar <= address_beat(ar_queue[0]);
    // Draw both every cycle, so that a hold leaves the host's random stream as it was
    b_open = $urandom_range(999) < ready_rate;
    r_open = $urandom_range(999) < ready_rate;
    vif.req.b_ready <= b_open && !b_hold;
    vif.req.r_ready <= r_open && !r_hold;
  endfunction

  task run();
    vif.req <= '0;
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask
endclass
