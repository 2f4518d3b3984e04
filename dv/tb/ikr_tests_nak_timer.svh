// Lost resends answered by the NAK timer

class ikr_tests_nak_timer extends ikr_tests_perf;
  localparam int Port = 0;
  localparam int unsigned LossWindowCycles = 6000;
  localparam int unsigned NakTimeoutMargin = 64;
  // The first copy of the flit, its selective resend and its go-back resend
  localparam int unsigned LostCopies = 3;
  // The port samples its round trip on its own transmit side, so its NAK timeout may exceed the
  // one the partner's sample gives by some pipeline cycles and a flit boundary
  localparam int unsigned TimeoutSlackCycles = 32;
  localparam int unsigned CostSlackSlots = 16;
  localparam int unsigned AckTimeoutCycles = 1000;  // ACK_TIMEOUT reset value

  function new(ikr_env environment);
    super.new(environment);
  endfunction

  // Slots of the window that carried no new payload flit
  function int unsigned spent_slots(int direction);
    longint unsigned new_cycles = slot_monitor.cause_cycles[Port][direction][CauseNew];
    return int'((slot_monitor.window_cycles[Port] - new_cycles) / FlitBeats);
  endfunction

  function int unsigned go_back_naks(int direction);
    return slot_monitor.go_back_naks[Port][direction];
  endfunction

  function void print_slots(int direction);
    $display(
        "port %0d %s: %0d slots, %0d new, %0d selective, %0d go-back, %0d window full, %0d blocked",
        Port, slot_monitor.direction_name(direction), slot_monitor.window_cycles[Port] / FlitBeats,
        slot_monitor.cause_cycles[Port][direction][CauseNew] / FlitBeats,
        slot_monitor.cause_cycles[Port][direction][CauseSelective] / FlitBeats,
        slot_monitor.cause_cycles[Port][direction][CauseGoBack] / FlitBeats,
        slot_monitor.cause_cycles[Port][direction][CauseNopWindowFull] / FlitBeats,
        slot_monitor.cause_cycles[Port][direction][CauseNopBlocked] / FlitBeats);
  endfunction

  // One flit of steady 512-byte posted writes is lost, then its selective resend, then its
  // go-back resend. The lost selective resend is found when the hold buffer fills, well before any
  // NAK timer at these round trips, so the receiver goes back. The lost go-back resend leaves the
  // receiver in go-back-N, which only its NAK timer ends. To the port means the partner's writes
  // and the port's NAK timer, to the partner the host's writes and the partner's NAK timer.
  //
  // Cost, with R the round trip and T the NAK timeout in flit slots. Flit x leaves at 0 and its
  // NAK leaves the receiver about R / 2 later, which starts the timer. E stays at x, so the timer
  // runs on through the go-back of the full hold buffer and repeats the go-back-N NAK at R / 2 + T.
  // That NAK reaches the sender R / 2 later, and from there every slot goes to a flit the
  // receiver takes. Every slot between 0 and R + T was spent on a flit that is dropped, on a NOP
  // or on a resend, and the flits among them are sent again, so the loss costs R + T slots, with
  // T = (R + resend wait + 64 cycles) / 4 by the Replay chapter's automatic timeout. The go-back
  // window, the flits resent since x, lies inside that span. When R + T passes the sender's ack
  // timeout, as at the 100-flit round trip, the ack timer goes back from x once more before the
  // ack of x returns, which adds up to one more round trip.
  task lost_resend(int unsigned round_trip, bit to_port);
    bit ok;
    int direction = to_port ? ikr_slot_monitor::Rx : ikr_slot_monitor::Tx;
    ikr_channel channel = to_port ? env.upstream[Port] : env.downstream[Port];
    ikr_link_partner partner = env.partner[Port];
    string name = $sformatf("rt%0d_%s", round_trip, to_port ? "to_port" : "to_partner");
    int unsigned port_timeout;
    int unsigned baseline_spent;
    int unsigned baseline_go_back_naks;
    int unsigned lost_spent;
    int unsigned cost;
    int unsigned bound;
    int unsigned wire_round_trip = round_trip * FlitBeats;
    int unsigned measured_round_trip;
    int unsigned resend_wait = env.cfg.hold_depth * FlitBeats;
    int unsigned timeout;
    int unsigned round_trip_slots;
    int unsigned timeout_slots;
    ikr_link_partner::nak_record_t naks[$];
    longint unsigned first_nak;
    longint unsigned go_back_naks_seen[$];

    start_slot_monitor();
    set_round_trip(round_trip);
    bring_up(ok);
    if (!ok) return;

    // A fixed NAK_TIMEOUT for the port, to compare with the automatic one
    if ($value$plusargs("port_nak_timeout=%d", port_timeout))
      env.write_register(port_reg(Port, PortNakTimeout), {8'd0, 8'd32, 16'(port_timeout)});

    backpressure(1000, 1000, 8);
    posted_writes_only();
    for (int p = 0; p < PortCount; p++) port_traffic[p] = p == Port;
    if (to_port) dma_write_window[Port] = 96;
    else host_write_window[Port] = 48;
    start_traffic();
    env.wait_cycles(WarmupCycles);

    // The same window without and with the loss
    slot_monitor.open_window(Port, LossWindowCycles, {"nak_timer_baseline_", name});
    env.wait_cycles(LossWindowCycles);
    slot_monitor.wait_reports();
    print_slots(direction);
    baseline_spent = spent_slots(direction);
    baseline_go_back_naks = go_back_naks(direction);

    partner.keep_naks = 1;
    partner.naks_sent_log.delete();
    partner.naks_taken_log.delete();
    slot_monitor.open_window(Port, LossWindowCycles, {"nak_timer_lost_resend_", name});
    channel.lose_flit(LostCopies);
    env.wait_cycles(LossWindowCycles);
    slot_monitor.wait_reports();
    print_slots(direction);
    lost_spent = spent_slots(direction);
    partner.keep_naks = 0;

    // The partner's round trip stands for the link's; it cannot be below the wire's
    measured_round_trip = partner.replay_tx.round_trip;
    $display("port %0d: partner round trip %0d cycles, %0d on the wire", Port, measured_round_trip,
             wire_round_trip);
    if (measured_round_trip < wire_round_trip)
      error($sformatf(
            "partner round trip %0d cycles, below the %0d cycles of the wire",
            measured_round_trip,
            wire_round_trip
            ));
    timeout = measured_round_trip + resend_wait + NakTimeoutMargin;

    if (channel.lose_copies != 0) begin
      error($sformatf(
            "%0d of %0d copies of the flit were lost", LostCopies - channel.lose_copies, LostCopies
            ));
      channel.lose_copies = 0;
    end

    // The first NAK of x starts the timer, which repeats the go-back-N NAK of the full hold buffer
    if (to_port) naks = partner.naks_taken_log;
    else naks = partner.naks_sent_log;
    foreach (naks[i]) begin
      if (naks[i].kind == NakSelective && go_back_naks_seen.size() == 0 && first_nak == 0)
        first_nak = naks[i].cycle;
      if (naks[i].kind == NakGoBackN) go_back_naks_seen.push_back(naks[i].cycle);
    end
    if (baseline_go_back_naks != 0 || first_nak == 0 || go_back_naks_seen.size() != 2)
      error($sformatf(
            "%0d go-back-N NAKs without the loss, and with it %0d selective NAK and %0d go-back-N NAKs, expected none, one and two",
            baseline_go_back_naks,
            first_nak != 0,
            go_back_naks_seen.size()
            ));
    if (first_nak != 0 && go_back_naks_seen.size() >= 2) begin
      longint unsigned timer_wait = go_back_naks_seen[1] - first_nak;
      $display("MEASURE nak_timer_wait_%s %0d cycles %0d", name, timer_wait, timeout);
      if (timer_wait < wire_round_trip + resend_wait + NakTimeoutMargin ||
          timer_wait > timeout + TimeoutSlackCycles)
        error($sformatf(
              "%s NAK timer repeated the go-back-N NAK %0d cycles after the first NAK, the automatic NAK timeout is %0d (round trip %0d, resend wait %0d, 64)",
              to_port ? "port's" : "partner's",
              timer_wait,
              timeout,
              measured_round_trip,
              resend_wait
              ));
    end

    // Cost against the derivation above
    cost = lost_spent > baseline_spent ? lost_spent - baseline_spent : 0;
    round_trip_slots = (measured_round_trip + FlitBeats - 1) / FlitBeats;
    timeout_slots = (timeout + FlitBeats - 1) / FlitBeats;
    bound = round_trip_slots + timeout_slots + CostSlackSlots;
    if (bound > (to_port ? partner.knobs.ack_timeout : AckTimeoutCycles) / FlitBeats)
      bound += round_trip_slots;
    $display("MEASURE lost_resend_cost_%s %0d slots %0d", name, cost, bound);
    if (cost > bound)
      error($sformatf(
            "a lost go-back resend cost %0d flit slots, bound %0d (NAK timeout %0d cycles, round trip %0d cycles)",
            cost,
            bound,
            timeout,
            measured_round_trip
            ));

    stop_traffic(ok, 400000);
    wait_posted_delivered();
    check_all();
  endtask

  task run_test(string name, output bit found);
    found = 1;
    case (name)
      "nak_timer_lost_resend_rt8_to_partner": lost_resend(8, 0);
      "nak_timer_lost_resend_rt8_to_port": lost_resend(8, 1);
      "nak_timer_lost_resend_rt100_to_partner": lost_resend(100, 0);
      "nak_timer_lost_resend_rt100_to_port": lost_resend(100, 1);
      default: found = 0;
    endcase
  endtask
endclass
