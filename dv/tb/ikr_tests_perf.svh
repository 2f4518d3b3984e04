// Throughput and latency measurements

typedef class ikr_tests_nak_timer;

// PIPE and link control snapshots are read only in part.
// verilator lint_off UNUSEDSIGNAL
class ikr_tests_perf extends ikr_tests_errors;
  localparam int unsigned RawBytesPerCycle = BeatBytes;
  localparam int unsigned WarmupCycles = 4000;
  localparam int unsigned MeasureCycles = 20000;
  localparam int unsigned ShortWarmupCycles = 3000;
  localparam int unsigned ShortReceiveCycles = 12000;
  localparam int unsigned ShortTransmitCycles = 10000;
  localparam int unsigned LatencySamples = 8;
  localparam int unsigned TxLatencyTarget = 48;
  localparam int unsigned RxLatencyTarget = 40;
  localparam bit [15:0] PortNakTimeout = 16'h018;
  localparam bit [31:0] NakTimeoutReset = 32'h0020_0000;  // repeat 32, automatic timeout

  // Cycle stamps of the latency monitor
  longint unsigned stamp;
  longint unsigned host_aw_accept[$];
  longint unsigned tx_payload_start[PortCount][$];
  longint unsigned rx_payload_last[PortCount][$];
  longint unsigned dma_aw_valid[PortCount][$];

  // Flit slots by cause over each measurement window
  ikr_slot_monitor slot_monitor;

  // Channel counts at the start of each port's window, to partner and to port
  int unsigned window_flits[PortCount][2];
  int unsigned window_losses[PortCount][2];

  function new(ikr_env environment);
    super.new(environment);
  endfunction

  // Before bring-up, while the channels are empty. A new object and a new thread draw from the
  // test's random stream, so the stream is put back and the stimulus stays as the seed gives it.
  task start_slot_monitor();
    string random_state;
    if (slot_monitor != null) return;
    random_state = process::self().get_randstate();
    slot_monitor = new(env);
    fork
      slot_monitor.run();
    join_none
    process::self().set_randstate(random_state);
  endtask

  // Payload flits on both PIPE directions, host AW accepts and DMA AW offers
  task latency_monitor();
    ikr_flit_t tx_flit[PortCount];
    ikr_flit_t rx_flit[PortCount];
    int tx_beat[PortCount];
    int rx_beat[PortCount];
    longint unsigned tx_start[PortCount];
    bit aw_seen[PortCount];
    ikr_link_control_t control;
    for (int p = 0; p < PortCount; p++) begin
      tx_beat[p] = -1;
      rx_beat[p] = -1;
    end
    forever begin
      @(posedge env.pipe_vif[0].clk);
      stamp++;
      if (env.host.vif.req.aw_valid && env.host.vif.resp.aw_ready) host_aw_accept.push_back(stamp);
      for (int p = 0; p < PortCount; p++) begin
        ikr_link_pipe_tx_t tx = env.pipe_vif[p].tx;
        ikr_link_pipe_rx_t rx = env.pipe_vif[p].rx;

        // Transmit: first beat of each payload flit
        if (tx.data_valid === 1'b1 && tx.elec_idle !== 1'b1) begin
          if (tx.start_flit === 1'b1) begin
            tx_beat[p]  = 0;
            tx_start[p] = stamp;
          end
          if (tx_beat[p] >= 0) begin
            ikr_flit_codec::unstripe(tx_flit[p], tx_beat[p], tx.data);
            tx_beat[p]++;
            if (tx_beat[p] == FlitBeats) begin
              control = ikr_flit_codec::get_control(tx_flit[p]);
              if (control.flit_type == FlitPayload) tx_payload_start[p].push_back(tx_start[p]);
              tx_beat[p] = -1;
            end
          end
        end

        // Receive: last beat of each payload flit
        if (rx.data_valid === 1'b1) begin
          if (rx.start_flit === 1'b1) rx_beat[p] = 0;
          if (rx_beat[p] >= 0) begin
            ikr_flit_codec::unstripe(rx_flit[p], rx_beat[p], rx.data);
            rx_beat[p]++;
            if (rx_beat[p] == FlitBeats) begin
              control = ikr_flit_codec::get_control(rx_flit[p]);
              if (control.flit_type == FlitPayload) rx_payload_last[p].push_back(stamp);
              rx_beat[p] = -1;
            end
          end
        end

        // Master write issue: the cycle AW valid rises
        if (env.memory[p].vif.req.aw_valid && !aw_seen[p]) dma_aw_valid[p].push_back(stamp);
        aw_seen[p] = env.memory[p].vif.req.aw_valid;
      end
    end
  endtask

  function longint unsigned first_after(ref longint unsigned stamps[$],
                                        input longint unsigned from);
    foreach (stamps[i]) if (stamps[i] >= from) return stamps[i];
    return 0;
  endfunction

  // Idle-link latency of a posted write in each direction
  task perf_latency();
    bit ok;
    longint unsigned worst_tx;
    longint unsigned worst_rx;
    bring_up(ok);
    if (!ok) return;
    backpressure(1000, 1000, 2);
    fork
      latency_monitor();
    join_none
    env.wait_cycles(1000);
    for (int unsigned sample = 0; sample < LatencySamples; sample ++)
      for (int p = 0; p < PortCount; p++) begin
        longint unsigned accept;
        longint unsigned first_beat;
        longint unsigned last_beat;
        longint unsigned issue;
        longint unsigned mark = stamp;

        // Host write, accept to the first beat of the flit that carries it
        void'(sb.host_write(
            p,
            ikr_env::MmioBase[p] + WriteRegion + AddrWidth'(64 * sample),
            random_bytes(
                64
            ),
            port_id(
                p)
        ));
        env.wait_cycles(600);
        accept = first_after(host_aw_accept, mark);
        first_beat = first_after(tx_payload_start[p], accept);
        if (accept == 0 || first_beat == 0)
          error($sformatf("port %0d host write sent no payload flit", p));
        else begin
          $display("port %0d TX latency %0d cycles", p, first_beat - accept);
          if (first_beat - accept > worst_tx) worst_tx = first_beat - accept;
        end

        // Partner write, last received beat to AW valid
        mark = stamp;
        void'(sb.dma_write(p, ikr_env::DmaBase + WriteRegion + AddrWidth'(64 * sample), 4, 0));
        env.wait_cycles(600);
        last_beat = first_after(rx_payload_last[p], mark);
        issue = first_after(dma_aw_valid[p], last_beat);
        if (last_beat == 0 || issue == 0)
          error($sformatf("port %0d partner write reached no AW", p));
        else begin
          $display("port %0d RX latency %0d cycles", p, issue - last_beat);
          if (issue - last_beat > worst_rx) worst_rx = issue - last_beat;
        end
      end
    $display("MEASURE tx_write_latency %0d cycles %0d", worst_tx, TxLatencyTarget);
    $display("MEASURE rx_write_latency %0d cycles %0d", worst_rx, RxLatencyTarget);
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

  // A posted write's B can come before its MWr reaches the partner. After a lost last flit the
  // MWr waits for a replay, which at the long round trip can outlast stop_traffic's own wait,
  // so wait longer for every MWr at the partner before the scoreboard looks.
  task wait_posted_delivered(int unsigned max_cycles = 20000);
    for (int unsigned i = 0; i < max_cycles; i++) begin
      bit delivered = 1;
      for (int p = 0; p < PortCount; p++) delivered &= sb.posted_owed(p) == 0;
      if (delivered) return;
      @(posedge env.pipe_vif[0].clk);
    end
  endtask

  // Host W channel use over a window: beats taken, and cycles with a beat offered but not taken
  task count_w_beats(int unsigned cycles, output int unsigned taken, output int unsigned refused);
    taken   = 0;
    refused = 0;
    repeat (cycles) begin
      @(posedge env.pipe_vif[0].clk);
      if (env.host.vif.req.w_valid && env.host.vif.resp.w_ready) taken++;
      if (env.host.vif.req.w_valid && !env.host.vif.resp.w_ready) refused++;
    end
  endtask

  // Payload share of one measurement window; a share under the target fails the test
  function void check_share(string figure, longint unsigned bytes, int unsigned target,
                            int unsigned cycles = MeasureCycles);
    real share = 100.0 * real'(bytes) / real'(RawBytesPerCycle * cycles);
    $display("MEASURE %s %.1f percent %0d", figure, share, target);
    if (share < real'(target))
      error($sformatf("%s is %.1f%% of the raw link rate, target %0d%%", figure, share, target));
  endfunction

  // Use case 1 error rate on every channel. Without FEC the noisy channel's correctable errors
  // are lost too, about 6 flits in 100, so the lite build gets losses alone at 1 in 100.
  function void set_use_case_1_errors();
    for (int p = 0; p < PortCount; p++) begin
      if (env.cfg.fec_enable) begin
        env.downstream[p].set_noisy();
        env.upstream[p].set_noisy();
      end else begin
        env.downstream[p].set_lossy();
        env.upstream[p].set_lossy();
      end
    end
  endfunction

  function void mark_losses(int p);
    window_flits[p][0]  = env.downstream[p].flits;
    window_flits[p][1]  = env.upstream[p].flits;
    window_losses[p][0] = env.downstream[p].uncorrectable_flits;
    window_losses[p][1] = env.upstream[p].uncorrectable_flits;
  endfunction

  // Uncorrectable share of each direction's flits since mark_losses, with no target
  function void report_losses(string figure, int p);
    ikr_channel channels[2];
    string direction[2] = '{"to_partner", "to_port"};
    channels[0] = env.downstream[p];
    channels[1] = env.upstream[p];
    foreach (channels[d]) begin
      int unsigned flits = channels[d].flits - window_flits[p][d];
      int unsigned lost = channels[d].uncorrectable_flits - window_losses[p][d];
      $display("port %0d %s: %0d of %0d flits uncorrectable", p, direction[d], lost, flits);
      $display("MEASURE uncorrectable_%s_%s_port%0d %.2f percent", direction[d], figure, p,
               flits != 0 ? 100.0 * real'(lost) / real'(flits) : 0.0);
    end
  endfunction

  // Round trip in flits, split over the two directions of the channel
  function void set_round_trip(int unsigned round_trip);
    for (int p = 0; p < PortCount; p++) begin
      env.downstream[p].latency_flits = round_trip / 2;
      env.upstream[p].latency_flits   = round_trip - round_trip / 2;
    end
  endfunction

  // Closed-loop 512-byte posted writes only, no sparse strobes, no requests of other kinds
  function void posted_writes_only();
    fixed_write_bytes = 512;
    sparse_rate = 0;
    config_rate = 0;
    msi_rate = 0;
    for (int p = 0; p < PortCount; p++) begin
      host_write_window[p] = 0;
      host_read_window[p]  = 0;
      dma_write_window[p]  = 0;
      dma_read_window[p]   = 0;
    end
  endfunction

  // Ack and NAK timers of each partner at the automatic values of a port at reset
  function void partner_timers_as_port();
    for (int p = 0; p < PortCount; p++) begin
      env.knobs[p].ack_timeout = 0;
      env.knobs[p].nak_timeout = 0;
      env.knobs[p].timer_hold_flits = env.cfg.hold_depth;
    end
  endfunction

  // 512-byte posted writes both ways on both ports at once. One run checks the link-to-host
  // share and another the host-to-link share, so that the host-to-link miss of the shared W
  // channel does not hide a regression of the other direction.
  task perf_writes(
      int unsigned round_trip, bit noisy, bit transmit, int unsigned warmup_cycles = WarmupCycles,
      int unsigned measure_cycles = MeasureCycles, string variant = "", bit host_writes = 1);
    bit ok;
    longint unsigned start[PortCount];
    string name = $sformatf("rt%0d%s%s", round_trip, noisy ? "_noisy" : "", variant);
    int unsigned target = noisy ? 84 : 85;
    start_slot_monitor();
    set_round_trip(round_trip);
    bring_up(ok);
    if (!ok) return;
    backpressure(1000, 1000, 8);
    if (noisy) set_use_case_1_errors();
    posted_writes_only();
    for (int p = 0; p < PortCount; p++) begin
      host_write_window[p] = host_writes ? 48 : 0;
      dma_write_window[p]  = 96;
    end
    start_traffic();
    env.wait_cycles(warmup_cycles);
    for (int p = 0; p < PortCount; p++) begin
      start[p] = transmit ? sb.tx_payload_bytes[p] : sb.rx_payload_bytes[p];
      mark_losses(p);
      slot_monitor.open_window(p, measure_cycles, $sformatf(
                               "%s_payload_share_%s_port%0d", transmit ? "tx" : "rx", name, p));
    end
    env.wait_cycles(measure_cycles);
    for (int p = 0; p < PortCount; p++) begin
      if (transmit)
        check_share($sformatf("tx_payload_share_%s_port%0d", name, p),
                    sb.tx_payload_bytes[p] - start[p], target, measure_cycles);
      else
        check_share($sformatf("rx_payload_share_%s_port%0d", name, p),
                    sb.rx_payload_bytes[p] - start[p], target, measure_cycles);
      if (noisy) report_losses($sformatf("%s%s", name, transmit ? "_tx" : ""), p);
    end
    stop_traffic(ok, 400000);
    wait_posted_delivered();
    slot_monitor.wait_reports();
    check_all();
  endtask

  // 512-byte host posted writes on one port at a time, the other port idle
  task perf_host_writes(int unsigned round_trip, bit noisy,
                        int unsigned warmup_cycles = WarmupCycles,
                        int unsigned measure_cycles = MeasureCycles, string variant = "");
    bit ok;
    longint unsigned start;
    int unsigned flits;
    int unsigned payload_flits;
    int unsigned lost_flits;
    int unsigned w_taken;
    int unsigned w_refused;
    string name = $sformatf("rt%0d%s%s", round_trip, noisy ? "_noisy" : "", variant);
    int unsigned target = noisy ? 84 : 85;
    start_slot_monitor();
    set_round_trip(round_trip);
    bring_up(ok);
    if (!ok) return;
    backpressure(1000, 1000, 8);
    if (noisy) set_use_case_1_errors();
    posted_writes_only();
    start_traffic();
    for (int p = 0; p < PortCount; p++) begin
      for (int other = 0; other < PortCount; other++) port_traffic[other] = other == p;
      host_write_window[p] = 48;
      env.wait_cycles(warmup_cycles);
      start = sb.tx_payload_bytes[p];
      flits = env.downstream[p].flits;
      lost_flits = env.downstream[p].uncorrectable_flits;
      payload_flits = env.partner[p].payload_flits_received;
      mark_losses(p);
      slot_monitor.open_window(p, measure_cycles, $sformatf(
                               "tx_payload_share_one_port_%s_port%0d", name, p));
      count_w_beats(measure_cycles, w_taken, w_refused);
      check_share($sformatf("tx_payload_share_one_port_%s_port%0d", name, p),
                  sb.tx_payload_bytes[p] - start, target, measure_cycles);
      if (noisy) report_losses($sformatf("one_port_%s", name), p);

      // Where the shortfall goes: flits without new payload, or room left in payload flits
      flits = env.downstream[p].flits - flits;
      lost_flits = env.downstream[p].uncorrectable_flits - lost_flits;
      payload_flits = env.partner[p].payload_flits_received - payload_flits;
      $display(
          "port %0d: %0d flits sent, %0d uncorrectable, %0d new payload flits, %.1f payload bytes each",
          p, flits, lost_flits, payload_flits,
          payload_flits != 0 ? real'(sb.tx_payload_bytes[p] - start) / real'(payload_flits) : 0.0);
      $display("port %0d: host W beats taken in %0d of %0d cycles, offered and refused in %0d", p,
               w_taken, measure_cycles, w_refused);
      host_write_window[p] = 0;
    end
    stop_traffic(ok, 400000);
    wait_posted_delivered();
    slot_monitor.wait_reports();
    check_all();
  endtask

  virtual task dispatch(string name, output bit found);
    found = 1;
    case (name)
      "perf_latency": perf_latency();
      "perf_writes_rt8": perf_writes(8, 0, 0);
      "perf_writes_rt100": perf_writes(100, 0, 0);
      "perf_writes_rt8_noisy": perf_writes(8, 1, 0);
      "perf_writes_rt100_noisy": perf_writes(100, 1, 0);
      "perf_writes_rt8_tx": perf_writes(8, 0, 1);
      "perf_writes_rt100_tx": perf_writes(100, 0, 1);
      "perf_writes_rt8_noisy_tx": perf_writes(8, 1, 1);
      "perf_writes_rt100_noisy_tx": perf_writes(100, 1, 1);
      "perf_host_writes_rt8": perf_host_writes(8, 0);
      "perf_host_writes_rt100": perf_host_writes(100, 0);
      "perf_host_writes_rt8_noisy": perf_host_writes(8, 1);
      "perf_host_writes_rt100_noisy": perf_host_writes(100, 1);

      // Shorter windows, partner timers as a port at reset
      "perf_writes_rt8_noisy_short": begin
        partner_timers_as_port();
        perf_writes(8, 1, 0, ShortWarmupCycles, ShortReceiveCycles, "_short", 0);
      end
      "perf_host_writes_rt8_noisy_short": begin
        partner_timers_as_port();
        perf_host_writes(8, 1, ShortWarmupCycles, ShortTransmitCycles, "_short");
      end
      default: begin
        super.dispatch(name, found);
        if (!found && name.substr(0, 9) == "nak_timer_") run_nak_timer(name, found);
      end
    endcase
  endtask

  // The NAK timer tests are a class of their own, which takes over the test's thread. Its new
  // object would draw from the test's random stream, so the stream is put back.
  task run_nak_timer(string name, output bit found);
    ikr_tests_nak_timer tests;
    string random_state = process::self().get_randstate();
    tests = new(env);
    process::self().set_randstate(random_state);
    tests.run_test(name, found);
  endtask
endclass
// verilator lint_on UNUSEDSIGNAL
