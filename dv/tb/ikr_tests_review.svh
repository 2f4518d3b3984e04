// Tests of the design review cases

// Trace records and port numbers are read only in part.
// verilator lint_off UNUSEDSIGNAL
class ikr_tests_review extends ikr_tests_replay;
  localparam bit [15:0] PortPostedDropped = 16'h038;
  localparam bit [31:0] StatusQuiesced = 32'h0000_0040;
  localparam int unsigned SeverityAdvisory = 1;
  localparam int unsigned FloodWindowCycles = 400;  // one microsecond
  localparam int unsigned FloodLimit = 16;  // FLOOD_LIMIT reset value
  // The automatic NAK timeout is the measured round trip plus the resend wait plus this margin
  localparam int unsigned NakMarginCycles = 64;
  localparam int unsigned CauseWindow = 1000;  // under one sequence wrap at full rate
  localparam int unsigned PostedHeaders = 64;
  localparam int unsigned PostedUnits = 1856;
  localparam int unsigned HeaderOnlyCplBytes = 12;

  bit credit_watch;
  int unsigned credit_excess[PortCount];
  ikr_axi_transfer open_at_error[$];

  function new(ikr_env env);
    super.new(env);
  endfunction

  task set_severity(int port, int unsigned error_number, int unsigned severity);
    bit [31:0] value;
    read_port(port, PortSeverity, value);
    value[2*error_number+:2] = 2'(severity);
    env.write_register(port_reg(port, PortSeverity), value);
  endtask

  // ---------------------------------------------------------------------------
  // Row 3: header-only completion flood with a lost flit in the middle
  // ---------------------------------------------------------------------------
  // Queue a flood of stray completions with DMA writes between them, at the partner's full
  // rate; returns the number of completions and the first of them
  function int unsigned queue_flood(int port, int unsigned flits, int unsigned writes,
                                    output ikr_tlp first);
    int unsigned count = flits * FlitTlpBytes / HeaderOnlyCplBytes;
    int unsigned stride = count / (writes + 1);
    first = null;
    for (int unsigned i = 0; i < count; i++) begin
      ikr_tlp cpl = stray_completion(8'(i));
      if (first == null) first = cpl;
      env.partner[port].send(cpl);

      // A write between completions keeps its place in the stream
      if (writes != 0 && i % stride == stride - 1 && i / stride < writes) begin
        ikr_tlp write = sb.dma_write(
            port, ikr_env::DmaBase + WriteRegion + AddrWidth'(PageBytes * (i / stride)), 64, 0
        );
        void'(env.requester[port].outbound.pop_back());
        env.partner[port].send(write);
      end
    end
    return count;
  endfunction

  task review_cpl_flood_lost_flit();
    bit ok;
    int port = FaultyPort;
    int unsigned unexpected_before;
    int unsigned unexpected_after;
    int unsigned floods_before;
    int unsigned floods_after;
    int unsigned count;
    int unsigned floods;
    int unsigned flood_ceiling;
    longint unsigned start;
    longint unsigned counted;
    longint unsigned contained;
    ikr_tlp first;
    ikr_fault_rule loss;
    bit [31:0] status;
    start_replay(ok);
    if (!ok) return;

    // Advisory flood first, so that every completion of the burst is processed and counted
    set_severity(port, ErrCplFlood, SeverityAdvisory);
    error_count(port, ErrUnexpectedCpl, unexpected_before);
    error_count(port, ErrCplFlood, floods_before);
    start = now();
    $display("port %0d advisory flood starts at cycle %0d", port, start);
    loss = add_rule(port, Upstream, ActCorrupt);
    loss.on_sequence(partner_next(port) + 24, CopyFirst);
    count = queue_flood(port, 48, 8, first);
    wait_partner_idle(port, 60000);
    for (int unsigned i = 0; i < 200; i++) begin
      error_count(port, ErrUnexpectedCpl, unexpected_after);
      if (unexpected_after - unexpected_before >= count) break;
      env.wait_cycles(50);
    end
    counted = now();
    env.wait_cycles(400);
    error_count(port, ErrUnexpectedCpl, unexpected_after);
    error_count(port, ErrCplFlood, floods_after);
    floods = floods_after - floods_before;

    // Each completion is checked once: none lost in the hold buffer, none taken twice
    if (!loss.done()) error($sformatf("port %0d: the flit to lose was never sent", port));
    if (unexpected_after - unexpected_before != count)
      error($sformatf(
            "port %0d counted %0d unexpected completions for the %0d stray completions sent",
            port,
            unexpected_after - unexpected_before,
            count
            ));

    // One flood event per microsecond window with more than FLOOD_LIMIT completions
    flood_ceiling = int'((counted - start) / FloodWindowCycles) + 2;
    if (count / (FloodLimit + 1) < flood_ceiling) flood_ceiling = count / (FloodLimit + 1);
    $display("MEASURE cpl_flood_completions %0d", count);
    $display("MEASURE cpl_flood_events %0d windows_at_most %0d", floods, flood_ceiling);
    $display("MEASURE cpl_flood_go_back_n_naks %0d selective_naks %0d", naks(
             port, Downstream, NakGoBackN, start), naks(port, Downstream, NakSelective, start));
    if (floods == 0 || floods > flood_ceiling)
      error($sformatf(
            "port %0d counted %0d completion floods for %0d completions over %0d cycles, expected 1 to %0d",
            port,
            floods,
            count,
            counted - start,
            flood_ceiling
            ));
    read_port(port, ikr_env::PortErrorStatus, status);
    if (!status[ErrCplFlood] || !status[ErrUnexpectedCpl])
      error($sformatf("port %0d ERROR_STATUS %04h after an advisory flood", port, status[15:0]));
    read_port(port, ikr_env::PortLinkStatus, status);
    if ((status & StatusContained) != 0) error("an advisory completion flood contained the port");
    sb.check_dma_writes(port);

    // Default severity: the same burst contains the port within its first microsecond, so it
    // needs no lost flit
    env.write_register(port_reg(port, ikr_env::PortErrorStatus), 32'h0000_FFFF);
    set_port(port, PortCommand, 32'h2);
    set_severity(port, ErrCplFlood, 3);
    start = now();
    count = queue_flood(port, 48, 0, first);
    wait_contained(port, 20000, ok, contained);
    if (!ok) return;
    $display("port %0d contained at cycle %0d, %0d go-back-N NAKs since cycle %0d", port, now(),
             naks(port, Downstream, NakGoBackN, start), start);
    check_logged(port, ErrCplFlood, first);
    restore_partner(port);
    release_port(port, ok);
    if (!ok) return;
    $display("port %0d back in L0 at cycle %0d", port, now());
    sb.restart(port);
    partner_flits(port, 8);
    host_writes(port, 8);
    wait_partner_idle(port, 20000);
    finish_replay();
  endtask

  // ---------------------------------------------------------------------------
  // Row 4: host read completions at one flit in 100 lost, go-back-N by cause
  // ---------------------------------------------------------------------------
  // Go-back-N NAKs of the port on the wire, sorted by what started each fall-back
  task go_back_causes(int port, output int unsigned events, output int unsigned repeats,
                      output int unsigned timer, output int unsigned second_loss,
                      output int unsigned overflow);
    bit active;
    bit [SeqWidth-1:0] active_e;

    // Shortest automatic timeout, for a resend wait of zero
    int unsigned nak_floor = FlitBeats * (env.upstream[port].latency_flits +
        env.downstream[port].latency_flits) + NakMarginCycles;
    events = 0;
    repeats = 0;
    timer = 0;
    second_loss = 0;
    overflow = 0;
    foreach (trace[port][Downstream][i]) begin
      ikr_wire_event_t event_record = trace[port][Downstream][i];
      bit [SeqWidth-1:0] e = event_record.control.ack + 1;
      longint unsigned at = event_record.pushed;
      longint unsigned from = at > CauseWindow ? at - CauseWindow : 0;
      int unsigned lost_copies = 0;
      bit nak_lost = 0;
      bit nak_old = 0;
      bit resend_lost = 0;
      int unsigned ahead = 0;
      if (!event_record.good || event_record.control.flit_type == FlitTraining) continue;
      if (event_record.control.nak_kind != NakGoBackN) begin
        if (active && e != active_e) active = 0;
        continue;
      end
      if (active && e == active_e) begin
        repeats++;
        continue;
      end
      active   = 1;
      active_e = e;
      events++;

      // Selective NAKs of E before the fall-back
      for (int j = i - 1; j >= 0; j--) begin
        ikr_wire_event_t earlier = trace[port][Downstream][j];
        if (earlier.pushed < from) break;
        if (!earlier.good || earlier.control.flit_type == FlitTraining) continue;
        if (earlier.control.nak_kind != NakSelective || naked_sequence(earlier.control) != e)
          continue;
        if (earlier.lost) nak_lost = 1;
        if (earlier.pushed + nak_floor <= at) nak_old = 1;
      end

      // Copies of E the partner sent, and how far ahead the newest arrival was
      foreach (trace[port][Upstream][j]) begin
        ikr_wire_event_t sent = trace[port][Upstream][j];
        if (sent.pushed < from || sent.pushed >= at) continue;
        if (!sent.good || sent.control.flit_type != FlitPayload) continue;
        if (sent.control.sequence_number == e && sent.lost) begin
          lost_copies++;
          if (sent.resent) resend_lost = 1;
        end
        if (!sent.lost && SeqWidth'(sent.control.sequence_number - e) < 128)
          ahead = 32'(SeqWidth'(sent.control.sequence_number - e));
      end
      if (nak_lost || resend_lost || lost_copies >= 2) second_loss++;
      else if (nak_old) timer++;
      else begin
        overflow++;
        $display(
            "port %0d go-back-N for E = %0d at %0d without a second loss or NAK timeout: %0d copies lost, newest arrival E + %0d",
            port, e, at, lost_copies, ahead);
      end
    end
  endtask

  task review_host_read_stream_errors();
    bit ok;
    ikr_fault_rule loss[PortCount][2];
    int unsigned every;
    if (!$value$plusargs("loss_every=%d", every)) every = 100;
    for (int p = 0; p < PortCount; p++) begin
      env.downstream[p].latency_flits = 4;
      env.upstream[p].latency_flits   = 4;
    end
    start_replay(ok);
    if (!ok) return;
    backpressure(1000, 1000, 20);
    config_rate = 0;
    read_bytes_max = 2048;
    for (int p = 0; p < PortCount; p++) begin
      env.completer[p].latency_max = 40;
      host_write_window[p] = 0;
      host_read_window[p] = 32;
      dma_write_window[p] = 0;
      dma_read_window[p] = 0;
      env.downstream[p].correctable_rate = 500;
      env.upstream[p].correctable_rate = 500;
      for (int d = 0; d < 2; d++) begin
        loss[p][d] = add_rule(p, 1'(d), ActCorrupt);
        loss[p][d].every = every;
        loss[p][d].phase = $urandom_range(every - 1);
        loss[p][d].count = Forever;
      end
    end
    start_traffic();
    env.wait_cycles(24000);
    for (int p = 0; p < PortCount; p++) begin
      for (int d = 0; d < 2; d++) loss[p][d].enabled = 0;
      env.downstream[p].set_clean();
      env.upstream[p].set_clean();
    end
    finish_replay();

    for (int p = 0; p < PortCount; p++) begin
      int unsigned events;
      int unsigned repeats;
      int unsigned timer;
      int unsigned second_loss;
      int unsigned overflow;
      int unsigned reads = 0;
      go_back_causes(p, events, repeats, timer, second_loss, overflow);
      for (int i = 0; i < sb.host_reads[p].size(); i++)
      if (sb.host_reads[p][i].transfer.resp == AxiRespOkay) reads++;
      $display(
          "MEASURE host_read_stream_port%0d reads %0d flits_up %0d payload_flits_up %0d lost_up %0d lost_down %0d",
          p, reads, trace[p][Upstream].size(), env.partner[p].payload_flits_sent,
          loss[p][Upstream].hits, loss[p][Downstream].hits);
      $display(
          "MEASURE host_read_stream_port%0d go_back_n_events %0d repeats %0d second_loss %0d nak_timer %0d hold_overflow %0d",
          p, events, repeats, second_loss, timer, overflow);
      $display("MEASURE host_read_stream_port%0d selective_naks %0d", p, naks(p, Downstream,
                                                                              NakSelective, 0));
      if (overflow != 0)
        error($sformatf(
              "port %0d fell back to go-back-N %0d times with the hold buffer full behind a single loss",
              p,
              overflow
              ));
      if (loss[p][Upstream].hits < 20)
        error($sformatf(
              "port %0d: only %0d flits of the stream were lost", p, loss[p][Upstream].hits));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Row 8: RX posted buffer with AXI W held off
  // ---------------------------------------------------------------------------
  // The partner's posted room as it counts it never exceeds the credit the port advertised
  task watch_partner_credit();
    credit_watch = 1;
    while (credit_watch) begin
      @(posedge env.pipe_vif[0].clk);
      for (int p = 0; p < PortCount; p++) begin
        ikr_link_partner partner = env.partner[p];
        bit [HeaderCreditWidth-1:0] header_room;
        bit [DataCreditWidth-1:0] data_room;
        if (!partner.link_up()) continue;
        header_room = partner.design_header_limit[ClassPosted] - partner.header_consumed[ClassPosted];
        data_room = partner.design_data_limit[ClassPosted] - partner.data_consumed[ClassPosted];
        if (header_room > HeaderCreditWidth'(PostedHeaders) ||
            data_room > DataCreditWidth'(PostedUnits))
          credit_excess[p]++;
      end
    end
  endtask

  // Queue posted writes of the given sizes at page starts, wait until all have left the partner
  task hold_and_send(int port, int unsigned sizes[$], string what);
    int unsigned data_units;
    bit [31:0] value;
    env.memory[port].ready_rate = 0;
    foreach (sizes[i]) begin
      void'(sb.dma_write(
          port,
          ikr_env::DmaBase + WriteRegion + AddrWidth'(PageBytes * write_slot[port]),
          sizes[i],
          i % 8
      ));
      write_slot[port]++;
      data_units += (sizes[i] + 15) / 16;
    end
    for (
        int unsigned i = 0;
        i < 20000 && !(env.partner[port].idle() && env.requester[port].outbound.size() == 0);
        i++
    )
      @(posedge env.pipe_vif[0].clk);
    if (!env.partner[port].idle() || env.requester[port].outbound.size() != 0)
      error($sformatf(
            "port %0d %s: the partner could not send %0d writes of %0d data credits within the advertised credit",
            port,
            what,
            sizes.size(),
            data_units
            ));
    env.wait_cycles(2000);
    if (env.memory[port].bursts.size() != sb.aw_count[port] || sb.b_count[port] != sb.aw_count[port])
      error($sformatf("port %0d %s: AXI moved while AW and W were held", port, what));
    read_port(port, ikr_env::PortErrorStatus, value);
    if (value[15:0] != 0)
      error(
          $sformatf(
          "port %0d %s: ERROR_STATUS %04h with W held and the buffer full", port, what, value[15:0]
          ));
    read_port(port, ikr_env::PortLinkStatus, value);
    if ((value & StatusContained) != 0) error($sformatf("port %0d %s: contained", port, what));
    $display("MEASURE rx_posted_%s_port%0d headers %0d units %0d", what, port, sizes.size(),
             data_units);

    // W resumes; every write lands once with its data
    env.memory[port].ready_rate = 1000;
    for (int unsigned i = 0; i < 20000 && dma_writes_pending(port) != 0; i++)
      @(posedge env.pipe_vif[0].clk);
    if (dma_writes_pending(port) != 0)
      error(
          $sformatf(
          "port %0d %s: %0d writes without B after W resumed", port, what, dma_writes_pending(port)
          ));
  endtask

  task review_rx_posted_padding();
    bit ok;
    int unsigned sizes[$];
    int unsigned count;
    bit [31:0] value;
    bring_up(ok);
    if (!ok) return;
    fork
      watch_partner_credit();
    join_none

    // The review's mix: 64 headers and 994 units, 17,536 bytes stored from beat starts
    for (int i = 0; i < 30; i++) sizes.push_back(512);
    for (int i = 0; i < 34; i++) sizes.push_back(16);
    sizes.shuffle();
    for (int p = 0; p < PortCount; p++) hold_and_send(p, sizes, "review_mix");

    // Every advertised unit in 64 writes of 464 bytes: 48 bytes of padding each, buffer full
    sizes.delete();
    for (int unsigned i = 0; i < PostedHeaders; i++)
      sizes.push_back(PostedUnits / PostedHeaders * 16);
    for (int p = 0; p < PortCount; p++) hold_and_send(p, sizes, "full_credit");
    credit_watch = 0;

    for (int p = 0; p < PortCount; p++) begin
      if (credit_excess[p] != 0)
        error($sformatf(
              "port %0d partner held more posted room than advertised in %0d cycles",
              p,
              credit_excess[p]
              ));
      error_count(p, ErrCreditOverflow, count);
      if (count != 0) error($sformatf("port %0d counted %0d credit overflows", p, count));
      read_port(p, PortPostedDropped, value);
      if (value != 0) error($sformatf("port %0d dropped %0d posted writes", p, value));
    end
    stop_traffic(ok);
    check_all();
  endtask

  // ---------------------------------------------------------------------------
  // Credit overflow with the DMA master held off
  // ---------------------------------------------------------------------------
  // The partner fills every posted credit while AW, W and AR are held, so the receive posted
  // queue is full, and then sends past its limit. The overflow must contain the port and every
  // open host request must be answered while AXI is still held.
  task err_credit_overflow_stalled();
    bit ok;
    int port = FaultyPort;
    int unsigned sizes[$];
    int unsigned bursts_held;
    int unsigned reads_open;
    ikr_tlp header;
    ikr_tlp extra_writes[$];
    bit found_extra;
    longint unsigned sent;
    longint unsigned contained;
    bit [31:0] value;
    bring_up(ok);
    if (!ok) return;

    // Host reads left open at the partner, to be answered by the containment
    env.knobs[port].withhold_completions = 1;
    for (int i = 0; i < 8; i++)
      void'(sb.host_read(
          port, ikr_env::MmioBase[port] + ReadRegion + AddrWidth'(512 * i), 512, port_id(port)
      ));

    // Every posted header and data unit in use, AXI held from here to the end of the checks
    for (int unsigned i = 0; i < PostedHeaders; i++)
      sizes.push_back(PostedUnits / PostedHeaders * 16);
    env.memory[port].ready_rate = 0;
    foreach (sizes[i]) begin
      void'(sb.dma_write(port, ikr_env::DmaBase + WriteRegion + AddrWidth'(PageBytes * i), sizes[i],
                         i % 8));
    end
    for (
        int unsigned i = 0;
        i < 20000 && !(env.partner[port].idle() && env.requester[port].outbound.size() == 0);
        i++
    )
      @(posedge env.pipe_vif[0].clk);
    if (!env.partner[port].idle() || env.requester[port].outbound.size() != 0) begin
      error("the partner could not send its credited writes");
      return;
    end
    env.wait_cycles(1000);
    bursts_held = env.memory[port].bursts.size();
    read_port(port, ikr_env::PortLinkStatus, value);
    if ((value & StatusContained) != 0) begin
      error("port contained within the advertised credit");
      return;
    end

    // Writes past the limit. The master bridge may already hold the first beats of the write at
    // the head of the queue in its W buffer while AXI is held, and the credits of those beats
    // return, so the first failing TLP is the first of these that the partner finds past its
    // credit, and the header log must hold that one.
    env.knobs[port].ignore_credits = 1;
    sent = env.host.cycle;
    for (int unsigned i = 0; i < 16; i++)
      extra_writes.push_back(sb.dma_write(
          port, ikr_env::DmaBase + WriteRegion + AddrWidth'(PageBytes * (64 + i)), sizes[0], 0
      ));
    wait_contained(port, ResponseBound, ok, contained);
    if (!ok) return;
    $display("MEASURE credit_overflow_stalled_detect %0d cycles %0d",
             contained > sent ? contained - sent : 0, ResponseBound);
    open_requests(port, open_at_error);
    reads_open = open_at_error.size();
    check_responses(port, contained);
    if (env.memory[port].bursts.size() != bursts_held || env.memory[port].ready_rate != 0)
      error("AXI moved on the contained port before its responses were checked");
    $display("port %0d: contained with %0d host requests open and AXI held", port, reads_open);
    header = env.partner[port].first_overflow;
    found_extra = 0;
    foreach (extra_writes[i]) if (extra_writes[i] == header) found_extra = 1;
    if (header == null || !found_extra)
      error("the partner found no extra write past its credit, or an earlier TLP");
    else check_logged(port, ErrCreditOverflow, header);

    // AXI resumes, the port is released and carries traffic again
    env.memory[port].ready_rate = 800;
    restore_partner(port);
    for (int unsigned i = 0; i < 20000 && host_pending(port, 1) + host_pending(port, 0) != 0; i++)
      @(posedge env.pipe_vif[0].clk);
    sb.check_host_requests(port, 1);
    release_port(port, ok);
    if (!ok) return;
    sb.restart(port);
    start_traffic();
    env.wait_cycles(6000);
    stop_traffic(ok);
    check_all();
  endtask

  // ---------------------------------------------------------------------------
  // Row 6: containment with a slow AXI memory, release written at once
  // ---------------------------------------------------------------------------
  function bit memory_busy(int port);
    ikr_axi_memory memory = env.memory[port];
    return memory.aw_queue.size() != 0 || memory.w_queue.size() != 0 ||
        memory.b_queue.size() != 0 || memory.r_queue.size() != 0;
  endfunction

  task review_contain_slow_memory();
    bit ok;
    int port = FaultyPort;
    longint unsigned contained;
    longint unsigned released;
    longint unsigned injected;
    ikr_tlp header;
    bit [31:0] status;
    int unsigned writes_done;
    int unsigned reads_done;
    int unsigned held_polls;
    int unsigned issued;
    real rate_before;
    real rate_after;
    bit measured;
    bit answered;
    bring_up(ok);
    if (!ok) return;
    backpressure(1000, 1000, 40);
    env.memory[port].latency_min = 3000;
    env.memory[port].latency_max = 4000;

    // Paced host requests on port 0, whose read completions then wait behind the slow writes,
    // and the steady load on port 1 for its rate before and after
    dma_write_window[port] = 0;
    dma_read_window[port] = 0;
    host_write_window[port] = 4;
    host_read_window[port] = 4;
    start_steady_traffic(HealthyPort);
    start_paced_load(port);
    fork
      record_link_bytes(HealthyPort);
    join_none
    env.wait_cycles(3000);
    measure_port(HealthyPort, WindowCycles, rate_before);

    // 20 reads on AR first, because reads wait for the B of every earlier write
    for (int i = 0; i < 20; i++)
      void'(sb.dma_read(
          port, ikr_env::DmaBase + ReadRegion + AddrWidth'(PageBytes * i), 512, i % 8
      ));
    for (int unsigned i = 0; i < 4000 && env.memory[port].reads.size() < 20; i++)
      @(posedge env.pipe_vif[0].clk);
    for (int i = 0; i < 40; i++)
      void'(sb.dma_write(
          port, ikr_env::DmaBase + WriteRegion + AddrWidth'(PageBytes * i), 64 * (1 + i % 8), i % 8
      ));
    for (int unsigned i = 0; i < 4000 && env.memory[port].b_queue.size() < 40; i++)
      @(posedge env.pipe_vif[0].clk);
    if (env.memory[port].r_queue.size() != 20 || env.memory[port].b_queue.size() != 40) begin
      error($sformatf(
            "port %0d: %0d reads and %0d writes outstanding on AXI, expected 20 and 40",
            port,
            env.memory[port].r_queue.size(),
            env.memory[port].b_queue.size()
            ));
      return;
    end
    $display("MEASURE slow_memory_outstanding reads %0d writes %0d",
             env.memory[port].r_queue.size(), env.memory[port].b_queue.size());

    // Containment, then status cleared and RELEASE written at once. The response bound and port
    // 1's window run beside the release, and port 0's paced requests go on through both.
    header   = malformed_write();
    injected = env.host.cycle;
    env.partner[port].send(header);
    fork
      begin
        measure_after(HealthyPort, injected, 1, WindowCycles, rate_after);
        measured = 1;
      end
    join_none
    wait_contained(port, 4000, ok, contained);
    if (!ok) begin
      traffic_on = 0;
      return;
    end
    port_traffic[port] = 0;
    fork
      begin
        check_responses(port, contained);
        answered = 1;
      end
    join_none
    check_logged(port, ErrMalformed, header);
    env.write_register(port_reg(port, ikr_env::PortErrorStatus), 32'h0000_FFFF);
    set_port(port, PortCommand, 32'h2);
    set_port(port, PortCommand, 32'h1);
    if (!memory_busy(port)) error("the memory finished before the release was written");

    // Held while the memory still owes responses
    released = 0;
    for (int unsigned i = 0; i < 4000 && released == 0; i++) begin
      bit busy_before = memory_busy(port);
      read_port(port, ikr_env::PortLinkStatus, status);
      if ((status & StatusContained) == 0) begin
        released = env.host.cycle;
        break;
      end
      held_polls++;
      if (busy_before && memory_busy(port) && (status & StatusQuiesced) != 0)
        error($sformatf("port %0d QUIESCED with AXI responses still owed", port));
    end
    if (released == 0) begin
      error($sformatf("port %0d still contained after the memory finished", port));
      traffic_on = 0;
      return;
    end
    if (memory_busy(port))
      error($sformatf(
            "port %0d released with %0d B and %0d R still owed by the memory",
            port,
            env.memory[port].b_queue.size(),
            env.memory[port].r_queue.size()
            ));
    $display("MEASURE slow_memory_release_held %0d cycles after containment", released - contained);

    // No response arrives after the release
    writes_done = env.memory[port].writes_done;
    reads_done = env.memory[port].reads_done;
    issued = env.memory[port].bursts.size() + env.memory[port].reads.size();
    restore_partner(port);
    sb.check_dma_writes(port);
    sb.check_dma_reads(port, 1);
    wait_port_up(port, 400, ok);
    if (!ok) begin
      traffic_on = 0;
      return;
    end
    if (env.memory[port].writes_done != writes_done || env.memory[port].reads_done != reads_done ||
        env.memory[port].bursts.size() + env.memory[port].reads.size() != issued)
      error($sformatf("port %0d: AXI transactions or responses after the release", port));

    // Port 1's rate, then both ports checked up to here
    wait (answered && measured);
    paced_on[port] = 0;
    history_on = 0;
    $display("MEASURE slow_memory_healthy_port_rate %.1f percent_of_before 95",
             rate_before > 0 ? 100.0 * rate_after / rate_before : 0.0);
    if (rate_after < 0.95 * rate_before)
      error($sformatf(
            "port %0d moved %.1f bytes a cycle after the error, %.1f before",
            HealthyPort,
            rate_after,
            rate_before
            ));
    stop_traffic(ok);
    sb.check_host_requests(port, 1);
    sb.check_host_requests(HealthyPort);
    for (int i = 0; i < sb.host_reads[HealthyPort].size(); i++)
      check_read(sb.host_reads[HealthyPort][i], 0, 0);
    for (int i = 0; i < sb.config_reads[HealthyPort].size(); i++)
      check_read(sb.config_reads[HealthyPort][i], 0, 0);
    sb.check_dma_writes(HealthyPort);
    sb.check_dma_reads(HealthyPort);

    // Traffic again after retraining
    env.memory[port].latency_min = 1;
    env.memory[port].latency_max = 40;
    dma_write_window[port] = 8;
    dma_read_window[port] = 4;
    host_write_window[port] = 8;
    host_read_window[port] = 4;
    for (int p = 0; p < PortCount; p++) begin
      port_traffic[p] = 1;
      sb.restart(p);
    end
    traffic_run(8000);
  endtask

  // ---------------------------------------------------------------------------
  // Row 13: full read budget of port 0 at containment, full reads on port 1
  // ---------------------------------------------------------------------------
  task review_contain_full_read_budget();
    bit ok;
    int port = FaultyPort;
    ikr_host_request reads[$];
    ikr_tlp header;
    longint unsigned packed_at;
    longint unsigned arrival;
    longint unsigned contained;
    longint unsigned last;
    int unsigned beats;
    int unsigned first_mrd;
    real rate_before;
    real rate_after;
    bit measured;
    bring_up(ok);
    if (!ok) return;
    backpressure(1000, 1000, 20);
    config_rate = 0;
    read_bytes_max = 2048;
    env.knobs[port].withhold_completions = 1;
    first_mrd = env.completer[port].requests.size();

    // Port 0: 32 reads of 1 KB, 512 beats, never completed
    for (int i = 0; i < 32; i++) begin
      reads.push_back(sb.host_read(
                      port,
                      ikr_env::MmioBase[port] + ReadRegion + AddrWidth'(PageBytes * i),
                      1024,
                      port_id(
                          port)
                      ));
      beats += reads[$].transfer.beats();
    end

    // Port 1: 512-byte reads, 32 outstanding
    port_traffic[port] = 0;
    steady_writes = 0;
    steady_reads = 32;
    steady_dma_writes = 0;
    start_steady_traffic(HealthyPort);
    for (int unsigned i = 0; i < 10000 && env.completer[port].requests.size() - first_mrd < 64; i++)
      @(posedge env.pipe_vif[0].clk);
    env.wait_cycles(3000);
    foreach (reads[i])
      if (reads[i].transfer.done)
        error($sformatf("port %0d read %0d answered before containment", port, i));
    $display("MEASURE full_read_budget_outstanding reads %0d beats %0d MRd %0d", reads.size(),
             beats, env.completer[port].requests.size() - first_mrd);
    measure_port(HealthyPort, WindowCycles, rate_before);

    // Containment by a malformed TLP; the bound counts from its arrival at the port, and port
    // 1's window from the injection
    header = malformed_write();
    env.partner[port].send(header);
    fork
      begin
        measure_port(HealthyPort, WindowCycles, rate_after);
        measured = 1;
      end
    join_none
    while (env.partner[port].tx_queue[ClassPosted].size() != 0) @(posedge env.pipe_vif[0].clk);
    packed_at = env.host.cycle;
    arrival   = packed_at + longint'(FlitBeats * env.upstream[port].latency_flits);
    wait_contained(port, 4000, ok, contained);
    if (!ok) begin
      traffic_on = 0;
      return;
    end
    for (int unsigned i = 0; i < 4 * ResponseBound; i++) begin
      bit all_done = 1;
      foreach (reads[k]) all_done &= reads[k].transfer.done;
      if (all_done) break;
      @(posedge env.pipe_vif[0].clk);
    end
    foreach (reads[k]) begin
      if (!reads[k].transfer.done) error($sformatf("port %0d read %0d has no response", port, k));
      else begin
        if (reads[k].transfer.finished > last) last = reads[k].transfer.finished;
        if (reads[k].transfer.resp != AxiRespSlverr)
          error($sformatf(
                "port %0d read %0d answered %0d, its completions never came",
                port,
                k,
                reads[k].transfer.resp
                ));
      end
    end
    $display(
        "MEASURE contain_full_read_budget_last_response %0d cycles 2000 (%0d after CONTAINED was read)",
        last - arrival, last > contained ? last - contained : 0);
    if (last > arrival + longint'(ResponseBound))
      error($sformatf(
            "port %0d: last of 32 reads answered %0d cycles after the error arrived",
            port,
            last - arrival
            ));

    wait (measured);
    $display("MEASURE contain_full_read_budget_healthy_port_rate %.1f percent_of_before 95",
             rate_before > 0 ? 100.0 * rate_after / rate_before : 0.0);
    if (rate_after < 0.95 * rate_before)
      error($sformatf(
            "port %0d moved %.1f bytes a cycle after the error, %.1f before",
            HealthyPort,
            rate_after,
            rate_before
            ));

    // Port 1 unharmed; port 0 requests checked with drops allowed
    stop_traffic(ok);
    sb.check_host_requests(port, 1);
    sb.check_host_requests(HealthyPort);
    for (int i = 0; i < sb.host_reads[HealthyPort].size(); i++)
      check_read(sb.host_reads[HealthyPort][i], 0, 0);
    $display("port %0d: %0d reads checked", HealthyPort, sb.host_reads[HealthyPort].size());
  endtask

  virtual task dispatch(string name, output bit found);
    found = 1;
    case (name)
      "review_cpl_flood_lost_flit": review_cpl_flood_lost_flit();
      "review_host_read_stream_errors": review_host_read_stream_errors();
      "review_rx_posted_padding": review_rx_posted_padding();
      "review_contain_slow_memory": review_contain_slow_memory();
      "review_contain_full_read_budget": review_contain_full_read_budget();
      "err_credit_overflow_stalled": err_credit_overflow_stalled();
      default: super.dispatch(name, found);
    endcase
  endtask
endclass
// verilator lint_on UNUSEDSIGNAL
