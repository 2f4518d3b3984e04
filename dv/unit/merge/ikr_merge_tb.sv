// Unit testbench of the DMA master merge
`timescale 1ns / 100ps

interface ikr_merge_core_if (
    input logic clk
);
  ikr_pkg::ikr_axi_req_t req;
  ikr_pkg::ikr_axi_resp_t resp;
  logic reset_request;
  logic in_reset;
  logic drain_hold;
  logic outstanding;
endinterface

interface ikr_merge_port_if (
    input logic clk
);
  ikr_pkg::ikr_dma_req_t  req;
  ikr_pkg::ikr_dma_resp_t resp;
endinterface

module ikr_merge_tb;
  import ikr_pkg::*;

  parameter bit Lite = 1'b0;

  localparam ikr_cfg_t Cfg = Lite ? IkrLiteCfg : IkrDefaultCfg;
  localparam int unsigned PortIds = 1 << DmaIdWidth;
  localparam int unsigned MaxLen = (1 << AxiLenWidth) - 1;
  localparam int unsigned DrainSettleCycles = 4;
  localparam longint unsigned PhaseCycleLimit = 400000;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;
  ikr_axi_req_t [LinkCount-1:0] core_req;
  ikr_axi_resp_t [LinkCount-1:0] core_resp;
  logic [LinkCount-1:0] core_in_reset;
  logic [LinkCount-1:0] drain_hold;
  logic [LinkCount-1:0] core_outstanding;

  ikr_merge_core_if core_a (clk);
  ikr_merge_core_if core_b (clk);
  ikr_merge_port_if port (clk);

  assign core_req[0] = core_a.req;
  assign core_req[1] = core_b.req;
  assign core_a.resp = core_resp[0];
  assign core_b.resp = core_resp[1];
  assign core_in_reset = {core_b.in_reset, core_a.in_reset};
  assign core_a.drain_hold = drain_hold[0];
  assign core_b.drain_hold = drain_hold[1];
  assign core_a.outstanding = core_outstanding[0];
  assign core_b.outstanding = core_outstanding[1];

  ikr_dma_merge #(
      .Cfg(Cfg)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .core_req        (core_req),
      .core_resp       (core_resp),
      .core_in_reset   (core_in_reset),
      .drain_hold      (drain_hold),
      .core_outstanding(core_outstanding),
      .port_req        (port.req),
      .port_resp       (port.resp)
  );

  always #1 clk = !clk;

  // Core port reset as the link core has it: synchronous hold, release two edges after the hold
  // falls, asynchronous on rst_n
  logic [1:0] chain_a;
  logic [1:0] chain_b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_a <= '0;
      chain_b <= '0;
    end else begin
      chain_a <= (core_a.reset_request || drain_hold[0]) ? 2'b00 : {chain_a[0], 1'b1};
      chain_b <= (core_b.reset_request || drain_hold[1]) ? 2'b00 : {chain_b[0], 1'b1};
    end
  end

  assign core_a.in_reset = !chain_a[1];
  assign core_b.in_reset = !chain_b[1];

  // ---------------------------------------------------------------------------
  // Common state and checks
  // ---------------------------------------------------------------------------
  longint unsigned cycle;
  int unsigned errors;
  int unsigned phase_errors;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    errors++;
    phase_errors++;
    if (phase_errors <= 10) begin
      $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endfunction

  // Read data and response of a beat, known to the slave and to the checking core alike
  function automatic logic [BeatWidth-1:0] read_data(longint unsigned address, int unsigned beat);
    logic [BeatWidth-1:0] data;
    for (int unsigned word = 0; word < BeatWidth / 32; word++) begin
      data[32*word+:32] = (address[43:12] * 32'h9E37_79B1) ^ (32'(beat) << 16) ^ 32'(word * 7919);
    end
    return data;
  endfunction

  function automatic logic [1:0] read_resp(longint unsigned address, int unsigned beat);
    return ((address[19:12] ^ 8'(beat)) == 8'h2A) ? AxiRespSlverr : AxiRespOkay;
  endfunction

  // ---------------------------------------------------------------------------
  // Knobs
  // ---------------------------------------------------------------------------
  class merge_core_knobs_c;
    bit streaming;
    bit always_ready;
    bit sweep;  // writes take lengths whose reset positions are not all hit yet
    bit junk_in_reset;
    rand int unsigned ar_percent;
    rand int unsigned aw_percent;
    rand int unsigned w_percent;
    rand int unsigned response_ready_percent;
    rand int unsigned id_count;
    rand int unsigned long_percent;

    constraint c_rates {
      ar_percent inside {[3 : 60]};
      aw_percent inside {[3 : 40]};
      w_percent inside {[40 : 100]};
      id_count inside {[1 : 16]};
      long_percent inside {[0 : 8]};
      always_ready -> response_ready_percent == 100;
      !always_ready -> response_ready_percent inside {[60 : 99]};
      streaming -> w_percent == 100 && aw_percent >= 20;
    }
  endclass

  class merge_port_knobs_c;
    bit streaming;
    rand int unsigned ar_ready_percent;
    rand int unsigned aw_ready_percent;
    rand int unsigned w_ready_percent;
    rand int unsigned r_percent;
    rand int unsigned b_percent;
    rand int unsigned r_delay_max;
    rand int unsigned b_delay_max;

    constraint c_rates {
      ar_ready_percent inside {[20 : 100]};
      aw_ready_percent inside {[20 : 100]};
      w_ready_percent inside {[30 : 100]};
      r_percent inside {[30 : 100]};
      b_percent inside {[20 : 100]};
      r_delay_max inside {[1 : 80]};
      b_delay_max inside {[1 : 60]};
      streaming -> w_ready_percent == 100 && aw_ready_percent == 100;
    }
  endclass

  // ---------------------------------------------------------------------------
  // One read or write burst of a core
  // ---------------------------------------------------------------------------
  class merge_burst_c;
    int unsigned id_count;
    int forced_len = -1;
    rand logic [AxiIdWidth-1:0] id;
    rand logic [AxiLenWidth-1:0] len;
    bit long_burst;

    constraint c_id {32'(id) < id_count;}
    constraint c_len {
      forced_len >= 0 -> 32'(len) == forced_len;
      forced_len < 0 && long_burst -> len >= 8'd16;
      forced_len < 0 && !long_burst -> len <= 8'd15;
    }

    int unsigned core;
    int unsigned epoch;
    longint unsigned address;
    bit is_write;
    // Write: beats as the core sent them, and what the port saw
    logic [BeatWidth-1:0] data[$];
    logic [BeatBytes-1:0] strb[$];
    int unsigned port_beats;
    bit truncated;
    bit b_sent;
    logic [1:0] b_resp;
    longint unsigned due;
    // Read: beats returned at the port and received by the core
    int unsigned beats_returned;
    int unsigned beats_received;

    function ikr_axi_ax_t ax();
      ikr_axi_ax_t value = '0;
      value.id = id;
      value.addr = address;
      value.len = len;
      value.size = 3'($clog2(BeatBytes));
      value.burst = AxiBurstIncr;
      value.cache = 4'(address[15:12]);
      value.prot = 3'(address[18:16]);
      value.qos = 4'(address[22:19]);
      value.region = 4'(address[26:23]);
      return value;
    endfunction

    function bit same_as(ikr_dma_ax_t port_ax);
      ikr_axi_ax_t expected = ax();
      return port_ax.id == {1'(core), expected.id} && port_ax.addr == expected.addr
          && port_ax.len == expected.len && port_ax.size == expected.size
          && port_ax.burst == expected.burst && port_ax.lock == expected.lock
          && port_ax.cache == expected.cache && port_ax.prot == expected.prot
          && port_ax.qos == expected.qos && port_ax.region == expected.region;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Scoreboard shared by the cores and the slave
  // ---------------------------------------------------------------------------
  merge_burst_c taken_reads[LinkCount][$];  // taken by the merge, not yet on the port
  merge_burst_c taken_writes[LinkCount][$];
  merge_burst_c w_order[$];  // writes in the order the merge took their AWs
  int unsigned port_open_reads[LinkCount];  // taken, RLAST not yet on the port
  int unsigned port_open_writes[LinkCount];  // taken, B not yet on the port
  int unsigned serial;
  int unsigned reset_positions[MaxLen+1][MaxLen+2];
  int unsigned resets_with_reads;
  int unsigned resets_total;
  int unsigned bubbles_checked;
  int unsigned sunk_r_beats;
  int unsigned sunk_b;

  // ---------------------------------------------------------------------------
  // Core master
  // ---------------------------------------------------------------------------
  class merge_core_c;
    virtual ikr_merge_core_if vif;
    int unsigned index;
    merge_core_knobs_c knobs;
    int unsigned epoch;
    int unsigned reads_target;
    int unsigned writes_target;
    int unsigned reads_made;
    int unsigned writes_made;
    int unsigned reads_done;
    int unsigned writes_done;
    merge_burst_c ar_burst;
    merge_burst_c aw_burst;
    merge_burst_c w_jobs[$];  // writes presented or taken whose W is unfinished, in order
    merge_burst_c reads_open[$];
    merge_burst_c writes_open[$];
    bit ar_taken;
    bit aw_taken;
    bit w_taken;
    bit was_in_reset;
    bit reset_seen;

    function new(virtual ikr_merge_core_if vif, int unsigned index);
      this.vif = vif;
      this.index = index;
      knobs = new();
    endfunction

    function void clear();
      ar_burst = null;
      aw_burst = null;
      w_jobs.delete();
      reads_open.delete();
      writes_open.delete();
      reads_made = 0;
      writes_made = 0;
      reads_done = 0;
      writes_done = 0;
      ar_taken = 0;
      aw_taken = 0;
      w_taken = 0;
      was_in_reset = 1;
      vif.req = '0;
    endfunction

    function merge_burst_c make(bit is_write);
      merge_burst_c burst = new();
      burst.id_count   = knobs.id_count;
      burst.long_burst = ($urandom_range(0, 99) < knobs.long_percent);
      if (is_write && knobs.sweep) begin
        burst.forced_len = open_length();
      end
      if (burst.randomize() == 0) begin
        fail("burst randomization");
      end
      burst.core = index;
      burst.epoch = epoch;
      burst.is_write = is_write;
      burst.address = 64'h0000_0100_0000_0000 * (index + 1) + 64'h1000 * serial;
      serial++;
      return burst;
    endfunction

    function int open_length();
      int lengths[$];
      for (int len = 0; len <= 15; len++) begin
        for (int position = 0; position <= len; position++) begin
          if (reset_positions[len][position] == 0) begin
            lengths.push_back(len);
            break;
          end
        end
      end
      if (lengths.size() == 0) begin
        return -1;
      end
      return lengths[$urandom_range(0, lengths.size()-1)];
    endfunction

    // A reset ends the core's epoch: nothing it presented is taken any more, and every answer
    // for an earlier request is sunk by the merge
    function void enter_reset();
      merge_burst_c head = null;
      resets_total++;
      foreach (w_jobs[job]) begin
        if (w_jobs[job].core == index && head == null && is_taken(w_jobs[job])) begin
          head = w_jobs[job];
        end
      end
      if (head != null) begin
        reset_positions[head.len][head.data.size()]++;
      end
      if (reads_open.size() != 0) begin
        resets_with_reads++;
      end
      foreach (w_jobs[job]) begin
        if (is_taken(w_jobs[job]) && w_jobs[job].data.size() <= w_jobs[job].len) begin
          w_jobs[job].truncated = 1;
        end
      end
      // The merge finishes the bursts left over, which the port side checks
      for (int entry = w_order.size() - 1; entry >= 0; entry--) begin
        if (w_order[entry].core == index) begin
          w_order.delete(entry);
        end
      end
      epoch++;
      ar_burst = null;
      aw_burst = null;
      w_jobs.delete();
      reads_open.delete();
      writes_open.delete();
      ar_taken = 0;
      aw_taken = 0;
      w_taken  = 0;
    endfunction

    function bit is_taken(merge_burst_c burst);
      return burst != aw_burst;
    endfunction

    function void drive(bit generate_new);
      if (vif.in_reset) begin
        if (!was_in_reset) begin
          enter_reset();
        end
        was_in_reset = 1;
        // A bridge in reset drives nothing, but the merge must not trust that
        vif.req = '0;
        if (knobs.junk_in_reset) begin
          vif.req.ar_valid = $urandom_range(0, 1);
          vif.req.aw_valid = $urandom_range(0, 1);
          vif.req.w_valid = $urandom_range(0, 1);
          vif.req.w.strb = {$urandom, $urandom};
          vif.req.w.data[31:0] = $urandom;
          vif.req.w.last = $urandom_range(0, 1);
        end
        return;
      end
      if (was_in_reset) begin
        vif.req = '0;
      end
      was_in_reset = 0;

      // AR
      if (ar_taken) begin
        vif.req.ar_valid = 1'b0;
        ar_taken = 0;
      end
      if (!vif.req.ar_valid && generate_new && reads_made < reads_target && $urandom_range(
              0, 99
          ) < knobs.ar_percent) begin
        ar_burst = make(0);
        reads_made++;
        vif.req.ar = ar_burst.ax();
        vif.req.ar_valid = 1'b1;
      end

      // AW
      if (aw_taken) begin
        vif.req.aw_valid = 1'b0;
        aw_taken = 0;
      end
      if (!vif.req.aw_valid && generate_new && writes_made < writes_target && $urandom_range(
              0, 99
          ) < knobs.aw_percent) begin
        aw_burst = make(1);
        writes_made++;
        vif.req.aw = aw_burst.ax();
        vif.req.aw_valid = 1'b1;
        w_jobs.push_back(aw_burst);
      end

      // W, possibly ahead of its AW as AXI allows
      if (w_taken) begin
        vif.req.w_valid = 1'b0;
        w_taken = 0;
      end
      if (!vif.req.w_valid && w_jobs.size() != 0 && $urandom_range(0, 99) < knobs.w_percent) begin
        merge_burst_c job = w_jobs[0];
        for (int unsigned word = 0; word < BeatWidth / 32; word++) begin
          vif.req.w.data[32*word+:32] = $urandom;
        end
        vif.req.w.strb  = {$urandom, $urandom} | 64'h1;
        vif.req.w.last  = (job.data.size() == job.len);
        vif.req.w_valid = 1'b1;
      end

      vif.req.r_ready = ($urandom_range(0, 99) < knobs.response_ready_percent);
      vif.req.b_ready = ($urandom_range(0, 99) < knobs.response_ready_percent);
    endfunction

    // With W always ready on the port, the head burst's beats must flow without a gap. Checked
    // for both cores before either takes its beat of the cycle.
    function void check_bubble();
      if (!vif.in_reset && knobs.streaming && vif.req.w_valid && w_jobs.size() != 0
          && w_order.size() != 0 && w_order[0] == w_jobs[0] && aw_burst != w_jobs[0]) begin
        bubbles_checked++;
        if (!vif.resp.w_ready) begin
          fail($sformatf("core %0d: bubble on W", index));
        end
      end
    endfunction

    function void observe(ref int unsigned last_ar_core, ref int unsigned last_aw_core,
                          input bit ar_contended, input bit aw_contended);
      if (vif.in_reset) begin
        if (vif.resp.r_valid || vif.resp.b_valid) begin
          fail($sformatf("core %0d: response presented in reset", index));
        end
        if (vif.resp.ar_ready || vif.resp.aw_ready || vif.resp.w_ready) begin
          fail($sformatf("core %0d: ready in reset", index));
        end
        return;
      end

      // W first, so that an AW taken in this cycle does not count for W yet
      if (vif.req.w_valid && vif.resp.w_ready) begin
        merge_burst_c job = w_jobs[0];
        if (aw_burst == job) begin
          fail($sformatf("core %0d: W taken ahead of its AW", index));
        end
        if (w_order.size() == 0 || w_order[0] != job) begin
          fail($sformatf("core %0d: W taken out of AW order", index));
        end
        job.data.push_back(vif.req.w.data);
        job.strb.push_back(vif.req.w.strb);
        w_taken = 1;
        if (job.data.size() == job.len + 1) begin
          void'(w_jobs.pop_front());
          void'(w_order.pop_front());
        end
      end

      if (vif.req.ar_valid && vif.resp.ar_ready) begin
        if (ar_contended && last_ar_core == index) begin
          fail($sformatf("core %0d: AR won twice in a row against a waiting core", index));
        end
        last_ar_core = index;
        ar_taken = 1;
        reads_open.push_back(ar_burst);
        taken_reads[index].push_back(ar_burst);
        port_open_reads[index]++;
        ar_burst = null;
      end

      if (vif.req.aw_valid && vif.resp.aw_ready) begin
        if (aw_contended && last_aw_core == index) begin
          fail($sformatf("core %0d: AW won twice in a row against a waiting core", index));
        end
        last_aw_core = index;
        aw_taken = 1;
        writes_open.push_back(aw_burst);
        taken_writes[index].push_back(aw_burst);
        w_order.push_back(aw_burst);
        port_open_writes[index]++;
        aw_burst = null;
      end

      // R by ID, in order per ID
      if (vif.resp.r_valid) begin
        merge_burst_c read = null;
        foreach (reads_open[entry]) begin
          if (read == null && reads_open[entry].id == vif.resp.r.id) begin
            read = reads_open[entry];
          end
        end
        if (read == null) begin
          fail($sformatf("core %0d: R for ID %0d with no read open", index, vif.resp.r.id));
        end else if (vif.req.r_ready) begin
          if (read.beats_received >= read.beats_returned) begin
            fail($sformatf("core %0d: R beat the port never carried", index));
          end
          if (vif.resp.r.data != read_data(
                  read.address, read.beats_received
              ) || vif.resp.r.resp != read_resp(
                  read.address, read.beats_received
              )) begin
            fail($sformatf(
                 "core %0d: R beat %0d of read %h wrong", index, read.beats_received, read.address
                 ));
          end
          if (vif.resp.r.last != (read.beats_received == read.len)) begin
            fail($sformatf("core %0d: RLAST wrong", index));
          end
          read.beats_received++;
          if (read.beats_received == read.len + 1) begin
            reads_done++;
            foreach (reads_open[entry]) begin
              if (reads_open[entry] == read) begin
                reads_open.delete(entry);
                break;
              end
            end
          end
        end
      end

      // B by ID, in order per ID
      if (vif.resp.b_valid) begin
        merge_burst_c write = null;
        foreach (writes_open[entry]) begin
          if (write == null && writes_open[entry].id == vif.resp.b.id) begin
            write = writes_open[entry];
          end
        end
        if (write == null) begin
          fail($sformatf("core %0d: B for ID %0d with no write open", index, vif.resp.b.id));
        end else if (vif.req.b_ready) begin
          if (!write.b_sent || write.b_resp != vif.resp.b.resp) begin
            fail($sformatf("core %0d: B for write %h wrong", index, write.address));
          end
          writes_done++;
          foreach (writes_open[entry]) begin
            if (writes_open[entry] == write) begin
              writes_open.delete(entry);
              break;
            end
          end
        end
      end
    endfunction

    function bit quiet();
      return ar_burst == null && aw_burst == null && w_jobs.size() == 0 && reads_open.size() == 0
          && writes_open.size() == 0 && !vif.req.w_valid;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Port slave: random ready on every channel, R interleaved between IDs, B out of order
  // between IDs
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [BeatWidth-1:0] data;
    logic [BeatBytes-1:0] strb;
    logic                 last;
  } w_beat_t;

  class merge_slave_c;
    virtual ikr_merge_port_if vif;
    merge_port_knobs_c knobs;
    merge_burst_c reads[PortIds][$];
    merge_burst_c writes[PortIds][$];  // W complete, waiting for B
    merge_burst_c aw_order[$];  // taken on the port, W not complete
    w_beat_t early_beats[$];  // W beats ahead of their AW
    merge_burst_c r_burst;
    merge_burst_c b_burst;
    int unsigned r_id;
    int unsigned b_id;
    int unsigned beats_total;
    int unsigned interleaves;
    int unsigned last_r_id;

    function new(virtual ikr_merge_port_if vif);
      this.vif = vif;
      knobs = new();
    endfunction

    function void clear();
      for (int id = 0; id < PortIds; id++) begin
        reads[id].delete();
        writes[id].delete();
      end
      aw_order.delete();
      early_beats.delete();
      r_burst  = null;
      b_burst  = null;
      vif.resp = '0;
    endfunction

    function void drive();
      int unsigned candidates[$];
      vif.resp.ar_ready = ($urandom_range(0, 99) < knobs.ar_ready_percent);
      vif.resp.aw_ready = ($urandom_range(0, 99) < knobs.aw_ready_percent);
      vif.resp.w_ready  = ($urandom_range(0, 99) < knobs.w_ready_percent);

      if (r_burst == null && $urandom_range(0, 99) < knobs.r_percent) begin
        candidates.delete();
        for (int id = 0; id < PortIds; id++) begin
          if (reads[id].size() != 0 && reads[id][0].due <= cycle) begin
            candidates.push_back(id);
          end
        end
        if (candidates.size() != 0) begin
          r_id = candidates[$urandom_range(0, candidates.size()-1)];
          r_burst = reads[r_id][0];
          if (r_burst.beats_returned != 0 && r_id != last_r_id) begin
            interleaves++;
          end
        end
      end
      vif.resp.r_valid = (r_burst != null);
      if (r_burst != null) begin
        vif.resp.r.id   = DmaIdWidth'(r_id);
        vif.resp.r.data = read_data(r_burst.address, r_burst.beats_returned);
        vif.resp.r.resp = read_resp(r_burst.address, r_burst.beats_returned);
        vif.resp.r.last = (r_burst.beats_returned == r_burst.len);
      end

      if (b_burst == null && $urandom_range(0, 99) < knobs.b_percent) begin
        candidates.delete();
        for (int id = 0; id < PortIds; id++) begin
          if (writes[id].size() != 0 && writes[id][0].due <= cycle) begin
            candidates.push_back(id);
          end
        end
        if (candidates.size() != 0) begin
          b_id = candidates[$urandom_range(0, candidates.size()-1)];
          b_burst = writes[b_id][0];
          b_burst.b_resp = ($urandom_range(0, 9) == 0) ? AxiRespSlverr : AxiRespOkay;
        end
      end
      vif.resp.b_valid = (b_burst != null);
      if (b_burst != null) begin
        vif.resp.b.id   = DmaIdWidth'(b_id);
        vif.resp.b.resp = b_burst.b_resp;
      end
    endfunction

    function void observe();
      if (vif.req.ar_valid && vif.resp.ar_ready) begin
        int unsigned core = vif.req.ar.id[DmaIdWidth-1];
        if (taken_reads[core].size() == 0) begin
          fail($sformatf("port AR for core %0d that the core never issued", core));
        end else begin
          merge_burst_c read = taken_reads[core].pop_front();
          if (!read.same_as(vif.req.ar)) begin
            fail($sformatf(
                 "port AR %p, expected read %h of core %0d", vif.req.ar, read.address, core));
          end
          read.due = cycle + $urandom_range(1, knobs.r_delay_max);
          reads[vif.req.ar.id].push_back(read);
        end
      end

      if (vif.req.aw_valid && vif.resp.aw_ready) begin
        int unsigned core = vif.req.aw.id[DmaIdWidth-1];
        if (taken_writes[core].size() == 0) begin
          fail($sformatf("port AW for core %0d that the core never issued", core));
        end else begin
          merge_burst_c write = taken_writes[core].pop_front();
          if (!write.same_as(vif.req.aw)) begin
            fail($sformatf(
                 "port AW %p, expected write %h of core %0d", vif.req.aw, write.address, core));
          end
          aw_order.push_back(write);
        end
      end

      if (vif.req.w_valid && vif.resp.w_ready) begin
        w_beat_t beat;
        beat.data = vif.req.w.data;
        beat.strb = vif.req.w.strb;
        beat.last = vif.req.w.last;
        early_beats.push_back(beat);
        beats_total++;
      end
      while (early_beats.size() != 0 && aw_order.size() != 0) begin
        w_beat_t beat = early_beats.pop_front();
        merge_burst_c write = aw_order[0];
        int unsigned position = write.port_beats;
        if (position < write.data.size()) begin
          if (beat.strb != write.strb[position] || (beat.data & strobe_mask(
                  beat.strb
              )) != (write.data[position] & strobe_mask(
                  beat.strb
              ))) begin
            fail($sformatf("W beat %0d of write %h wrong", position, write.address));
          end
        end else if (!write.truncated) begin
          fail($sformatf("W beat %0d of write %h before the core sent it", position, write.address
               ));
        end else if (beat.strb != '0) begin
          fail($sformatf("drain beat %0d of write %h has strobes", position, write.address));
        end
        if (beat.last != (position == write.len)) begin
          fail($sformatf(
               "WLAST wrong on beat %0d of write %h (len %0d)", position, write.address, write.len
               ));
        end
        write.port_beats++;
        if (write.port_beats == write.len + 1) begin
          void'(aw_order.pop_front());
          write.due = cycle + $urandom_range(1, knobs.b_delay_max);
          writes[{1'(write.core), write.id}].push_back(write);
        end
      end
      // The DMA master sends a burst's beats only once the port has taken its AW
      if (early_beats.size() != 0) begin
        fail("W beat before its AW was accepted");
        early_beats.delete();
      end

      if (vif.req.r_ready && r_burst != null) begin
        last_r_id = r_id;
        r_burst.beats_returned++;
        if (r_burst.beats_returned == r_burst.len + 1) begin
          void'(reads[r_id].pop_front());
          port_open_reads[r_burst.core]--;
        end
        r_burst = null;
      end

      if (vif.req.b_ready && b_burst != null) begin
        b_burst.b_sent = 1;
        void'(writes[b_id].pop_front());
        port_open_writes[b_burst.core]--;
        b_burst = null;
      end
    endfunction

    function bit quiet();
      for (int id = 0; id < PortIds; id++) begin
        if (reads[id].size() != 0 || writes[id].size() != 0) begin
          return 0;
        end
      end
      return aw_order.size() == 0 && early_beats.size() == 0 && r_burst == null && b_burst == null;
    endfunction
  endclass

  function automatic bit waiting_answers();
    return core_resp[0].r_valid || core_resp[0].b_valid || core_resp[1].r_valid
        || core_resp[1].b_valid;
  endfunction

  function automatic logic [BeatWidth-1:0] strobe_mask(logic [BeatBytes-1:0] strb);
    logic [BeatWidth-1:0] mask;
    for (int lane = 0; lane < BeatBytes; lane++) begin
      mask[8*lane+:8] = {8{strb[lane]}};
    end
    return mask;
  endfunction

  // ---------------------------------------------------------------------------
  // Core resets
  // ---------------------------------------------------------------------------
  typedef enum int {
    ResetNone,
    ResetAtBeat,
    ResetAnyTime,
    ResetHoldB
  } reset_mode_e;

  class merge_reset_c;
    virtual ikr_merge_core_if vif;
    merge_core_c core;
    reset_mode_e mode;
    int unsigned target_beat;
    merge_burst_c target_burst;
    int unsigned request_cycles;
    int unsigned cooldown;
    int unsigned settle;
    bit was_in_reset;
    int unsigned open_before;

    function new(virtual ikr_merge_core_if vif, merge_core_c core);
      this.vif  = vif;
      this.core = core;
    endfunction

    function void clear(reset_mode_e mode);
      this.mode = mode;
      target_burst = null;
      request_cycles = 0;
      cooldown = $urandom_range(20, 200);
      settle = 0;
      was_in_reset = 1;
      open_before = 0;
      vif.reset_request = (mode == ResetHoldB && core.index == 1);
    endfunction

    // Aim at a beat position of the burst the merge is sending for this core
    function void drive(bit active);
      if (mode == ResetHoldB) begin
        return;
      end
      if (request_cycles != 0) begin
        request_cycles--;
        vif.reset_request = (request_cycles != 0);
        return;
      end
      vif.reset_request = 1'b0;
      if (!active || mode == ResetNone || vif.in_reset) begin
        return;
      end
      if (cooldown != 0) begin
        cooldown--;
        return;
      end
      if (mode == ResetAnyTime) begin
        if ($urandom_range(0, 99) < 5) begin
          start();
        end
        return;
      end
      if (core.w_jobs.size() == 0 || core.w_jobs[0] == core.aw_burst) begin
        target_burst = null;
        if ($urandom_range(0, 999) < 5) begin
          start();
        end
        return;
      end
      if (target_burst != core.w_jobs[0]) begin
        target_burst = core.w_jobs[0];
        target_beat  = pick_position(target_burst.len);
      end
      if (target_burst.data.size() >= target_beat) begin
        start();
      end
    endfunction

    // A position not yet hit for this length, where there is one
    function int unsigned pick_position(int unsigned len);
      int unsigned open_positions[$];
      for (int unsigned position = 0; position <= len; position++) begin
        if (reset_positions[len][position] == 0) begin
          open_positions.push_back(position);
        end
      end
      if (open_positions.size() != 0) begin
        return open_positions[$urandom_range(0, open_positions.size()-1)];
      end
      return $urandom_range(0, len);
    endfunction

    function void start();
      request_cycles = $urandom_range(1, 12);
      vif.reset_request = 1'b1;
      cooldown = (mode == ResetAtBeat) ? $urandom_range(5, 60) : $urandom_range(10, 300);
      target_burst = null;
    endfunction

    // Drain checks against the port-side counts of the testbench's own model. The merge's counts
    // move a cycle after the core-side handshake and at least a cycle after the port-side one, so
    // they cover the counts seen a cycle earlier.
    function void observe();
      int unsigned open = port_open_reads[core.index] + port_open_writes[core.index];
      if (was_in_reset && !vif.in_reset && open_before != 0) begin
        fail($sformatf(
             "core %0d left reset with %0d requests open on the port", core.index, open_before));
      end
      if (vif.in_reset && open_before != 0 && !vif.drain_hold) begin
        fail($sformatf("core %0d: drain_hold low with %0d requests open", core.index, open_before));
      end
      if (!vif.in_reset && vif.drain_hold) begin
        fail($sformatf("core %0d: drain_hold out of reset", core.index));
      end
      if (open_before != 0 && !vif.outstanding) begin
        fail($sformatf("core %0d: core_outstanding low with requests open", core.index));
      end
      // Answers may wait in the merge for a core that is not ready, or behind one
      if (open == 0 && core.reads_open.size() == 0 && core.writes_open.size() == 0
          && !waiting_answers()) begin
        settle++;
      end else begin
        settle = 0;
      end
      if (settle > DrainSettleCycles && (vif.drain_hold || vif.outstanding)) begin
        fail($sformatf("core %0d: drain_hold or core_outstanding stays high", core.index));
      end
      was_in_reset = vif.in_reset;
      open_before  = open;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Environment and phases
  // ---------------------------------------------------------------------------
  merge_core_c cores[LinkCount];
  merge_slave_c slave;
  merge_reset_c resetters[LinkCount];
  int unsigned last_ar_core;
  int unsigned last_aw_core;
  int unsigned passed;
  int unsigned failed;

  function automatic void step_drive(bit generate_new);
    foreach (resetters[core]) begin
      resetters[core].drive(generate_new);
    end
    foreach (cores[core]) begin
      cores[core].drive(generate_new);
    end
    slave.drive();
  endfunction

  function automatic void step_observe();
    bit ar_contended = 1;
    bit aw_contended = 1;
    foreach (cores[core]) begin
      ar_contended &= cores[core].vif.req.ar_valid && !cores[core].vif.in_reset;
      aw_contended &= cores[core].vif.req.aw_valid && !cores[core].vif.in_reset;
    end
    foreach (cores[core]) begin
      cores[core].check_bubble();
    end
    foreach (cores[core]) begin
      cores[core].observe(last_ar_core, last_aw_core, ar_contended, aw_contended);
    end
    slave.observe();
    foreach (resetters[core]) begin
      resetters[core].observe();
    end
  endfunction

  function automatic bit all_quiet();
    foreach (cores[core]) begin
      if (!cores[core].quiet() || port_open_reads[core] != 0 || port_open_writes[core] != 0
          || core_outstanding[core] || (cores[core].vif.in_reset
          && !cores[core].vif.reset_request)) begin
        return 0;
      end
      if (taken_reads[core].size() != 0 || taken_writes[core].size() != 0) begin
        return 0;
      end
    end
    return slave.quiet() && w_order.size() == 0;
  endfunction

  task automatic run_phase(string name, reset_mode_e reset_mode, bit streaming, int unsigned reads,
                           int unsigned writes);
    int unsigned errors_before = errors;
    longint unsigned waited = 0;
    int unsigned port_w_start;
    int unsigned resets_before = resets_total;
    int unsigned interleaves_before = slave.interleaves;

    phase_errors = 0;

    rst_n <= 1'b0;
    foreach (cores[core]) begin
      cores[core].clear();
      cores[core].knobs.streaming = streaming;
      cores[core].knobs.always_ready = streaming || ($urandom_range(0, 9) < 6);
      cores[core].knobs.sweep = (reset_mode == ResetAtBeat);
      cores[core].knobs.junk_in_reset = $urandom_range(0, 1);
      if (cores[core].knobs.randomize() == 0) begin
        fail("core knob randomization");
      end
      cores[core].reads_target  = reads;
      cores[core].writes_target = writes;
      if (reset_mode == ResetHoldB && core == 1) begin
        cores[core].reads_target  = 0;
        cores[core].writes_target = 0;
      end
      taken_reads[core].delete();
      taken_writes[core].delete();
      port_open_reads[core]  = 0;
      port_open_writes[core] = 0;
      resetters[core].clear(reset_mode);
    end
    slave.clear();
    slave.knobs.streaming = streaming;
    if (slave.knobs.randomize() == 0) begin
      fail("port knob randomization");
    end
    w_order.delete();
    last_ar_core = LinkCount;
    last_aw_core = LinkCount;
    port_w_start = slave.beats_total;
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;

    forever begin
      @(negedge clk);
      step_drive(1'b1);
      #0.5;
      step_observe();
      waited++;
      if (waited > 20 && all_quiet() && cores[0].reads_made == cores[0].reads_target
          && cores[0].writes_made == cores[0].writes_target
          && cores[1].reads_made == cores[1].reads_target
          && cores[1].writes_made == cores[1].writes_target) begin
        break;
      end
      if (waited >= PhaseCycleLimit) begin
        fail($sformatf(
             "%s: timeout, core 0 %0d/%0d reads %0d/%0d writes, core 1 %0d/%0d reads %0d/%0d writes",
             name,
             cores[0].reads_done,
             cores[0].reads_made,
             cores[0].writes_done,
             cores[0].writes_made,
             cores[1].reads_done,
             cores[1].reads_made,
             cores[1].writes_done,
             cores[1].writes_made
             ));
        break;
      end
    end

    // Requests of the last epoch all answered
    if (reset_mode == ResetNone) begin
      foreach (cores[core]) begin
        if (cores[core].reads_done != reads || cores[core].writes_done != writes) begin
          fail($sformatf(
               "%s: core %0d finished %0d reads and %0d writes",
               name,
               core,
               cores[core].reads_done,
               cores[core].writes_done
               ));
        end
      end
    end
    if (reset_mode != ResetNone && reset_mode != ResetHoldB && resets_total == resets_before) begin
      fail($sformatf("%s: no core reset happened", name));
    end

    $display("%s: %0d cycles, %0d port W beats, %0d R interleaves, %0d core resets", name, waited,
             slave.beats_total - port_w_start, slave.interleaves - interleaves_before,
             resets_total - resets_before);
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  function automatic void report_reset_positions();
    int unsigned covered = 0;
    int unsigned possible = 0;
    for (int len = 0; len <= 15; len++) begin
      for (int position = 0; position <= len; position++) begin
        possible++;
        if (reset_positions[len][position] != 0) begin
          covered++;
        end
      end
    end
    for (int len = 0; len <= 15; len++) begin
      for (int position = 0; position <= len; position++) begin
        if (reset_positions[len][position] == 0) begin
          $display("no reset at beat %0d of a burst of %0d beats", position, len + 1);
        end
      end
    end
    $display(
        "resets: %0d in all, %0d with reads outstanding, %0d of %0d (len, beat) positions of bursts up to 16 beats",
        resets_total, resets_with_reads, covered, possible);
    if (covered != possible || resets_with_reads == 0) begin
      failed++;
      $display("FAIL reset_positions");
    end else begin
      passed++;
      $display("PASS reset_positions");
    end
  endfunction

  initial begin
    int unsigned seed;
    #0.2 rst_n = 1'b0;
    // Every random choice is made in this thread, so the simulator's seed must not be replaced
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    core_a.reset_request = 1'b0;
    core_b.reset_request = 1'b0;
    cores[0] = new(core_a, 0);
    cores[1] = new(core_b, 1);
    slave = new(port);
    resetters[0] = new(core_a, cores[0]);
    resetters[1] = new(core_b, cores[1]);
    passed = 0;
    failed = 0;

    run_phase("traffic", ResetNone, 1'b0, 300, 300);
    run_phase("streaming", ResetNone, 1'b1, 100, 300);
    run_phase("x4_core_held_in_reset", ResetHoldB, 1'b0, 300, 300);
    run_phase("resets_at_beats_1", ResetAtBeat, 1'b0, 400, 600);
    run_phase("resets_at_beats_2", ResetAtBeat, 1'b0, 400, 600);
    run_phase("resets_any_time", ResetAnyTime, 1'b0, 400, 400);
    report_reset_positions();
    $display("%0d W cycles checked for bubbles, %0d R interleaves", bubbles_checked,
             slave.interleaves);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "merge tests failed");
    end
    $finish;
  end

endmodule
