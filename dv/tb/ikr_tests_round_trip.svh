// ROUND_TRIP and the automatic NAK timeout

// Port numbers are ints used as indices, so their upper bits go unread.
// verilator lint_off UNUSEDSIGNAL
class ikr_tests_round_trip extends ikr_tests_uc3;
  localparam bit [15:0] PortRoundTrip = 16'h06C;
  localparam int unsigned NakRepeatReset = 32;
  localparam int unsigned FixedNakTimeout = 1200;
  localparam int unsigned RoundTripTrafficCycles = 8000;
  localparam int unsigned RetrainPolls = 200;
  localparam int unsigned RetrainDownstreamFlits = 4;

  // A sample runs from the slot start of a new flit to the ack check of the partner flit that
  // acks it. Beyond the channel's two latencies it holds, in cycles:
  //   slot start to the first PIPE beat, under the Flit chapter's 6 from a header-only TLP's
  //   acceptance, which comes before the slot start                                      6
  //   first beat to the channel taking the flit with its last beat                        4
  //   the partner's wait for its next flit, built every four cycles with the current ack 3
  //   first to last beat of the acking flit, which carries the ack in its last beat       3
  //   last PIPE beat to the first cycle of its burst (Flit chapter, Latency)              4
  //   capture to ack check (Replay chapter, Transmit pipeline, C0 to C1)                  1
  //   lane steering register, once each way (Bifurcation chapter, Lane steering)          2
  //   a count that includes both ends                                                     1
  // Clean channels only: a lost acking flit would add a flit time without abandoning the sample.
  localparam int unsigned SlotToFirstBeat = 6;
  localparam int unsigned LastBeatToBurst = 4;
  localparam int unsigned CaptureToAckCheck = 1;
  localparam int unsigned SteeringCycles = 2;
  localparam int unsigned RoundTripSlack =
      SlotToFirstBeat + FlitBeats + (FlitBeats - 1) + (FlitBeats - 1) + LastBeatToBurst +
      CaptureToAckCheck + SteeringCycles + 1;

  localparam int unsigned WireSlackLow = FlitBeats + FlitBeats - 1;
  localparam int unsigned WireSlackHigh = FlitBeats + 2 * (FlitBeats - 1);

  // Wire round trips seen on PIPE, from a payload flit's first beat to the last beat of the
  // first partner flit whose ack covers it
  bit wire_watch;
  int unsigned wire_samples[PortCount];
  int unsigned wire_low[PortCount];
  int unsigned wire_high[PortCount];

  function new(ikr_env environment);
    super.new(environment);
  endfunction

  // The testbench's share of the bound, checked on the wire: channel plus 7 to 10 cycles
  task wire_monitor(int port);
    ikr_flit_t tx_flit;
    ikr_flit_t rx_flit;
    int tx_beat = -1;
    int rx_beat = -1;
    longint unsigned stamp;
    longint unsigned tx_start;
    longint unsigned sent_stamp[$];
    bit [SeqWidth-1:0] sent_sequence[$];
    ikr_link_control_t control;
    wire_samples[port] = 0;
    wire_low[port] = '1;
    wire_high[port] = 0;
    while (wire_watch) begin
      ikr_link_pipe_tx_t tx;
      ikr_link_pipe_rx_t rx;
      @(posedge env.pipe_vif[port].clk);
      stamp++;
      tx = env.pipe_vif[port].tx;
      rx = env.pipe_vif[port].rx;
      if (tx.data_valid === 1'b1 && tx.elec_idle !== 1'b1) begin
        if (tx.start_flit === 1'b1) begin
          tx_beat  = 0;
          tx_start = stamp;
        end
        if (tx_beat >= 0) begin
          ikr_flit_codec::unstripe(tx_flit, tx_beat, tx.data);
          tx_beat++;
          if (tx_beat == FlitBeats) begin
            control = ikr_flit_codec::get_control(tx_flit);
            if (control.flit_type == FlitPayload) begin
              sent_stamp.push_back(tx_start);
              sent_sequence.push_back(control.sequence_number);
            end
            tx_beat = -1;
          end
        end
      end
      if (rx.data_valid === 1'b1) begin
        if (rx.start_flit === 1'b1) rx_beat = 0;
        if (rx_beat >= 0) begin
          ikr_flit_codec::unstripe(rx_flit, rx_beat, rx.data);
          rx_beat++;
          if (rx_beat == FlitBeats) begin
            control = ikr_flit_codec::get_control(rx_flit);
            if (control.flit_type inside {FlitPayload, FlitNop})
              while (sent_sequence.size() != 0 &&
                     SeqWidth'(control.ack - sent_sequence[0]) < SeqWidth'(128)) begin
                int unsigned span = int'(stamp - sent_stamp[0]);
                wire_samples[port]++;
                if (span < wire_low[port]) wire_low[port] = span;
                if (span > wire_high[port]) wire_high[port] = span;
                void'(sent_stamp.pop_front());
                void'(sent_sequence.pop_front());
              end
            rx_beat = -1;
          end
        end
      end
    end
  endtask

  function void check_wire(int port, string when);
    int unsigned channel = channel_round_trip(port);
    $display("port %0d wire round trip %0d to %0d cycles over %0d flits %s, channel %0d cycles",
             port, wire_low[port], wire_high[port], wire_samples[port], when, channel);
    if (wire_samples[port] == 0) error($sformatf("port %0d: no payload flit acked %s", port, when));
    else if (wire_low[port] < channel + WireSlackLow || wire_high[port] > channel + WireSlackHigh)
      error($sformatf(
            "port %0d wire round trip %0d to %0d cycles %s, the derivation takes %0d to %0d",
            port,
            wire_low[port],
            wire_high[port],
            when,
            channel + WireSlackLow,
            channel + WireSlackHigh
            ));
  endfunction

  task read_round_trip(int port, output bit [15:0] round_trip);
    bit [31:0] value;
    bit slverr;
    env.apb.read(port_reg(port, PortRoundTrip), value, slverr);
    if (slverr) error($sformatf("port %0d ROUND_TRIP read answered with PSLVERR", port));
    if (value[31:16] != 0)
      error($sformatf("port %0d ROUND_TRIP reads %08h, reserved bits set", port, value));
    round_trip = value[15:0];
  endtask

  task check_round_trip_zero(string when);
    bit [15:0] round_trip;
    for (int p = 0; p < PortCount; p++) begin
      read_round_trip(p, round_trip);
      if (round_trip != 0)
        error($sformatf("port %0d ROUND_TRIP reads %0d %s, expected 0", p, round_trip, when));
    end
  endtask

  task check_nak_timeout(int port, bit [15:0] timeout, string when);
    bit [31:0] value;
    read_port(port, PortNakTimeout, value);
    if (value != {8'd0, 8'(NakRepeatReset), timeout})
      error($sformatf(
            "port %0d NAK_TIMEOUT reads %08h %s, expected TIMEOUT %0d and NAK_REPEAT %0d",
            port,
            value,
            when,
            timeout,
            NakRepeatReset
            ));
  endtask

  // Reset values, with the ports not yet enabled
  task check_reset_values();
    for (int p = 0; p < PortCount; p++) check_nak_timeout(p, 16'd0, "at reset");
    check_round_trip_zero("at reset");
  endtask

  // ROUND_TRIP read while the links train, and once more in L0 before any payload flit
  task bring_up_watching(output bit ok);
    bit training;
    int unsigned reads;
    training = 1;
    fork
      begin
        bit [15:0] round_trip;
        while (training) begin
          for (int p = 0; p < PortCount; p++) begin
            read_round_trip(p, round_trip);
            reads++;
            if (round_trip != 0)
              error($sformatf("port %0d ROUND_TRIP reads %0d in training", p, round_trip));
          end
          env.wait_cycles(32);
        end
      end
      begin
        bring_up(ok);
        training = 0;
      end
    join
    $display("ROUND_TRIP read %0d times during bring-up", reads);
    if (ok) check_round_trip_zero("in L0 before the first payload flit");
  endtask

  function int unsigned channel_round_trip(int port);
    return FlitBeats * (env.downstream[port].latency_flits + env.upstream[port].latency_flits);
  endfunction

  function void check_round_trip_bounds(int port, bit [15:0] round_trip, string when);
    int unsigned channel = channel_round_trip(port);
    int unsigned low = channel + FlitBeats;
    int unsigned high = channel + RoundTripSlack;
    $display("port %0d ROUND_TRIP %0d cycles %s, channel %0d cycles, bounds %0d to %0d", port,
             round_trip, when, channel, low, high);
    if (32'(round_trip) < low || 32'(round_trip) > high)
      error($sformatf(
            "port %0d ROUND_TRIP %0d cycles %s, outside %0d to %0d for a channel of %0d cycles",
            port,
            round_trip,
            when,
            low,
            high,
            channel
            ));
  endfunction

  // Steady 512-byte posted writes both ways on both ports, ROUND_TRIP read under traffic and
  // after the drain. The largest sample since L0 never falls.
  task round_trip_traffic(string phase, output bit [15:0] final_round_trip[PortCount]);
    bit ok;
    bit [15:0] running[PortCount];
    posted_writes_only();
    for (int p = 0; p < PortCount; p++) begin
      host_write_window[p] = 48;
      dma_write_window[p]  = 96;
    end
    wire_watch = 1;
    for (int p = 0; p < PortCount; p++) begin
      automatic int port = p;
      fork
        wire_monitor(port);
      join_none
    end
    start_traffic();
    env.wait_cycles(RoundTripTrafficCycles);
    for (int p = 0; p < PortCount; p++) read_round_trip(p, running[p]);
    stop_traffic(ok, 400000);
    wait_posted_delivered();
    wire_watch = 0;
    env.wait_cycles(2);
    for (int p = 0; p < PortCount; p++) begin
      check_wire(p, phase);
      read_round_trip(p, final_round_trip[p]);
      check_round_trip_bounds(p, running[p], $sformatf("under traffic, %s", phase));
      check_round_trip_bounds(p, final_round_trip[p], $sformatf("after the drain, %s", phase));
      if (final_round_trip[p] < running[p])
        error($sformatf(
              "port %0d ROUND_TRIP fell from %0d to %0d within one L0 stay",
              p,
              running[p],
              final_round_trip[p]
              ));
    end
  endtask

  // The partner starts recovery on both links at once; both ports must come back to L0
  task retrain(output bit ok);
    int unsigned l0_before[PortCount];
    int unsigned recoveries_before[PortCount];
    int unsigned recoveries;
    int unsigned state;
    for (int p = 0; p < PortCount; p++) begin
      l0_before[p] = env.partner[p].l0_entries;
      error_count(p, ErrRecovery, recoveries_before[p]);
      env.knobs[p].send_training_in_l0 = 1;
    end
    ok = 0;
    for (int unsigned poll = 0; poll < RetrainPolls && !ok; poll++) begin
      env.wait_cycles(64);
      ok = 1;
      for (int p = 0; p < PortCount; p++) begin
        link_code(p, state);
        ok &= env.partner[p].l0_entries > l0_before[p] && state == LinkStateL0;
      end
    end
    if (!ok) begin
      error("links did not come back to L0 after the forced recovery");
      return;
    end
    for (int p = 0; p < PortCount; p++) begin
      error_count(p, ErrRecovery, recoveries);
      if (recoveries == recoveries_before[p]) begin
        error($sformatf("port %0d counted no recovery", p));
        ok = 0;
      end
    end
  endtask

  // Round trip at the given channel latency, then a retrain with a shorter design-to-partner
  // latency: the value must start again from 0 and follow the new channel.
  task round_trip_test(int unsigned round_trip_flits);
    bit ok;
    bit [15:0] first_round_trip[PortCount];
    bit [15:0] second_round_trip[PortCount];
    check_reset_values();
    set_round_trip(round_trip_flits);
    bring_up_watching(ok);
    if (!ok) return;
    backpressure(1000, 1000, 8);
    round_trip_traffic($sformatf("%0d-flit round trip", round_trip_flits), first_round_trip);
    for (int p = 0; p < PortCount; p++) check_nak_timeout(p, 16'd0, "after traffic");

    // Flits in flight keep their due time. The partner-to-design direction keeps its latency,
    // because the PHY model drives one queued flit per slot and would never drain a backlog.
    for (int p = 0; p < PortCount; p++) env.downstream[p].latency_flits = RetrainDownstreamFlits;
    retrain(ok);
    if (!ok) return;
    check_round_trip_zero("after the retrain, before the first payload flit");
    round_trip_traffic($sformatf(
                       "%0d-flit round trip after the retrain",
                       RetrainDownstreamFlits + env.upstream[0].latency_flits
                       ), second_round_trip);
    check_all();
  endtask

  // A fixed NAK_TIMEOUT reads back, ROUND_TRIP still measures and ignores writes
  task round_trip_fixed_nak();
    bit ok;
    bit [15:0] measured[PortCount];
    bit [15:0] after_write;
    bit slverr;
    check_reset_values();
    for (int p = 0; p < PortCount; p++) begin
      set_port(p, PortNakTimeout, {8'd0, 8'(NakRepeatReset), 16'(FixedNakTimeout)});
      check_nak_timeout(p, 16'(FixedNakTimeout), "after the write");
    end
    check_round_trip_zero("after the NAK_TIMEOUT write");
    set_round_trip(100);
    bring_up_watching(ok);
    if (!ok) return;
    backpressure(1000, 1000, 8);
    round_trip_traffic("100-flit round trip, fixed NAK timeout", measured);
    for (int p = 0; p < PortCount; p++) begin
      check_nak_timeout(p, 16'(FixedNakTimeout), "after traffic");

      // Read-only: the write is ignored without PSLVERR, and the idle link takes no sample
      env.apb.write(port_reg(p, PortRoundTrip), 32'h0000_FFFF, slverr);
      if (slverr) error($sformatf("port %0d ROUND_TRIP write answered with PSLVERR", p));
      read_round_trip(p, after_write);
      if (after_write != measured[p])
        error($sformatf(
              "port %0d ROUND_TRIP reads %0d after a write, %0d before", p, after_write, measured[p]
              ));

      // Back to automatic
      set_port(p, PortNakTimeout, NakTimeoutReset);
      check_nak_timeout(p, 16'd0, "after writing 0");
    end
    check_all();
  endtask

  virtual task dispatch(string name, output bit found);
    found = 1;
    case (name)
      "round_trip_rt8": round_trip_test(8);
      "round_trip_rt100": round_trip_test(100);
      "round_trip_fixed_nak": round_trip_fixed_nak();
      default: super.dispatch(name, found);
    endcase
  endtask
endclass
// verilator lint_on UNUSEDSIGNAL
