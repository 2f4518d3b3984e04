// Use case 3: posted write rate and latency while reads hold every tag

// Port numbers are ints used as indices, and flit snapshots are read only in part.
// verilator lint_off UNUSEDSIGNAL

// Non-posted requests and their completions as the partner sees them, passed on to the coverage
// observer. Requests return to the host bridge in grant order, and the partner takes them in that
// order, so a request holds its tag at least until it and every older request have had their
// final completion sent and carried over the channel's latency. The held list is therefore a
// lower bound of the tags in use.
class ikr_tag_observer extends ikr_partner_observer;
  ikr_env env;
  ikr_partner_observer next;
  int unsigned held_tag[PortCount][$];
  bit held[PortCount][256];
  bit answered[PortCount][256];
  longint unsigned arrival[PortCount][$];
  int unsigned arriving_tag[PortCount][$];

  // Read load, counted as wire bytes
  longint unsigned mrd_count[PortCount];
  longint unsigned mrd_bytes[PortCount];
  longint unsigned cpl_count[PortCount];
  longint unsigned cpl_bytes[PortCount];

  function new(ikr_env env);
    this.env = env;
  endfunction

  function void flit_seen(int unsigned port, ikr_flit_t flit,
                          ikr_codeword_status_e status[FecCodewords]);
    if (next != null) next.flit_seen(port, flit, status);
  endfunction

  function void flit_lost(int unsigned port);
    if (next != null) next.flit_lost(port);
  endfunction

  static function bit final_completion(ikr_tlp tlp);
    if (tlp.kind == KindCpl || tlp.status != CplSuccess) return 1'b1;
    return int'(tlp.byte_count) <= 4 * int'(tlp.length) - int'(tlp.lower_address[1:0]);
  endfunction

  function void tlp_sent(int unsigned port, ikr_tlp tlp);
    if (next != null) next.tlp_sent(port, tlp);
    if (!(tlp.kind inside {KindCpl, KindCplData}) || tlp.requester_id != ikr_env::RequesterId[port])
      return;
    cpl_count[port]++;
    cpl_bytes[port] += tlp.wire_bytes();
    if (held[port][tlp.tag] && final_completion(tlp)) begin
      arrival[port].push_back(env.host.cycle + FlitBeats * env.upstream[port].latency_flits);
      arriving_tag[port].push_back(tlp.tag);
    end
  endfunction

  // Completions that can have reached the design by now
  function void settle(int port);
    while (arrival[port].size() != 0 && arrival[port][0] <= env.host.cycle) begin
      int unsigned tag = arriving_tag[port].pop_front();
      void'(arrival[port].pop_front());
      if (held[port][tag]) answered[port][tag] = 1;
    end
    while (held_tag[port].size() != 0 && answered[port][held_tag[port][0]]) retire(port);
  endfunction

  function void tlp_received(int unsigned port, ikr_tlp tlp);
    if (next != null) next.tlp_received(port, tlp);
    if (tlp.tlp_class() != ClassNonPosted) return;
    if (tlp.kind == KindMemRead) begin
      mrd_count[port]++;
      mrd_bytes[port] += tlp.wire_bytes();
    end

    // A tag seen again was freed, so every request granted before it has returned
    if (held[port][tlp.tag]) begin
      int unsigned tag;
      if (!answered[port][tlp.tag])
        env.error($sformatf(
                  "port %0d reused tag %02h before its final completion could arrive", port, tlp.tag));
      do begin
        tag = held_tag[port][0];
        retire(port);
      end while (tag != tlp.tag);
    end
    held_tag[port].push_back(tlp.tag);
    held[port][tlp.tag] = 1;
    answered[port][tlp.tag] = 0;
  endfunction

  function void retire(int port);
    int unsigned tag = held_tag[port].pop_front();
    held[port][tag] = 0;
    answered[port][tag] = 0;
  endfunction
endclass

