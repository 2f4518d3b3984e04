// Host AXI4 slave test: four-link decode, limits per link, the same-ID hold across links and MWr
// splitting of sparse strobes
`timescale 1ns / 100ps
module ikr_host_bridge_tb;
  import ikr_pkg::*;

  localparam ikr_cfg_t Cfg = IkrDefaultCfg;
  localparam longint unsigned ConfigA = 64'h0000_0000_4000_0000;
  localparam longint unsigned ConfigB = 64'h0000_0000_6000_0000;
  localparam longint unsigned MmioBase = 64'h0000_0001_0000_0000;
  localparam longint unsigned MmioSpan = 64'h0000_0000_1000_0000;
  localparam int unsigned Quiet = 200;  // cycles without a handshake that count as stuck
  localparam int unsigned Patience = 4000;
  localparam int unsigned BeatDwords = BeatBytes / 4;

  typedef struct {
    ikr_wait_kind_e kind;
    int unsigned    length;
  } grant_t;

  typedef struct {
    logic [AxiIdWidth-1:0] id;
    logic [BeatWidth-1:0]  data;
    logic [1:0]            resp;
    logic                  last;
  } r_seen_t;

  typedef struct {
    logic [AxiIdWidth-1:0] id;
    logic [1:0]            resp;
  } b_seen_t;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;
  ikr_host_control_t host_control;
  ikr_port_mode_e [PortCount-1:0] port_mode;
  ikr_port_control_t [LinkTargetCount-1:0] port_control;
  ikr_axi_req_t axi_req;
  ikr_axi_resp_t axi_resp;
  logic [LinkTargetCount-1:0] host_p_hdr_valid;
  logic [LinkTargetCount-1:0] host_p_hdr_ready;
  ikr_tlp_hdr_t [LinkTargetCount-1:0] host_p_hdr;
  logic [LinkTargetCount-1:0] host_p_beat_valid;
  logic [LinkTargetCount-1:0] host_p_beat_ready;
  ikr_beat_t [LinkTargetCount-1:0] host_p_beat;
  logic [LinkTargetCount-1:0] host_np_valid;
  logic [LinkTargetCount-1:0] host_np_ready;
  ikr_tlp_hdr_t [LinkTargetCount-1:0] host_np_hdr;
  logic [LinkTargetCount-1:0][31:0] host_np_data;
  logic [LinkTargetCount-1:0] tag_request_valid;
  logic [LinkTargetCount-1:0] tag_request_ready;
  ikr_tag_request_t [LinkTargetCount-1:0] tag_request;
  logic [LinkTargetCount-1:0][TagWidth-1:0] tag_grant;
  logic [LinkTargetCount-1:0] host_return_valid;
  logic [LinkTargetCount-1:0] host_return_ready;
  ikr_host_return_t [LinkTargetCount-1:0] host_return;
  logic [LinkTargetCount-1:0] port_available;
  logic [LinkTargetCount-1:0] port_contained;
  logic [LinkTargetCount-1:0] port_in_reset;
  logic [LinkTargetCount-1:0] host_idle;
  logic [LinkTargetCount-1:0] host_admission_timeout;

  ikr_axi_slave_bridge #(
      .Cfg(Cfg)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .host_control          (host_control),
      .port_mode             (port_mode),
      .port_control          (port_control),
      .axi_req               (axi_req),
      .axi_resp              (axi_resp),
      .host_p_hdr_valid      (host_p_hdr_valid),
      .host_p_hdr_ready      (host_p_hdr_ready),
      .host_p_hdr            (host_p_hdr),
      .host_p_beat_valid     (host_p_beat_valid),
      .host_p_beat_ready     (host_p_beat_ready),
      .host_p_beat           (host_p_beat),
      .host_np_valid         (host_np_valid),
      .host_np_ready         (host_np_ready),
      .host_np_hdr           (host_np_hdr),
      .host_np_data          (host_np_data),
      .tag_request_valid     (tag_request_valid),
      .tag_request_ready     (tag_request_ready),
      .tag_request           (tag_request),
      .tag_grant             (tag_grant),
      .host_return_valid     (host_return_valid),
      .host_return_ready     (host_return_ready),
      .host_return           (host_return),
      .port_available        (port_available),
      .port_contained        (port_contained),
      .port_in_reset         (port_in_reset),
      .host_idle             (host_idle),
      .host_admission_timeout(host_admission_timeout)
  );

  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  longint unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  logic [LinkTargetCount-1:0] tag_hold;
  grant_t grants[LinkTargetCount][$];
  int unsigned return_index[LinkTargetCount];
  int unsigned return_serial[LinkTargetCount];
  ikr_tlp_hdr_t np_log[LinkTargetCount][$];
  ikr_tlp_hdr_t p_log[LinkTargetCount][$];
  logic [7:0] p_bytes[LinkTargetCount][$];
  logic [7:0] written_model[longint unsigned];
  int unsigned timeouts[LinkTargetCount];
  r_seen_t r_log[$];
  b_seen_t b_log[$];
  int unsigned aw_count;
  int unsigned ar_count;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic int unsigned return_beats(grant_t grant);
    if (grant.kind == WaitMemRead) return (grant.length + BeatDwords - 1) / BeatDwords;
    return 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Link side: tags in order, completions in grant order, TLP logs
  // ---------------------------------------------------------------------------
  // Every return DW carries its link in the top byte, so R data shows which link answered.
  always_comb begin
    for (int link = 0; link < LinkTargetCount; link++) begin
      tag_request_ready[link] = rst_n && !tag_hold[link];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_grant <= '0;
      host_return_valid <= '0;
      host_return <= '0;
      for (int link = 0; link < LinkTargetCount; link++) begin
        grants[link].delete();
        return_index[link] = 0;
        return_serial[link] = 0;
        timeouts[link] = 0;
      end
    end else begin
      for (int link = 0; link < LinkTargetCount; link++) begin
        if (tag_request_valid[link] && tag_request_ready[link]) begin
          grants[link].push_back('{kind: tag_request[link].kind,
                                 length: 32'(tag_request[link].length)});
          tag_grant[link] <= tag_grant[link] + 1'b1;
        end
        if (host_return_valid[link] && host_return_ready[link]) begin
          return_serial[link]++;
          return_index[link]++;
          if (return_index[link] == return_beats(grants[link][0])) begin
            void'(grants[link].pop_front());
            return_index[link] = 0;
          end
        end
        if (host_np_valid[link] && host_np_ready[link]) np_log[link].push_back(host_np_hdr[link]);
        if (host_p_hdr_valid[link] && host_p_hdr_ready[link])
          p_log[link].push_back(host_p_hdr[link]);
        if (host_p_beat_valid[link] && host_p_beat_ready[link]) begin
          for (int k = 0; k < int'(host_p_beat[link].bytes); k++) begin
            p_bytes[link].push_back(host_p_beat[link].data[8*k+:8]);
          end
        end
        if (host_admission_timeout[link]) timeouts[link]++;

        host_return_valid[link] <= grants[link].size() != 0;
        if (grants[link].size() != 0) begin
          ikr_host_return_t beat;
          int unsigned bytes;
          beat = '0;
          beat.beat.data = {BeatDwords{8'(link), 24'(return_serial[link])}};
          beat.beat.first = return_index[link] == 0;
          beat.beat.last = return_index[link] + 1 == return_beats(grants[link][0]);
          unique case (grants[link][0].kind)
            WaitMemRead: bytes = 4 * grants[link][0].length - BeatBytes * return_index[link];
            WaitCfgRead: bytes = 4;
            default: bytes = 0;
          endcase
          beat.beat.bytes = 7'((bytes > BeatBytes) ? BeatBytes : bytes);
          host_return[link] <= beat;
        end
      end
    end
  end

  // A link's queues take nothing while it is in reset
  always_comb begin
    host_p_hdr_ready = {LinkTargetCount{rst_n}} & ~port_in_reset;
    host_p_beat_ready = {LinkTargetCount{rst_n}} & ~port_in_reset;
    host_np_ready = {LinkTargetCount{rst_n}} & ~port_in_reset;
  end

  // ---------------------------------------------------------------------------
  // AXI master
  // ---------------------------------------------------------------------------
  // One process drives every request channel from its queue, one item per handshake
  ikr_axi_ax_t aw_queue[$];
  ikr_axi_w_t w_queue[$];
  ikr_axi_ax_t ar_queue[$];
  logic b_ready_enable;
  int unsigned w_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_req <= '0;
    end else begin
      if (axi_req.r_ready && axi_resp.r_valid) begin
        r_log.push_back('{id: axi_resp.r.id, data: axi_resp.r.data, resp: axi_resp.r.resp,
                        last: axi_resp.r.last});
      end
      if (axi_req.b_ready && axi_resp.b_valid) begin
        b_log.push_back('{id: axi_resp.b.id, resp: axi_resp.b.resp});
      end
      if (axi_req.aw_valid && axi_resp.aw_ready) begin
        void'(aw_queue.pop_front());
        aw_count++;
      end
      if (axi_req.w_valid && axi_resp.w_ready) begin
        void'(w_queue.pop_front());
        w_count++;
      end
      if (axi_req.ar_valid && axi_resp.ar_ready) begin
        void'(ar_queue.pop_front());
        ar_count++;
      end

      axi_req.aw_valid <= aw_queue.size() != 0;
      if (aw_queue.size() != 0) axi_req.aw <= aw_queue[0];
      axi_req.w_valid <= w_queue.size() != 0;
      if (w_queue.size() != 0) axi_req.w <= w_queue[0];
      axi_req.ar_valid <= ar_queue.size() != 0;
      if (ar_queue.size() != 0) axi_req.ar <= ar_queue[0];
      axi_req.r_ready <= 1'b1;
      axi_req.b_ready <= b_ready_enable;
    end
  end

  function automatic ikr_axi_ax_t request(input logic [AxiIdWidth-1:0] id,
                                          input longint unsigned addr, input int unsigned len,
                                          input int unsigned size);
    return
    '{
        id: id,
        addr: addr,
        len: AxiLenWidth'(len),
        size: 3'(size),
        burst: AxiBurstIncr,
        default: '0
    }
    ;
  endfunction

  task automatic send_aw(input logic [AxiIdWidth-1:0] id, input longint unsigned addr,
                         input int unsigned len, input int unsigned size);
    int unsigned ticket = aw_count + aw_queue.size();
    aw_queue.push_back(request(id, addr, len, size));
    wait (aw_count > ticket);
  endtask

  task automatic send_w(input int unsigned beats);
    int unsigned ticket = w_count + w_queue.size() + beats - 1;
    for (int beat = 0; beat < beats; beat++) begin
      w_queue.push_back('{data: {BeatDwords{32'hC0DE_0000 + 32'(beat)}}, strb: '1,
                        last: beat + 1 == beats});
    end
    wait (w_count > ticket);
  endtask

  task automatic send_ar(input logic [AxiIdWidth-1:0] id, input longint unsigned addr,
                         input int unsigned len, input int unsigned size);
    int unsigned ticket = ar_count + ar_queue.size();
    ar_queue.push_back(request(id, addr, len, size));
    wait (ar_count > ticket);
  endtask

  task automatic wait_b(input logic [AxiIdWidth-1:0] id, output logic [1:0] resp);
    for (int waited = 0; waited < Patience; waited++) begin
      foreach (b_log[index]) begin
        if (b_log[index].id == id) begin
          resp = b_log[index].resp;
          b_log.delete(index);
          return;
        end
      end
      @(posedge clk);
    end
    check(0, $sformatf("no B for ID %0d", id));
    resp = 2'bxx;
  endtask

  // Worst response of the burst and the data of its first beat
  task automatic wait_r(input logic [AxiIdWidth-1:0] id, output logic [1:0] resp,
                        output logic [BeatWidth-1:0] data);
    bit first = 1'b1;
    resp = AxiRespOkay;
    data = '0;
    for (int waited = 0; waited < Patience; waited++) begin
      while (1) begin
        int found = -1;
        foreach (r_log[index]) begin
          if (found < 0 && r_log[index].id == id) found = index;
        end
        if (found < 0) break;
        if (first) data = r_log[found].data;
        first = 1'b0;
        if (r_log[found].resp > resp) resp = r_log[found].resp;
        if (r_log[found].last) begin
          r_log.delete(found);
          return;
        end
        r_log.delete(found);
      end
      @(posedge clk);
    end
    check(0, $sformatf("no R for ID %0d", id));
    resp = 2'bxx;
  endtask

  task automatic axi_write(input logic [AxiIdWidth-1:0] id, input longint unsigned addr,
                           input int unsigned size, output logic [1:0] resp);
    fork
      send_aw(id, addr, 0, size);
      send_w(1);
    join
    wait_b(id, resp);
  endtask

  task automatic axi_read(input logic [AxiIdWidth-1:0] id, input longint unsigned addr,
                          input int unsigned len, input int unsigned size, output logic [1:0] resp,
                          output logic [BeatWidth-1:0] data);
    send_ar(id, addr, len, size);
    wait_r(id, resp, data);
  endtask

  // ---------------------------------------------------------------------------
  // Set-up
  // ---------------------------------------------------------------------------
  function automatic longint unsigned window(int unsigned link);
    return MmioBase + MmioSpan * link;
  endfunction

  // A link of an unbifurcated port's link B is held in reset, as at the top level
  task automatic set_mode(input ikr_port_mode_e mode0, input ikr_port_mode_e mode1);
    port_mode[0] = mode0;
    port_mode[1] = mode1;
    for (int port = 0; port < PortCount; port++) begin
      port_available[LinkCount*port+LinkB] = port_mode[port] == ModeBifurcated;
      port_in_reset[LinkCount*port+LinkB]  = port_mode[port] != ModeBifurcated;
    end
    @(posedge clk);
  endtask

  task automatic reset_bridge();
    rst_n = 1'b0;
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    aw_count = 0;
    w_count = 0;
    ar_count = 0;
    b_ready_enable = 1'b1;
    tag_hold = '0;
    r_log.delete();
    b_log.delete();
    for (int link = 0; link < LinkTargetCount; link++) begin
      np_log[link].delete();
      p_log[link].delete();
      p_bytes[link].delete();
    end
    written_model.delete();
    host_control = '0;
    for (int link = 0; link < LinkTargetCount; link++) begin
      host_control.mmio_base[link]  = window(link);
      host_control.mmio_limit[link] = window(link) + MmioSpan - 1;
    end
    host_control.config_base = ConfigA;
    host_control.config_b_base = ConfigB | 64'(1);  // enabled
    host_control.admission_timeout = 16'd0;
    for (int link = 0; link < LinkTargetCount; link++) begin
      port_control[link] = '0;
      port_control[link].requester_id = 16'(16'h0100 * link);
      port_control[link].max_payload = 3'd2;
      port_control[link].max_read_request = 3'd2;
    end
    port_available = '1;
    port_contained = '0;
    port_in_reset = '0;
    port_mode = {PortCount{ModeX8}};
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // Expected link of an address, or -1 for DECERR, from the window table of the chapter
  function automatic int expected_link(longint unsigned addr, bit configuration);
    int unsigned port;
    if (configuration) begin
      port = 32'((addr >> 28) & 1);
      if ((addr >> 29) == (ConfigA >> 29)) return LinkCount * port + LinkA;
      if ((addr >> 29) == (ConfigB >> 29) && host_control.config_b_base[0]
          && port_mode[port] == ModeBifurcated) begin
        return LinkCount * port + LinkB;
      end
      return -1;
    end
    for (int pass = 0; pass < LinkCount; pass++) begin
      for (port = 0; port < PortCount; port++) begin
        int unsigned link = LinkCount * port + pass;
        if (pass == LinkB && port_mode[port] != ModeBifurcated) continue;
        if (addr >= host_control.mmio_base[link] && addr <= host_control.mmio_limit[link]) begin
          return link;
        end
      end
    end
    return -1;
  endfunction

  function automatic string mode_name();
    return $sformatf("modes %0d/%0d", port_mode[0], port_mode[1]);
  endfunction

  // One write and one read at the address, checked against the decode above
  task automatic decode_access(input longint unsigned addr, input bit configuration);
    int expected = expected_link(addr, configuration);
    int unsigned np_before[LinkTargetCount];
    int unsigned p_before[LinkTargetCount];
    int unsigned size = configuration ? 2 : 6;
    logic [1:0] resp;
    logic [BeatWidth-1:0] data;
    string where = $sformatf("%s at %h, %s", configuration ? "config" : "MMIO", addr, mode_name());

    for (int link = 0; link < LinkTargetCount; link++) begin
      np_before[link] = np_log[link].size();
      p_before[link]  = p_log[link].size();
    end

    axi_write(8'd3, addr, size, resp);
    check(resp == (expected < 0 ? AxiRespDecerr : AxiRespOkay), $sformatf(
          "write %s: B %0d", where, resp));
    axi_read(8'd4, addr, 0, size, resp, data);
    check(resp == (expected < 0 ? AxiRespDecerr : AxiRespOkay), $sformatf(
          "read %s: R %0d", where, resp));
    if (expected >= 0) begin
      logic [7:0] answered_by;
      answered_by = data[32*int'((addr>>2)%64'(BeatDwords))+24+:8];
      check(answered_by == 8'(expected), $sformatf(
            "read %s: data from link %0d, expected %0d", where, answered_by, expected));
    end

    for (int link = 0; link < LinkTargetCount; link++) begin
      int unsigned posted = p_log[link].size() - p_before[link];
      int unsigned non_posted = np_log[link].size() - np_before[link];
      if (link != expected) begin
        check(posted == 0 && non_posted == 0, $sformatf(
              "%s: %0d posted and %0d non-posted TLPs on link %0d", where, posted, non_posted, link
              ));
      end else if (configuration) begin
        check(non_posted == 2 && posted == 0, $sformatf(
              "%s: %0d CfgWr and CfgRd on link %0d", where, non_posted, link));
        if (non_posted == 2) begin
          check(np_log[link][$-1].kind == KindCfgWrite && np_log[link][$].kind == KindCfgRead,
                $sformatf("%s: configuration kinds", where));
          check(np_log[link][$].address == 64'(addr & 64'h0FFF_FFFC), $sformatf(
                "%s: offset %h", where, np_log[link][$].address));
        end
      end else begin
        check(posted == 1 && non_posted == 1, $sformatf(
              "%s: %0d MWr and %0d MRd on link %0d", where, posted, non_posted, link));
        if (posted == 1 && non_posted == 1) begin
          check(p_log[link][$].address == addr && np_log[link][$].address == addr, $sformatf(
                "%s: TLP addresses", where));
          check(np_log[link][$].requester_id == port_control[link].requester_id, $sformatf(
                "%s: requester ID of the link", where));
        end
      end
    end
  endtask

  // Every window and both configuration windows for both ports
  task automatic decode_sweep();
    for (int link = 0; link < LinkTargetCount; link++) begin
      decode_access(window(link) + 64'h40, 1'b0);
    end
    for (int port = 0; port < PortCount; port++) begin
      decode_access(ConfigA + 64'(port) * 64'h1000_0000 + 64'h0010_8004, 1'b1);
      decode_access(ConfigB + 64'(port) * 64'h1000_0000 + 64'h0020_8010, 1'b1);
    end
  endtask

  // Reads to the link with its tags held, until AR stalls; returns the reads admitted. A longer
  // last read uses 32-byte beats, so that it stays within 4 KB.
  task automatic fill_reads(input int unsigned link, input int unsigned count,
                            input int unsigned len, input int unsigned last_len);
    for (int read = 0; read < count; read++) begin
      if (read + 1 == count && last_len != len) begin
        send_ar(8'(16 + read), window(link) + 64'h1000 * read, last_len, 5);
      end else begin
        send_ar(8'(16 + read), window(link) + 64'h1000 * read, len, 6);
      end
    end
  endtask

  task automatic drain_reads(input int unsigned count, output int unsigned okay,
                             output int unsigned failed);
    logic [1:0] resp;
    logic [BeatWidth-1:0] data;
    okay   = 0;
    failed = 0;
    for (int read = 0; read < count; read++) begin
      wait_r(8'(16 + read), resp, data);
      if (resp == AxiRespOkay) okay++;
      else failed++;
    end
  endtask

  // A read beyond the link's slots or beats waits at AR and times out; one within them does not
  task automatic read_limit_case(input ikr_port_mode_e mode, input int unsigned count,
                                 input int unsigned len, input int unsigned expected_timeouts,
                                 input int unsigned last_len);
    int unsigned okay;
    int unsigned failed;
    reset_bridge();
    set_mode(mode, ModeX8);
    host_control.admission_timeout = 16'd300;
    tag_hold[0] <= 1'b1;
    fork
      fill_reads(0, count, len, last_len);
      begin
        repeat (600) @(posedge clk);
        tag_hold[0] <= 1'b0;
      end
    join
    drain_reads(count, okay, failed);
    check(
        timeouts[0] == expected_timeouts && failed == expected_timeouts
          && okay == count - expected_timeouts,
        $sformatf(
        "%0d reads of %0d beats, the last of %0d, mode %0d: %0d timeouts, %0d OKAY, %0d SLVERR",
        count,
        len + 1,
        last_len + 1,
        mode,
        timeouts[0],
        okay,
        failed
        ));
  endtask

  // Writes accepted on AW with BREADY low
  task automatic write_limit_case(input ikr_port_mode_e mode, input int unsigned link,
                                  input int unsigned expected);
    int unsigned quiet = 0;
    int unsigned accepted;
    logic [1:0] resp;
    reset_bridge();
    set_mode(mode, ModeX8);
    b_ready_enable = 1'b0;
    for (int write = 0; write < 2 * expected; write++) begin
      aw_queue.push_back(request(8'd9, window(link), 0, 6));
      w_queue.push_back('{data: '0, strb: '1, last: 1'b1});
    end
    while (quiet < Quiet) begin
      int unsigned previous = aw_count;
      @(posedge clk);
      quiet = (aw_count == previous) ? quiet + 1 : 0;
    end
    accepted = aw_count;
    check(accepted == expected, $sformatf(
          "link %0d, mode %0d: %0d writes on AW, expected %0d", link, mode, accepted, expected));
    b_ready_enable = 1'b1;
    for (int write = 0; write < accepted; write++) wait_b(8'd9, resp);
  endtask

  // Same ID at both links of a port: the second read waits at AR for the first
  task automatic id_hold_case();
    logic [1:0] resp;
    logic [BeatWidth-1:0] first_data;
    logic [BeatWidth-1:0] second_data;
    int unsigned tags_before;
    reset_bridge();
    set_mode(ModeBifurcated, ModeX8);
    tag_hold[0] <= 1'b1;
    send_ar(8'd7, window(0), 0, 6);
    send_ar(8'd7, window(1), 0, 6);
    tags_before = np_log[1].size();
    repeat (100) @(posedge clk);
    check(np_log[1].size() == tags_before, "same-ID read reached link B with link A outstanding");
    tag_hold[0] <= 1'b0;
    wait_r(8'd7, resp, first_data);
    wait_r(8'd7, resp, second_data);
    check(first_data[31:24] == 8'd0 && second_data[31:24] == 8'd1, $sformatf(
          "same-ID reads answered by links %0d then %0d", first_data[31:24], second_data[31:24]));
  endtask

  // A write whose link goes into reset before its data is taken ends with SLVERR while the link
  // is still in reset, and a write to the sibling behind it is not held
  task automatic reset_drop_case();
    logic [1:0] resp;
    reset_bridge();
    set_mode(ModeBifurcated, ModeX8);
    send_aw(8'd11, window(1), 0, 6);
    repeat (20) @(posedge clk);
    port_available[1] = 1'b0;
    port_in_reset[1]  = 1'b1;
    send_w(1);
    axi_write(8'd12, window(0), 6, resp);
    check(resp == AxiRespOkay, $sformatf("write beside a link in reset: B %0d", resp));
    wait_b(8'd11, resp);
    check(resp == AxiRespSlverr, $sformatf("write to a link gone into reset: B %0d", resp));
  endtask

  // R share of each link, in quarters, while three reads stream at once
  task automatic r_turn_case(input ikr_port_mode_e mode, input int unsigned links[3],
                             input int unsigned quarters[LinkTargetCount]);
    localparam int unsigned Window = 120;
    int unsigned beats[LinkTargetCount];
    logic [1:0] resp;
    logic [BeatWidth-1:0] data;
    reset_bridge();
    set_mode(mode, ModeX8);
    tag_hold <= '1;
    for (int read = 0; read < 3; read++) begin
      send_ar(8'(32 + read), window(links[read]) + 64'h1000 * read, 63, 6);
    end
    repeat (50) @(posedge clk);
    tag_hold <= '0;
    while (r_log.size() < Window) @(posedge clk);
    beats = '{default: 0};
    for (int beat = 0; beat < Window; beat++) beats[r_log[beat].data[25:24]]++;
    for (int link = 0; link < LinkTargetCount; link++) begin
      int unsigned share = Window * quarters[link] / 4;
      check(beats[link] + 2 >= share && beats[link] <= share + 2, $sformatf(
            "mode %0d: link %0d took %0d of %0d R beats, expected %0d",
            mode,
            link,
            beats[link],
            Window,
            share
            ));
    end
    for (int read = 0; read < 3; read++) wait_r(8'(32 + read), resp, data);
  endtask

  // ---------------------------------------------------------------------------
  // Posted write splitting
  // ---------------------------------------------------------------------------
  // Byte lanes of one beat of an INCR burst, as AXI4 defines them
  function automatic void beat_lanes(input longint unsigned addr, input int unsigned size,
                                     input int unsigned beat, output longint unsigned chunk,
                                     output logic [BeatBytes-1:0] lanes);
    longint unsigned bytes = 64'(1) << size;
    longint unsigned first = (beat == 0) ? addr : (addr & ~(bytes - 1)) + bytes * beat;
    longint unsigned last = (first & ~(bytes - 1)) + bytes - 1;
    chunk = first & ~64'(BeatBytes - 1);
    lanes = '0;
    for (longint unsigned byte_address = first; byte_address <= last; byte_address++) begin
      lanes[byte_address%BeatBytes] = 1'b1;
    end
  endfunction

  // Queues one write to link 0 with random data and records every byte it must change. The W
  // beats are queued lag cycles after the AW.
  task automatic post_write(input logic [AxiIdWidth-1:0] id, input longint unsigned addr,
                            input int unsigned len, input int unsigned size,
                            input logic [BeatBytes-1:0] strobes[$], input int unsigned lag);
    aw_queue.push_back(request(id, addr, len, size));
    repeat (lag) @(posedge clk);
    for (int beat = 0; beat <= len; beat++) begin
      longint unsigned chunk;
      logic [BeatBytes-1:0] lanes;
      logic [BeatBytes-1:0] strobe;
      logic [BeatWidth-1:0] data;
      beat_lanes(addr, size, beat, chunk, lanes);
      strobe = strobes[beat] & lanes;
      for (int word = 0; word < BeatWidth / 32; word++) data[32*word+:32] = $urandom();
      for (int lane = 0; lane < BeatBytes; lane++) begin
        if (strobe[lane]) written_model[chunk+64'(lane)] = data[8*lane+:8];
      end
      w_queue.push_back('{data: data, strb: strobe, last: beat == len});
    end
  endtask

  // Byte enable rules of the TLP headers chapter
  function automatic bit enables_legal(input int unsigned length, input logic [3:0] first_be,
                                       input logic [3:0] last_be);
    if (length == 1) return last_be == 4'b0000;
    if (length == 2) return first_be != 4'b0000 && last_be != 4'b0000;
    return first_be inside {4'b1111, 4'b1110, 4'b1100, 4'b1000}
        && last_be inside {4'b0001, 4'b0011, 4'b0111, 4'b1111};
  endfunction

  // Every MWr on link 0 since its log was cleared, against the byte enable rules, the maximum
  // payload and the bytes the writes must change, which are written exactly once and in order
  task automatic check_split(input string label);
    int unsigned payload_limit = 128 << port_control[0].max_payload;
    logic [7:0] written[longint unsigned];
    longint unsigned previous = 0;
    bit started = 1'b0;
    int unsigned missing = 0;
    for (int index = 0; index < p_log[0].size(); index++) begin
      ikr_tlp_hdr_t header = p_log[0][index];
      longint unsigned first = header.address;
      int unsigned length = int'(header.length);
      int unsigned wrong = 0;
      string where = $sformatf(
          "%s: MWr %0d at %h, length %0d, byte enables %b %b",
          label,
          index,
          first,
          length,
          header.first_be,
          header.last_be
      );
      check(header.kind == KindMemWrite && header.requester_id == port_control[0].requester_id,
            $sformatf("%s: kind or requester ID", where));
      check(enables_legal(length, header.first_be, header.last_be), $sformatf(
            "%s: byte enables break the rules", where));
      check(
          length != 0 && first % 4 == 0 && 4 * length <= payload_limit
              && first / payload_limit == (first + 4 * length - 1) / payload_limit,
          $sformatf("%s: crosses a %0d-byte payload boundary", where, payload_limit));
      check(p_bytes[0].size() >= 4 * length, $sformatf("%s: payload missing", where));
      for (int dword = 0; dword < length; dword++) begin
        logic [3:0] enables;
        if (dword == 0) enables = header.first_be;
        else if (dword + 1 == length) enables = header.last_be;
        else enables = 4'b1111;
        check(enables != 4'b0000, $sformatf("%s: DW %0d has no byte enabled", where, dword));
        for (int k = 0; k < 4; k++) begin
          longint unsigned byte_address = first + 64'(4 * dword + k);
          logic [7:0] data = (p_bytes[0].size() != 0) ? p_bytes[0].pop_front() : 8'hxx;
          if (!enables[k]) continue;
          if (!written_model.exists(byte_address) || written.exists(byte_address)) wrong++;
          else if (started && byte_address <= previous) wrong++;
          else if (data !== written_model[byte_address]) wrong++;
          written[byte_address] = data;
          previous = byte_address;
          started = 1'b1;
        end
      end
      check(
          wrong == 0, $sformatf(
          "%s: %0d bytes not strobed, written twice, out of order or with wrong data", where, wrong
          ));
    end
    foreach (written_model[byte_address]) begin
      if (!written.exists(byte_address)) missing++;
    end
    check(missing == 0, $sformatf("%s: %0d strobed bytes not written", label, missing));
  endtask

  function automatic logic [3:0] random_enables();
    int unsigned draw = $urandom_range(99);
    if (draw < 45) return 4'b1111;
    if (draw < 60) return 4'b0000;
    return 4'($urandom_range(14, 1));
  endfunction

  // MWr header with the fields the strobe cases compare
  function automatic ikr_tlp_hdr_t mwr_shape(logic [AddrWidth-1:0] address,
                                             logic [LengthWidth-1:0] length,
                                             logic [3:0] first_be, logic [3:0] last_be);
    ikr_tlp_hdr_t header = '0;
    header.address = address;
    header.length = length;
    header.first_be = first_be;
    header.last_be = last_be;
    return header;
  endfunction

  // Two writes whose first or last DW cannot end a longer TLP, with the MWrs the host bridge
  // chapter gives for them
  task automatic strobe_split_case();
    logic [1:0] resp;
    logic [BeatBytes-1:0] strobes[$];
    ikr_tlp_hdr_t expected[4];
    reset_bridge();
    set_mode(ModeX8, ModeX8);
    strobes = {64'h0000_0000_0000_02F8};
    post_write(8'd40, window(0) + 64'h3000, 0, 6, strobes, 1);
    wait_b(8'd40, resp);
    check(resp == AxiRespOkay, $sformatf("sparse write at 0x3000: B %0d", resp));
    strobes = {64'h0000_0000_0000_0FF3};
    post_write(8'd40, window(0) + 64'h4000, 0, 6, strobes, 1);
    wait_b(8'd40, resp);
    check(resp == AxiRespOkay, $sformatf("sparse write at 0x4000: B %0d", resp));

    expected[0] = mwr_shape(window(0) + 64'h3000, 2, 4'b1000, 4'b1111);
    expected[1] = mwr_shape(window(0) + 64'h3008, 1, 4'b0010, 4'b0000);
    expected[2] = mwr_shape(window(0) + 64'h4000, 1, 4'b0011, 4'b0000);
    expected[3] = mwr_shape(window(0) + 64'h4004, 2, 4'b1111, 4'b1111);
    check(p_log[0].size() == 4, $sformatf("sparse writes: %0d MWr, expected 4", p_log[0].size()));
    for (int index = 0; index < 4 && index < p_log[0].size(); index++) begin
      ikr_tlp_hdr_t header = p_log[0][index];
      check(
          header.address == expected[index].address && header.length == expected[index].length
              && header.first_be == expected[index].first_be
              && header.last_be == expected[index].last_be,
          $sformatf(
          "sparse writes: MWr %0d at %h, length %0d, byte enables %b %b, expected %h, %0d, %b %b",
          index,
          header.address,
          header.length,
          header.first_be,
          header.last_be,
          expected[index].address,
          expected[index].length,
          expected[index].first_be,
          expected[index].last_be
          ));
    end
    check_split("sparse writes");
  endtask

  // Random strobes over whole, unaligned, multi-beat and narrow bursts, one 4 KB page each
  task automatic strobe_random_case(input int unsigned max_payload, input int unsigned count);
    logic [1:0] resp;
    reset_bridge();
    set_mode(ModeX8, ModeX8);
    port_control[0].max_payload = 3'(max_payload);
    for (int write = 0; write < count; write++) begin
      longint unsigned page = window(0) + 64'h1000 * (write + 1);
      longint unsigned addr;
      int unsigned len;
      int unsigned size;
      int unsigned shape = $urandom_range(9);
      bit bytewise = $urandom_range(4) == 0;
      logic [BeatBytes-1:0] strobes[$];
      if (shape < 5) begin
        len  = 0;
        size = 6;
        addr = page + 64'(BeatBytes * $urandom_range(63));
      end else if (shape < 8) begin
        len  = $urandom_range(7, 1);
        size = 6;
        addr = page + 64'($urandom_range(BeatBytes - 1));
      end else begin
        len  = $urandom_range(15);
        size = $urandom_range(5);
        addr = page + 64'($urandom_range(4096 - 512));
      end
      for (int beat = 0; beat <= len; beat++) begin
        logic [BeatBytes-1:0] strobe;
        for (int dword = 0; dword < BeatDwords; dword++) begin
          strobe[4*dword+:4] = bytewise ? 4'($urandom()) : random_enables();
        end
        strobes.push_back(strobe);
      end
      post_write(8'd41, addr, len, size, strobes, 0);
    end
    for (int write = 0; write < count; write++) begin
      wait_b(8'd41, resp);
      check(resp == AxiRespOkay, $sformatf("random sparse write %0d: B %0d", write, resp));
    end
    check_split($sformatf("random sparse writes, MAX_PAYLOAD %0d", max_payload));
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  // A handshake that never comes ends the run
  initial begin
    repeat (50000) @(posedge clk);
    check(0, "run did not finish");
    $display("%0d passed, %0d failed", (checks > errors) ? checks - errors : 0, errors);
    $error("%s failed", "ikr_host_bridge_tb");
    $finish;
  end

  initial begin
    cycle  = 0;
    errors = 0;
    checks = 0;

    // Decode in each mode
    reset_bridge();
    set_mode(ModeX8, ModeX8);
    decode_sweep();
    set_mode(ModeBifurcated, ModeX8);
    decode_sweep();
    set_mode(ModeX8, ModeBifurcated);
    decode_sweep();
    set_mode(ModeBifurcated, ModeBifurcated);
    decode_sweep();

    // Second configuration window off
    host_control.config_b_base[0] = 1'b0;
    decode_access(ConfigB + 64'h0010_8004, 1'b1);
    host_control.config_b_base[0] = 1'b1;

    // Overlapping windows: link A first, then link B, port 0 before port 1
    host_control.mmio_base[1] = window(0);
    host_control.mmio_limit[1] = window(0) + MmioSpan - 1;
    decode_access(window(0) + 64'h80, 1'b0);
    host_control.mmio_base[3]  = window(1);
    host_control.mmio_limit[3] = window(1) + MmioSpan - 1;
    decode_access(window(0) + 64'h80, 1'b0);
    decode_access(window(1) + 64'h80, 1'b0);

    // Configuration window A over window B
    host_control.config_b_base = ConfigA | 64'(1);
    decode_access(ConfigA + 64'h1000_0010, 1'b1);

    // Unavailable link B answers SLVERR, its sibling carries on
    reset_bridge();
    set_mode(ModeBifurcated, ModeBifurcated);
    port_available[1] = 1'b0;
    begin
      logic [1:0] resp;
      logic [BeatWidth-1:0] data;
      axi_read(8'd5, window(1), 0, 6, resp, data);
      check(resp == AxiRespSlverr && np_log[1].size() == 0, "read of an unavailable link B");
      axi_read(8'd5, window(0), 0, 6, resp, data);
      check(resp == AxiRespOkay && data[31:24] == 8'd0, "read of link A beside it");
    end

    // Read slots and beats per link
    read_limit_case(ModeBifurcated, 17, 0, 1, 0);
    read_limit_case(ModeX8, 17, 0, 0, 0);
    read_limit_case(ModeX8, 33, 0, 1, 0);
    read_limit_case(ModeBifurcated, 5, 63, 1, 63);
    read_limit_case(ModeX8, 5, 63, 0, 63);
    read_limit_case(ModeBifurcated, 4, 63, 1, 64);
    read_limit_case(ModeX8, 8, 63, 1, 64);

    // Writes per link
    write_limit_case(ModeBifurcated, 0, Cfg.host_writes_per_port / LinkCount);
    write_limit_case(ModeBifurcated, 1, Cfg.host_writes_per_port / LinkCount);
    write_limit_case(ModeX8, 0, Cfg.host_writes_per_port);

    id_hold_case();
    reset_drop_case();

    // R turns per port, split between a bifurcated port's links
    r_turn_case(ModeBifurcated, '{0, 1, 2}, '{1, 1, 2, 0});
    r_turn_case(ModeX8, '{0, 2, 0}, '{2, 0, 2, 0});

    // Sparse strobes against the byte enable rules
    strobe_split_case();
    strobe_random_case(2, 120);
    strobe_random_case(1, 60);
    strobe_random_case(0, 60);

    repeat (10) @(posedge clk);
    $display("%0d passed, %0d failed", (checks > errors) ? checks - errors : 0, errors);
    if (errors != 0) $error("%s failed", "ikr_host_bridge_tb");
    $finish;
  end

endmodule
