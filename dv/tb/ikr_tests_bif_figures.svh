// Throughput and idle-link latency of each link of a bifurcated port

// Link targets are ints used as indices, so their upper bits go unread.
// verilator lint_off UNUSEDSIGNAL
class ikr_tests_bif_figures extends ikr_tests_bif;
  localparam int unsigned LinkLanes = 4;
  localparam int unsigned LinkWriteBytes = 512;
  localparam int unsigned LinkHostWrites = 32;
  localparam int unsigned LinkDmaWrites = 96;
  localparam int unsigned LatencyWaitCycles = 600;

  // Closed-loop writes of each link
  bit writes_on;
  int unsigned write_slot[LinkTargetCount];
  int unsigned write_open[LinkTargetCount];
  ikr_host_request write_mark[LinkTargetCount];

  // Cycle stamps of each link's pins, host AW accepts and DMA AW offers
  bit [BeatWidth-1:0] link_beats[LinkTargetCount][2][$];
  longint unsigned link_first[LinkTargetCount][2];
  bit link_open[LinkTargetCount][2];
  longint unsigned link_accepts[LinkTargetCount][$];
  longint unsigned link_tx_starts[LinkTargetCount][$];
  longint unsigned link_rx_lasts[LinkTargetCount][$];
  longint unsigned link_dma_issues[LinkTargetCount][$];

  function new(ikr_env environment);
    super.new(environment);
  endfunction

  static function string link_name(int t);
    return $sformatf("link_%s_port%0d", ikr_env::target_link(t) == LinkA ? "a" : "b",
                     ikr_env::target_port(t));
  endfunction

  function bit [LinkTargetCount-1:0] links_of(bit [PortCount-1:0] ports);
    bit [LinkTargetCount-1:0] targets = '0;
    for (int p = 0; p < PortCount; p++)
    if (ports[p]) begin
      targets[2*p+LinkA] = 1'b1;
      targets[2*p+LinkB] = 1'b1;
    end
    return targets;
  endfunction

  // Round trip in x8 flit times on every channel, link B's included
  function void set_link_round_trip(int unsigned round_trip);
    for (int t = 0; t < LinkTargetCount; t++) begin
      ikr_channel down = env.link_downstream(t);
      ikr_channel up = env.link_upstream(t);
      down.latency_flits = round_trip / 2;
      up.latency_flits   = round_trip - round_trip / 2;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Posted writes per link
  // ---------------------------------------------------------------------------
  function int unsigned link_writes_pending(int t);
    ikr_scoreboard link_board = board[ikr_env::target_link(t)];
    return count_open(
        link_board.host_writes[ikr_env::target_port(t)], write_open[t], write_mark[t]
    );
  endfunction

  function int unsigned link_dma_writes_pending(int t);
    ikr_scoreboard link_board = board[ikr_env::target_link(t)];
    int p = ikr_env::target_port(t);
    return env.link_requester(t).writes.size() - link_board.write_base[p] - link_board.b_count[p];
  endfunction

  // Aligned 512-byte host and partner writes, closed loop at the windows
  task write_loop(int t);
    int p = ikr_env::target_port(t);
    ikr_scoreboard link_board = board[ikr_env::target_link(t)];
    bit [AddrWidth-1:0] mmio = ikr_env::link_mmio_base(t) + WriteRegion;
    bit [AddrWidth-1:0] dma = link_dma_base(t, WriteRegion);
    while (writes_on) begin
      bit [AddrWidth-1:0] offset = AddrWidth'(LinkWriteBytes * (write_slot[t] % (8 * RegionPages)));
      if (link_writes_pending(t) < LinkHostWrites)
        void'(link_board.host_write(p, mmio + offset, random_bytes(LinkWriteBytes), link_id(t)));
      if (link_dma_writes_pending(t) < LinkDmaWrites)
        void'(link_board.dma_write(p, dma + offset, LinkWriteBytes, 0));
      write_slot[t]++;
      @(posedge env.pipe_vif[0].clk);
    end
  endtask

  // A new thread draws from the test's random stream, so the stream is put back
  task start_writes(bit [LinkTargetCount-1:0] targets);
    string random_state = process::self().get_randstate();
    writes_on = 1;
    for (int t = 0; t < LinkTargetCount; t++)
      if (targets[t]) begin
        automatic int target = t;
        fork
          write_loop(target);
        join_none
      end
    process::self().set_randstate(random_state);
  endtask

  function window_tally_t link_tally(int t);
    window_tally_t counts;
    ikr_link_partner partner = env.link_partner(t);
    ikr_channel down = env.link_downstream(t);
    ikr_channel up = env.link_upstream(t);
    counts.tx_flits = down.flits;
    counts.tx_uncorrectable = down.uncorrectable_flits;
    counts.tx_new = partner.payload_flits_received;
    counts.selective_naks = partner.replay_rx.selective_naks;
    counts.go_back_naks = partner.replay_rx.go_back_naks;
    counts.nak_timer = partner.replay_rx.timer_expiries;
    counts.rx_flits = up.flits;
    counts.rx_uncorrectable = up.uncorrectable_flits;
    counts.rx_resent = partner.replay_tx.resent_flits;
    counts.rx_go_backs = partner.replay_tx.go_backs;
    return counts;
  endfunction

  function void print_link_tally(int t, window_tally_t opened, window_tally_t closed);
    $display(
        "%s tx: %0d flits, %0d uncorrectable, %0d new payload flits, partner NAKs %0d selective %0d go-back, %0d NAK timer expiries",
        link_name(t), closed.tx_flits - opened.tx_flits,
        closed.tx_uncorrectable - opened.tx_uncorrectable, closed.tx_new - opened.tx_new,
        closed.selective_naks - opened.selective_naks, closed.go_back_naks - opened.go_back_naks,
        closed.nak_timer - opened.nak_timer);
    $display(
        "%s rx: %0d flits, %0d uncorrectable, partner resent %0d flits and went back %0d times",
        link_name(t), closed.rx_flits - opened.rx_flits,
        closed.rx_uncorrectable - opened.rx_uncorrectable, closed.rx_resent - opened.rx_resent,
        closed.rx_go_backs - opened.rx_go_backs);
  endfunction

  // 512-byte posted writes both ways on every link of the bifurcated ports. A link in the noisy
  // mask gets the use case 1 channel both ways and the 84% target. Only the directions asked for
  // are measured, so that a run of the four-link host-to-link limit stands apart.
  task bif_perf_writes(string name, bit [PortCount-1:0] ports, int unsigned round_trip,
                       bit [LinkTargetCount-1:0] noisy, bit to_link, bit to_host);
    bit ok;
    bit [LinkTargetCount-1:0] targets = links_of(ports);
    longint unsigned tx_start[LinkTargetCount];
    longint unsigned rx_start[LinkTargetCount];
    window_tally_t opened[LinkTargetCount];
    int unsigned w_taken;
    int unsigned w_refused;

    set_link_round_trip(round_trip);
    bring_up_links(ports, ok);
    if (!ok) return;
    backpressure(1000, 1000, 8);
    for (int t = 0; t < LinkTargetCount; t++)
      if (noisy[t]) begin
        ikr_channel down = env.link_downstream(t);
        ikr_channel up = env.link_upstream(t);
        down.set_noisy();
        up.set_noisy();
      end
    start_writes(targets);
    env.wait_cycles(WarmupCycles);

    // Window
    for (int t = 0; t < LinkTargetCount; t++) begin
      int p = ikr_env::target_port(t);
      ikr_scoreboard link_board = board[ikr_env::target_link(t)];
      tx_start[t] = link_board.tx_payload_bytes[p];
      rx_start[t] = link_board.rx_payload_bytes[p];
      opened[t]   = link_tally(t);
    end
    count_w_beats(MeasureCycles, w_taken, w_refused);
    for (int t = 0; t < LinkTargetCount; t++) begin
      int p = ikr_env::target_port(t);
      ikr_scoreboard link_board = board[ikr_env::target_link(t)];
      int unsigned target = noisy[t] ? 84 : 85;
      if (!targets[t]) continue;
      if (to_link)
        check_narrowed_share($sformatf("bif_tx_payload_share_%s_%s", name, link_name(t)),
                             link_board.tx_payload_bytes[p] - tx_start[t], LinkLanes, target);
      if (to_host)
        check_narrowed_share($sformatf("bif_rx_payload_share_%s_%s", name, link_name(t)),
                             link_board.rx_payload_bytes[p] - rx_start[t], LinkLanes, target);
      print_link_tally(t, opened[t], link_tally(t));
    end
    $display("host W beats taken in %0d of %0d cycles, offered and refused in %0d", w_taken,
             MeasureCycles, w_refused);

    // Width and state through the window
    for (int t = 0; t < LinkTargetCount; t++) begin
      ikr_link_partner partner = env.link_partner(t);
      if (!targets[t]) continue;
      if (partner.width() != LinkLanes)
        error($sformatf("%s at x%0d after the window", link_name(t), partner.width()));
      $display("%s entered L0 %0d times", link_name(t), partner.l0_entries);
    end

    writes_on = 0;
    drain_links(targets, ok);
    check_links(targets);
    for (int t = 0; t < LinkTargetCount; t++)
      if (targets[t] && env.link_partner(t).link_downs != 0)
        error(
            $sformatf(
            "%s partner took the link down %0d times", link_name(t), env.link_partner(t).link_downs
            ));
  endtask

  // ---------------------------------------------------------------------------
  // Idle-link latency per link
  // ---------------------------------------------------------------------------
  function int host_target(bit [AddrWidth-1:0] address);
    for (int t = 0; t < LinkTargetCount; t++) begin
      bit [AddrWidth-1:0] base = ikr_env::link_mmio_base(t);
      if (address >= base && address < base + ikr_env::MmioSize) return t;
    end
    return -1;
  endfunction

  // Payload flits of an x4 link on its own lanes 0 to 3, first beat sent and last beat received
  function void link_pins_cycle(int t, bit direction, bit valid, bit start,
                                bit [BeatWidth-1:0] data);
    ikr_flit_t flit;
    ikr_link_control_t control;
    if (!valid) return;
    if (start) begin
      link_open[t][direction]  = 1;
      link_first[t][direction] = stamp;
      link_beats[t][direction].delete();
    end
    if (!link_open[t][direction]) return;
    link_beats[t][direction].push_back(data);
    if (link_beats[t][direction].size() < FlitBeats * LaneCount / LinkLanes) return;
    link_open[t][direction] = 0;
    foreach (link_beats[t][direction][c])
    for (int k = 0; k < LinkLanes; k++)
    for (int j = 0; j < LaneBytes; j++)
    flit[8*LinkLanes*c+j*LinkLanes+k] = link_beats[t][direction][c][LaneWidth*k+8*j+:8];
    control = ikr_flit_codec::get_control(flit);
    if (control.flit_type != FlitPayload) return;
    if (direction == ToPartner) link_tx_starts[t].push_back(link_first[t][direction]);
    else link_rx_lasts[t].push_back(stamp);
  endfunction

  task link_pins_monitor();
    bit aw_offered[PortCount];
    forever begin
      @(posedge env.pipe_vif[0].clk);
      stamp++;
      if (env.host.vif.req.aw_valid && env.host.vif.resp.aw_ready) begin
        int t = host_target(env.host.vif.req.aw.addr);
        if (t >= 0) link_accepts[t].push_back(stamp);
      end
      for (int p = 0; p < PortCount; p++) begin
        for (int link = 0; link < LinkCount; link++) begin
          ikr_link_pipe_tx_t tx = env.pipe_vif[p].link_tx[link];
          ikr_link_pipe_rx_t rx = env.pipe_vif[p].link_rx[link];
          link_pins_cycle(2 * p + link, ToPartner, tx.data_valid === 1'b1 && tx.elec_idle !== 1'b1,
                          tx.start_flit === 1'b1, tx.data);
          link_pins_cycle(2 * p + link, ToPort, rx.data_valid === 1'b1, rx.start_flit === 1'b1,
                          rx.data);
        end

        // The cycle a DMA AW is first offered, by the core its ID names
        if (env.memory[p].vif.req.aw_valid && !aw_offered[p])
          link_dma_issues[2*p+int'(env.memory[p].vif.req.aw.id[DmaIdWidth-1])].push_back(stamp);
        aw_offered[p] = env.memory[p].vif.req.aw_valid && !env.memory[p].vif.resp.aw_ready;
      end
    end
  endtask

  // One posted write each way on each link of both bifurcated ports in turn, the other links idle
  task bif_perf_latency();
    bit ok;
    string random_state;
    longint unsigned worst_tx[LinkTargetCount];
    longint unsigned worst_rx[LinkTargetCount];
    bring_up_links('1, ok);
    if (!ok) return;
    backpressure(1000, 1000, 2);
    random_state = process::self().get_randstate();
    fork
      link_pins_monitor();
    join_none
    process::self().set_randstate(random_state);
    env.wait_cycles(1000);

    // One more cycle before each sample moves the writes through every phase of the slot
    for (int unsigned sample = 0; sample < flit_time(LinkLanes); sample ++) begin
      env.wait_cycles(1);
      for (int t = 0; t < LinkTargetCount; t++) begin
        int p = ikr_env::target_port(t);
        ikr_scoreboard link_board = board[ikr_env::target_link(t)];
        longint unsigned accept;
        longint unsigned first_beat;
        longint unsigned last_beat;
        longint unsigned issue;
        longint unsigned mark = stamp;

        // Host write, accept to the first beat of its flit
        void'(link_board.host_write(
            p,
            ikr_env::link_mmio_base(
                t
            ) + WriteRegion + AddrWidth'(64 * sample),
            random_bytes(
                64
            ),
            link_id(
                t)
        ));
        env.wait_cycles(LatencyWaitCycles);
        accept = first_after(link_accepts[t], mark);
        first_beat = first_after(link_tx_starts[t], accept);
        if (accept == 0 || first_beat == 0)
          error($sformatf("%s host write sent no payload flit", link_name(t)));
        else begin
          $display("%s TX latency %0d cycles", link_name(t), first_beat - accept);
          if (first_beat - accept > worst_tx[t]) worst_tx[t] = first_beat - accept;
        end

        // Partner write, last received beat to AW valid
        mark = stamp;
        void'(link_board.dma_write(
            p, link_dma_base(t, WriteRegion) + AddrWidth'(64 * sample), 4, 0
        ));
        env.wait_cycles(LatencyWaitCycles);
        last_beat = first_after(link_rx_lasts[t], mark);
        issue = first_after(link_dma_issues[t], last_beat);
        if (last_beat == 0 || issue == 0)
          error($sformatf("%s partner write reached no AW", link_name(t)));
        else begin
          $display("%s RX latency %0d cycles", link_name(t), issue - last_beat);
          if (issue - last_beat > worst_rx[t]) worst_rx[t] = issue - last_beat;
        end
      end
    end
    for (int t = 0; t < LinkTargetCount; t++) begin
      check_bound($sformatf("bif_tx_write_latency_%s", link_name(t)), worst_tx[t], transmit_bound(
                  LinkLanes));
      check_bound($sformatf("bif_rx_write_latency_%s", link_name(t)), worst_rx[t], RxLatencyTarget);
    end
    drain_links('1, ok);
    check_links('1);
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  virtual task dispatch(string name, output bit found);
    found = 1;
    case (name)
      "bif_perf_writes_rt8": bif_perf_writes("rt8", 2'b01, 8, '0, 1, 1);
      "bif_perf_writes_rt100": bif_perf_writes("rt100", 2'b01, 100, '0, 1, 1);
      "bif_perf_writes_rt8_noisy_a": bif_perf_writes("rt8_noisy_a", 2'b01, 8, 4'b0001, 1, 1);
      "bif_perf_writes_rt8_noisy_b": bif_perf_writes("rt8_noisy_b", 2'b01, 8, 4'b0010, 1, 1);
      "bif_perf_writes_four_rt8": bif_perf_writes("four_rt8", 2'b11, 8, '0, 0, 1);
      "bif_perf_writes_four_rt100": bif_perf_writes("four_rt100", 2'b11, 100, '0, 0, 1);
      "bif_perf_writes_four_rt8_tx": bif_perf_writes("four_rt8", 2'b11, 8, '0, 1, 0);
      "bif_perf_writes_four_rt100_tx": bif_perf_writes("four_rt100", 2'b11, 100, '0, 1, 0);
      "bif_perf_latency": bif_perf_latency();
      default: found = 0;
    endcase
  endtask
endclass
// verilator lint_on UNUSEDSIGNAL