class ikr_tests_uc3 extends ikr_tests_meet;
  // MAX_PAYLOAD 2 and MAX_READ_REQUEST 0: 512-byte writes, 128-byte read requests
  localparam bit [31:0] ControlSmallReads = 32'h0000_0021;
  localparam int unsigned TagCount = 256;

  // 32 reads of 16 beats fill a port's read slots and R beats. Each starts 4 bytes short of a
  // 128-byte boundary, so it spans nine read request windows: 288 MRd for 256 tags, 16 chunks of
  // the completion buffer per read.
  localparam int unsigned StallReads = 32;
  localparam int unsigned StallReadOffset = 124;
  localparam int unsigned StallReadBytes = 964;
  localparam int unsigned PartnerLatencyMax = 1600;

  localparam int unsigned StallWarmupCycles = 3000;
  localparam int unsigned StallMeasureCycles = 26000;
  localparam int unsigned CyclesPerMicrosecond = 400;

  localparam int unsigned StallSamples = 8;
  localparam int unsigned SampleCycles = 160;
  localparam int unsigned FillCycles = 3000;
  localparam int unsigned BurstLimit = 8;
  localparam int unsigned LatencyFloor = 1000;

  ikr_tag_observer tags;
  int unsigned stall_page[PortCount];
  ikr_host_request burst_reads[PortCount][$];
  longint unsigned burst_mrd_base[PortCount];

  // Tag monitor state
  bit measuring;
  bit check_np_room;
  int unsigned peak_in_use[PortCount];
  longint unsigned window_cycles;
  longint unsigned waiting_cycles[PortCount];
  bit stalled[PortCount];
  bit stall_broken[PortCount];

  // Partner credits the test hands back itself while the partner withholds them
  bit keeping[PortCount];
  int unsigned kept_seen[PortCount];
  int unsigned np_release_left[PortCount];
  int unsigned kept_headers[PortCount];
  int unsigned kept_data[PortCount];

  // Write stamps by 64-byte address
  longint unsigned flit_stamp;
  longint unsigned host_accept[bit [AddrWidth-1:0]];
  longint unsigned tx_write_start[PortCount][bit [AddrWidth-1:0]];
  longint unsigned rx_write_end[PortCount][bit [AddrWidth-1:0]];
  longint unsigned dma_issue[PortCount][bit [AddrWidth-1:0]];

  function new(ikr_env env);
    super.new(env);
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function void watch_tags();
    tags = new(env);
    tags.next = env.partner[0].observer;
    for (int p = 0; p < PortCount; p++) env.partner[p].observer = tags;
  endfunction

  // Reads of the two ports alternate on AR. With host writes on one port, the other port's reads
  // go first instead: its MRd leave at once, while those of the writing port wait for their turns
  // behind the writes, and a read on AR waits for the one ahead of it.
  function void issue_read_bursts(int writing_port = -1);
    int unsigned order[$];
    for (int p = 0; p < PortCount; p++) begin
      burst_reads[p].delete();
      burst_mrd_base[p] = tags.mrd_count[p];
    end
    for (int unsigned r = 0; r < StallReads; r++)
    for (int p = 0; p < PortCount; p++) order.push_back(p);
    if (writing_port >= 0) begin
      order.delete();
      for (int p = 0; p < PortCount; p++)
      if (p != writing_port) for (int unsigned r = 0; r < StallReads; r++) order.push_back(p);
      for (int unsigned r = 0; r < StallReads; r++) order.push_back(writing_port);
    end
    foreach (order[i]) begin
      int p = int'(order[i]);
      bit [AddrWidth-1:0] address = ikr_env::MmioBase[p] + ReadRegion +
          AddrWidth'(PageBytes * stall_page[p]) + AddrWidth'(StallReadOffset);
      stall_page[p] = (stall_page[p] + 1) % RegionPages;
      burst_reads[p].push_back(sb.host_read(p, address, StallReadBytes, port_id(p)));
    end
  endfunction

  function bit burst_done(int port);
    foreach (burst_reads[port][i]) if (!burst_reads[port][i].transfer.done) return 1'b0;
    return 1'b1;
  endfunction

  task wait_bursts_done(int unsigned max_cycles);
    for (int unsigned i = 0; i < max_cycles; i++) begin
      if (burst_done(0) && burst_done(1)) return;
      @(posedge env.pipe_vif[0].clk);
    end
    error($sformatf("read bursts not answered within %0d cycles", max_cycles));
  endtask

  // MRd of accepted reads that have not reached the partner
  function int unsigned mrd_owed(int port);
    longint unsigned expected = 0;
    foreach (burst_reads[port][i])
    if (burst_reads[port][i].transfer.issued != 0)
      expected += burst_reads[port][i].expected.size();
    return int'(expected - (tags.mrd_count[port] - burst_mrd_base[port]));
  endfunction

  function int unsigned np_room(int port);
    bit [HeaderCreditWidth-1:0] room;
    room = env.partner[port].own_header_limit[ClassNonPosted] -
        HeaderCreditWidth'(sb.header_used[port][ClassNonPosted]);
    return int'(room);
  endfunction

  // 512-byte host writes and partner writes, nothing else
  task write_loop(int port);
    while (traffic_on) begin
      if (host_write_window[port] != 0 && host_pending(port, 1) < host_write_window[port])
        void'(random_host_write(port));
      if (dma_write_window[port] != 0 && dma_writes_pending(port) < dma_write_window[port])
        random_dma_write(port);
      @(posedge env.pipe_vif[0].clk);
    end
  endtask

  task start_writes();
    traffic_on = 1;
    for (int p = 0; p < PortCount; p++) begin
      automatic int port = p;
      fork
        write_loop(port);
      join_none
    end
  endtask

  // ---------------------------------------------------------------------------
  // Partner credits
  // ---------------------------------------------------------------------------
  // Hold the partner's non-posted credits so that it takes exactly TagCount more NP requests,
  // while posted credits keep coming back as the partner would send them
  function void start_keeping(int port);
    env.knobs[port].withhold_credits = 1;
    kept_seen[port] = env.partner[port].received.size();
    np_release_left[port] = TagCount - np_room(port);
    kept_headers[port] = 0;
    kept_data[port] = 0;
    keeping[port] = 1;
  endfunction

  function void keep_credits(int port);
    ikr_link_partner partner = env.partner[port];
    while (kept_seen[port] < partner.received.size()) begin
      ikr_tlp tlp = partner.received[kept_seen[port]];
      int c = int'(tlp.tlp_class());
      kept_seen[port]++;
      if (tlp.tlp_class() == ClassNonPosted && np_release_left[port] == 0) begin
        kept_headers[port]++;
        kept_data[port] += tlp.data_units();
        continue;
      end
      if (tlp.tlp_class() == ClassNonPosted) np_release_left[port]--;
      partner.own_header_limit[c] += 1;
      partner.own_data_limit[c] += DataCreditWidth'(tlp.data_units());
    end
  endfunction

  function void stop_keeping(int port);
    ikr_link_partner partner = env.partner[port];
    keep_credits(port);
    keeping[port] = 0;
    env.knobs[port].withhold_credits = 0;
    partner.own_header_limit[ClassNonPosted] += HeaderCreditWidth'(kept_headers[port]);
    partner.own_data_limit[ClassNonPosted] += DataCreditWidth'(kept_data[port]);
  endfunction

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  // Every tag in use with an MRd still waiting for one, and with credits held, no NP credit left
  task stall_monitor();
    forever begin
      @(posedge env.pipe_vif[0].clk);
      if (measuring) window_cycles++;
      for (int p = 0; p < PortCount; p++) begin
        int unsigned in_use;
        bit waiting;
        if (keeping[p]) keep_credits(p);
        tags.settle(p);
        in_use = tags.held_tag[p].size();
        if (in_use > TagCount)
          error($sformatf("port %0d holds %0d requests past their completions", p, in_use));
        if (in_use > peak_in_use[p]) peak_in_use[p] = in_use;
        waiting = in_use == TagCount && mrd_owed(p) != 0;
        if (measuring && waiting) waiting_cycles[p]++;
        stalled[p] = waiting && (!check_np_room || np_room(p) == 0);
        if (!stalled[p]) stall_broken[p] = 1;
      end
    end
  endtask

  // TLPs delineated on both PIPE directions: the first beat of the flit where a host MWr begins
  // and the last beat of the flit where a partner MWr ends. A clean channel is assumed, so resent
  // payload flits are skipped by sequence number.
  task write_monitor();
    ikr_flit_t flit[2][PortCount];
    int beat[2][PortCount];
    longint unsigned first_beat[2][PortCount];
    ikr_bytes_t stream[2][PortCount];
    int unsigned need[2][PortCount];
    longint unsigned tlp_first[2][PortCount];
    bit [SeqWidth-1:0] next_sequence[2][PortCount];
    bit sequence_known[2][PortCount];
    for (int d = 0; d < 2; d++)
    for (int p = 0; p < PortCount; p++) begin
      beat[d][p] = -1;
      need[d][p] = 0;
      sequence_known[d][p] = 0;
    end
    forever begin
      @(posedge env.pipe_vif[0].clk);
      flit_stamp++;
      if (env.host.vif.req.aw_valid && env.host.vif.resp.aw_ready) begin
        bit [AddrWidth-1:0] key = env.host.vif.req.aw.addr & ~AddrWidth'(63);
        if (!host_accept.exists(key)) host_accept[key] = flit_stamp;
      end
      for (int p = 0; p < PortCount; p++) begin
        ikr_link_pipe_tx_t tx = env.pipe_vif[p].tx;
        ikr_link_pipe_rx_t rx = env.pipe_vif[p].rx;
        bit valid[2];
        bit start[2];
        bit [BeatWidth-1:0] data[2];
        valid[0] = tx.data_valid === 1'b1 && tx.elec_idle !== 1'b1;
        start[0] = tx.start_flit === 1'b1;
        data[0]  = tx.data;
        valid[1] = rx.data_valid === 1'b1;
        start[1] = rx.start_flit === 1'b1;
        data[1]  = rx.data;
        for (int d = 0; d < 2; d++) begin
          if (!valid[d]) continue;
          if (start[d]) begin
            beat[d][p] = 0;
            first_beat[d][p] = flit_stamp;
          end
          if (beat[d][p] < 0) continue;
          ikr_flit_codec::unstripe(flit[d][p], beat[d][p], data[d]);
          beat[d][p]++;
          if (beat[d][p] == FlitBeats) begin
            ikr_link_control_t control = ikr_flit_codec::get_control(flit[d][p]);
            beat[d][p] = -1;
            if (control.flit_type != FlitPayload) continue;
            if (sequence_known[d][p] && control.sequence_number != next_sequence[d][p]) continue;
            next_sequence[d][p] = control.sequence_number + 1'b1;
            sequence_known[d][p] = 1;
            delineate(d, p, flit[d][p], first_beat[d][p], flit_stamp, stream[d][p], need[d][p],
                      tlp_first[d][p]);
          end
        end

        // Master write issue: the first cycle AW is valid with the address
        if (env.memory[p].vif.req.aw_valid) begin
          bit [AddrWidth-1:0] key = env.memory[p].vif.req.aw.addr & ~AddrWidth'(63);
          if (!dma_issue[p].exists(key)) dma_issue[p][key] = flit_stamp;
        end
      end
    end
  endtask

  function void delineate(int direction, int port, const ref ikr_flit_t flit,
                          input longint unsigned first, input longint unsigned last,
                          ref ikr_bytes_t stream, ref int unsigned need,
                          ref longint unsigned tlp_first);
    int unsigned position = 0;
    while (position < FlitTlpBytes) begin
      int unsigned take;
      if (need == 0) begin
        int unsigned header;
        ikr_tlp_kind_e kind;
        int unsigned length;
        if (flit[position] == 8'h00) break;
        if (!ikr_tlp::header_size_of(flit[position], header, kind)) break;
        length = {flit[position+2][1:0], flit[position+3]};
        need = header + (ikr_kind_has_data(kind) ? 4 * length : 0);
        stream.delete();
        tlp_first = first;
      end
      take = need - stream.size();
      if (take > FlitTlpBytes - position) take = FlitTlpBytes - position;
      for (int unsigned i = 0; i < take; i++) stream.push_back(flit[position+i]);
      position += take;
      if (stream.size() == need) begin
        ikr_tlp tlp;
        int unsigned consumed;
        need = 0;
        if (ikr_tlp::parse(stream, 0, tlp, consumed) && tlp.kind == KindMemWrite) begin
          bit [AddrWidth-1:0] key = tlp.address & ~AddrWidth'(63);
          if (direction == 0 && !tx_write_start[port].exists(key))
            tx_write_start[port][key] = tlp_first;
          if (direction == 1 && !rx_write_end[port].exists(key)) rx_write_end[port][key] = last;
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Figures
  // ---------------------------------------------------------------------------
  function void check_window_share(string figure, longint unsigned bytes, int unsigned target);
    real share = 100.0 * real'(bytes) / real'(RawBytesPerCycle * StallMeasureCycles);
    $display("MEASURE %s %.1f percent %0d", figure, share, target);
    if (share < real'(target))
      error($sformatf("%s is %.1f%% of the raw link rate, target %0d%%", figure, share, target));
  endfunction

  function real window_share(longint unsigned bytes);
    return 100.0 * real'(bytes) / real'(RawBytesPerCycle * StallMeasureCycles);
  endfunction

  // Where the link-to-host flits of a window went
  function void link_counts(int port, output int unsigned counts[7]);
    counts[0] = env.upstream[port].flits;
    counts[1] = env.upstream[port].uncorrectable_flits;
    counts[2] = env.partner[port].payload_flits_sent;
    counts[3] = env.partner[port].resent_flits;
    counts[4] = env.partner[port].recovery_entries;
    counts[5] = env.partner[port].replay_tx.selective_resends;
    counts[6] = env.partner[port].replay_tx.go_backs;
  endfunction

  function void report_link(int port, int unsigned start[7]);
    int unsigned counts[7];
    link_counts(port, counts);
    $display("port %0d link to host: %0d flits, %0d uncorrectable, %0d new payload, %0d resent (%0d selective, %0d go-back-N requests), %0d recoveries",
             port, counts[0] - start[0], counts[1] - start[1], counts[2] - start[2],
             counts[3] - start[3], counts[5] - start[5], counts[6] - start[6],
             counts[4] - start[4]);
  endfunction

  // Tags and waiting reads of one window
  function void check_stall(string label, int port, longint unsigned reads);
    real waiting = 100.0 * real'(waiting_cycles[port]) / real'(window_cycles);
    $display("MEASURE tags_in_use_%s %0d tags %0d", label, peak_in_use[port], TagCount);
    $display("port %0d: reads waited for a tag with all %0d in use in %.1f%% of the window (%0d of %0d cycles), %.2f reads per microsecond",
             port, TagCount, waiting, waiting_cycles[port], window_cycles,
             real'(reads) * CyclesPerMicrosecond / real'(window_cycles));
    if (peak_in_use[port] != TagCount)
      error($sformatf("port %0d had at most %0d tags in use, expected %0d", port,
                      peak_in_use[port], TagCount));
    if (waiting_cycles[port] == 0)
      error($sformatf("port %0d had no cycle with every tag in use and a read waiting", port));
  endfunction

  // ---------------------------------------------------------------------------
  // Throughput with stalled reads
  // ---------------------------------------------------------------------------
  // 512-byte partner writes on both ports and host writes on one port at a time. Each window
  // starts with a burst of reads per port that takes every tag. The writing port's MRd leave at
  // one per MWr while its host writes run, too slowly to fill the tags within the partner's
  // latency, so its host writes pause until both ports are stalled and resume as the window opens.
  task perf_stalled_reads(int unsigned round_trip, bit noisy);
    bit ok;
    string name = $sformatf("stalled_reads_rt%0d", round_trip);
    int unsigned target = noisy ? 84 : 85;
    longint unsigned tx_start;
    longint unsigned rx_start[PortCount];
    longint unsigned mrd_start[PortCount];
    longint unsigned cpl_start[PortCount];
    int unsigned link_start[PortCount][7];
    // Keep the writing port's host writes running through the fill, reads alternating on AR
    bit fill_under_writes = $test$plusargs("fill_under_writes");
    if (noisy) name = {name, "_noisy"};
    set_round_trip(round_trip);

    // 32 NP headers a round trip of 100 flits let MRd leave at one per 13 cycles, slower than
    // the tags come back, so the partner advertises the most the field holds
    if (round_trip > 8)
      for (int p = 0; p < PortCount; p++) begin
        env.knobs[p].own_credit[ClassNonPosted].header = 8'd255;
        env.partner[p].own_header_limit[ClassNonPosted] = 8'd255;
      end
    bring_up(ok, ControlSmallReads);
    if (!ok) return;
    backpressure(1000, 1000, 8);
    if (noisy) set_use_case_1_errors();
    posted_writes_only();
    watch_tags();
    for (int p = 0; p < PortCount; p++) begin
      env.completer[p].latency_min = 0;
      env.completer[p].latency_max = PartnerLatencyMax;
      dma_write_window[p] = 96;
    end
    fork
      stall_monitor();
    join_none
    start_writes();

    for (int p = 0; p < PortCount; p++) begin
      int unsigned waited = 0;
      host_write_window[p] = 48;
      env.wait_cycles(StallWarmupCycles);
      wait_bursts_done(20000);

      // Fill the tags of both ports
      if (!fill_under_writes) host_write_window[p] = 0;
      while (!fill_under_writes && host_pending(p, 1) != 0 && waited < FillCycles) begin
        @(posedge env.pipe_vif[0].clk);
        waited++;
      end
      for (int q = 0; q < PortCount; q++) begin
        peak_in_use[q] = 0;
        mrd_start[q] = tags.mrd_bytes[q];
        cpl_start[q] = tags.cpl_bytes[q];
      end
      issue_read_bursts(fill_under_writes ? -1 : p);
      waited = 0;
      while (!(stalled[0] && stalled[1]) && waited < FillCycles) begin
        @(posedge env.pipe_vif[0].clk);
        waited++;
      end
      host_write_window[p] = 48;

      tx_start = sb.tx_payload_bytes[p];
      for (int q = 0; q < PortCount; q++) begin
        rx_start[q] = sb.rx_payload_bytes[q];
        waiting_cycles[q] = 0;
        link_counts(q, link_start[q]);
      end
      window_cycles = 0;
      measuring = 1;
      env.wait_cycles(StallMeasureCycles);
      measuring = 0;

      check_window_share($sformatf("tx_payload_share_%s_port%0d", name, p),
                         sb.tx_payload_bytes[p] - tx_start, target);
      for (int q = 0; q < PortCount; q++) begin
        check_window_share($sformatf("rx_payload_share_%s_port%0d_host_port%0d", name, q, p),
                           sb.rx_payload_bytes[q] - rx_start[q], target);
        check_stall($sformatf("%s_port%0d_host_port%0d", name, q, p), q, StallReads);
        $display("port %0d read load: MRd %.2f%% of host to link, completions %.2f%% of link to host",
                 q, window_share(tags.mrd_bytes[q] - mrd_start[q]),
                 window_share(tags.cpl_bytes[q] - cpl_start[q]));
        if (!burst_done(q)) error($sformatf("port %0d read burst not answered in the window", q));
        report_link(q, link_start[q]);
      end
      host_write_window[p] = 0;
    end
    stop_traffic(ok, 400000);
    wait_posted_delivered();
    check_all();
  endtask

  // ---------------------------------------------------------------------------
  // Latency with stalled reads
  // ---------------------------------------------------------------------------
  // Posted writes in both directions while every tag is in use and MRds wait for one, and with
  // np_blocked also while the partner holds every NP credit. A sample counts only when that state
  // held on its port for the whole sample.
  task perf_stalled_latency(bit np_blocked);
    bit ok;
    string name = "stalled_reads";
    string state = "every tag in use and reads waiting";
    int unsigned samples[PortCount];
    int unsigned worst_tx;
    int unsigned worst_rx;
    int unsigned sample_index;
    if (np_blocked) begin
      name  = {name, "_np_blocked"};
      state = {state, ", NP credit used up"};
    end
    bring_up(ok, ControlSmallReads);
    if (!ok) return;
    backpressure(1000, 1000, 2);
    posted_writes_only();
    watch_tags();

    // Random latency up to 4 us, with a floor so that the full state lasts long enough to sample
    for (int p = 0; p < PortCount; p++) begin
      env.completer[p].latency_min = LatencyFloor;
      env.completer[p].latency_max = PartnerLatencyMax;
    end
    check_np_room = np_blocked;
    fork
      stall_monitor();
      write_monitor();
    join_none
    env.wait_cycles(1000);

    for (int burst = 0; burst < BurstLimit && (samples[0] < StallSamples || samples[1] < StallSamples);
         burst++) begin
      int unsigned waited = 0;
      for (int p = 0; p < PortCount; p++) if (np_blocked) start_keeping(p);
      issue_read_bursts();
      while (!(stalled[0] && stalled[1]) && waited < FillCycles) begin
        @(posedge env.pipe_vif[0].clk);
        waited++;
      end
      if (!(stalled[0] && stalled[1])) begin
        error($sformatf("burst %0d: ports never had %s", burst, state));
        break;
      end

      while ((stalled[0] || stalled[1]) && (samples[0] < StallSamples || samples[1] < StallSamples))
      begin
        bit [AddrWidth-1:0] host_address[PortCount];
        bit [AddrWidth-1:0] dma_address[PortCount];
        for (int p = 0; p < PortCount; p++) begin
          host_address[p] = ikr_env::MmioBase[p] + WriteRegion + AddrWidth'(64 * sample_index);
          dma_address[p] = ikr_env::DmaBase + WriteRegion + AddrWidth'(64 * sample_index);
          stall_broken[p] = !stalled[p];
          void'(sb.host_write(p, host_address[p], random_bytes(64), port_id(p)));
          void'(sb.dma_write(p, dma_address[p], 4, 0));
        end
        sample_index++;
        env.wait_cycles(SampleCycles);
        for (int p = 0; p < PortCount; p++) begin
          longint unsigned accept = host_accept.exists(host_address[p]) ?
              host_accept[host_address[p]] : 0;
          longint unsigned first = tx_write_start[p].exists(host_address[p]) ?
              tx_write_start[p][host_address[p]] : 0;
          longint unsigned last = rx_write_end[p].exists(dma_address[p]) ?
              rx_write_end[p][dma_address[p]] : 0;
          longint unsigned issue = dma_issue[p].exists(dma_address[p]) ?
              dma_issue[p][dma_address[p]] : 0;
          if (stall_broken[p]) continue;
          if (accept == 0 || first == 0 || last == 0 || issue == 0) begin
            error($sformatf(
                  "port %0d sample %0d: a write took more than %0d cycles (accept %0d, first beat %0d, last beat %0d, AW %0d)",
                  p, sample_index, SampleCycles, accept, first, last, issue));
            continue;
          end
          $display("port %0d stalled sample: TX latency %0d cycles, RX latency %0d cycles", p,
                   first - accept, issue - last);
          if (int'(first - accept) > worst_tx) worst_tx = int'(first - accept);
          if (int'(issue - last) > worst_rx) worst_rx = int'(issue - last);
          samples[p]++;
        end
      end
      for (int p = 0; p < PortCount; p++) if (np_blocked) stop_keeping(p);
      wait_bursts_done(20000);
      env.wait_cycles(200);
    end

    for (int p = 0; p < PortCount; p++) begin
      $display("MEASURE tags_in_use_%s_port%0d %0d tags %0d", name, p, peak_in_use[p], TagCount);
      $display("port %0d: %0d samples with %s", p, samples[p], state);
      if (samples[p] < StallSamples)
        error($sformatf("port %0d took %0d samples in the stalled state, expected %0d", p,
                        samples[p], StallSamples));
    end
    $display("MEASURE tx_write_latency_%s %0d cycles %0d", name, worst_tx, TxLatencyTarget);
    $display("MEASURE rx_write_latency_%s %0d cycles %0d", name, worst_rx, RxLatencyTarget);
    if (worst_tx > TxLatencyTarget)
      error($sformatf(
            "host write took %0d cycles from AXI accept to its first PIPE beat, target %0d",
            worst_tx,
            TxLatencyTarget
            ));
    if (worst_rx > RxLatencyTarget)
      error($sformatf(
            "partner write took %0d cycles from its last PIPE beat to AW, target %0d",
            worst_rx,
            RxLatencyTarget
            ));
    stop_traffic(ok);
    check_all();
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  virtual task dispatch(string name, output bit found);
    found = 1;
    case (name)
      "perf_stalled_reads_rt8": perf_stalled_reads(8, 0);
      "perf_stalled_reads_rt100": perf_stalled_reads(100, 0);
      "perf_stalled_reads_rt8_noisy": perf_stalled_reads(8, 1);
      "perf_stalled_reads_latency": perf_stalled_latency(0);
      "perf_stalled_reads_latency_np_blocked": perf_stalled_latency(1);
      default: super.dispatch(name, found);
    endcase
  endtask
endclass
// verilator lint_on UNUSEDSIGNAL
