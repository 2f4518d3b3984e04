// Round-trip measurement and the automatic NAK timeout, included in the replay unit testbench

  // ---------------------------------------------------------------------------
  // Round-trip rule of the Replay chapter, kept apart from the RTL
  // ---------------------------------------------------------------------------
  typedef struct {
    bit                valid;
    ikr_link_control_t control;
  } round_trip_stage_t;

  localparam int unsigned FirstNakTimeout = 800;
  localparam int unsigned CyclesPerFlit = 4;

  round_trip_stage_t                round_trip_ack_stage [Sides];
  round_trip_stage_t                round_trip_nak_stage [Sides];
  logic              [SeqWidth-1:0] round_trip_oldest    [Sides];
  logic              [SeqWidth-1:0] round_trip_next      [Sides];
  bit                               round_trip_link_up   [Sides];
  bit                               sample_running       [Sides];
  logic              [SeqWidth-1:0] sample_sequence      [Sides];
  int                               sample_cycles        [Sides];
  int                               round_trip_expected  [Sides];
  int                               round_trip_samples   [Sides];
  int                               round_trip_dropped   [Sides];
  int                               round_trip_mismatches[Sides];
  longint                           nak_sample_log       [Sides] [$];
  ikr_nak_kind_e                    nak_kind_log         [Sides] [$];

  function automatic int round_trip_dut(int side);
    return (side == 0) ? int'(g_side[0].u_dut.round_trip) : int'(g_side[1].u_dut.round_trip);
  endfunction

  function automatic int automatic_timeout_dut(int side);
    return (side == 0) ? int'(g_side[0].u_dut.u_receive.automatic_timeout) :
        int'(g_side[1].u_dut.u_receive.automatic_timeout);
  endfunction

  // The automatic timeout as the Replay chapter gives it
  // Cycles of a flit at a width, from the table of Link training and recovery
  function automatic int width_flit_cycles(ikr_width_e lanes);
    return (lanes == WidthX2) ? 16 : (lanes == WidthX4) ? 8 : 4;
  endfunction

  function automatic int automatic_timeout_rule(int round_trip, int flit_cycles = CyclesPerFlit);
    int sum;
    if (round_trip == 0) begin
      return FirstNakTimeout + int'(Cfg.hold_depth) * (flit_cycles - CyclesPerFlit);
    end
    sum = round_trip + int'(Cfg.hold_depth) * flit_cycles + 64;
    return (sum > 'hFFFF) ? 'hFFFF : sum;
  endfunction

  task automatic round_trip_reset();
    for (int side = 0; side < Sides; side++) begin
      round_trip_ack_stage[side].valid = 1'b0;
      round_trip_nak_stage[side].valid = 1'b0;
      round_trip_oldest[side] = '0;
      round_trip_next[side] = '0;
      round_trip_link_up[side] = 1'b0;
      sample_running[side] = 1'b0;
      sample_sequence[side] = '0;
      sample_cycles[side] = 0;
      round_trip_expected[side] = 0;
      round_trip_samples[side] = 0;
      round_trip_dropped[side] = 0;
      round_trip_mismatches[side] = 0;
      nak_sample_log[side].delete();
      nak_kind_log[side].delete();
    end
  endtask

  // One cycle of the rule, sampled at the rising edge. The NAK is checked against the A that
  // its own ack left, the ack one cycle after capture and the NAK two cycles after. Ack timer
  // expiries are taken from the error report, as in the transmit rule check.
  task automatic round_trip_step(int side);
    logic [SeqWidth-1:0] unacked;
    logic [SeqWidth-1:0] step;
    logic [SeqWidth-1:0] naked_sequence;
    bit nak_taken;
    bit ack_take;
    bit abandon;
    bit done;
    bit entry;

    unacked = round_trip_next[side] - round_trip_oldest[side];
    nak_taken = 1'b0;
    if (round_trip_nak_stage[side].valid &&
        round_trip_nak_stage[side].control.nak_kind inside {NakSelective, NakGoBackN}) begin
      naked_sequence = round_trip_nak_stage[side].control.ack + 1'b1 +
          8'(round_trip_nak_stage[side].control.nak_offset);
      nak_taken = 8'(naked_sequence - round_trip_oldest[side]) < unacked;
    end

    ack_take = 1'b0;
    step = '0;
    if (round_trip_ack_stage[side].valid) begin
      step = round_trip_ack_stage[side].control.ack + 1'b1 - round_trip_oldest[side];
      ack_take = (step != 0) && (step <= unacked);
    end

    entry = link_up[side] && !round_trip_link_up[side];
    abandon = !link_up[side] || nak_taken || report[side].events[ErrReplayStall];
    done = sample_running[side] && !abandon && ack_take &&
        (8'(sample_sequence[side] - round_trip_oldest[side]) < step);

    if (entry) begin
      round_trip_expected[side] = 0;
    end else if (done) begin
      round_trip_samples[side]++;
      if (sample_cycles[side] > round_trip_expected[side]) begin
        round_trip_expected[side] = sample_cycles[side];
      end
    end
    if (sample_running[side] && abandon) begin
      round_trip_dropped[side]++;
    end

    if (!sample_running[side] && new_flit_sent[side] && !abandon) begin
      sample_running[side] = 1'b1;
      sample_sequence[side] = round_trip_next[side];
      sample_cycles[side] = 1;
    end else if (abandon || done) begin
      sample_running[side] = 1'b0;
    end else if (sample_running[side] && sample_cycles[side] < 16'hFFFF) begin
      sample_cycles[side]++;
    end

    if (ack_take) begin
      round_trip_oldest[side] = round_trip_ack_stage[side].control.ack + 1'b1;
    end
    if (new_flit_sent[side]) begin
      round_trip_next[side]++;
    end
    round_trip_link_up[side] = link_up[side];
    round_trip_nak_stage[side] = round_trip_ack_stage[side];
    round_trip_ack_stage[side].valid = flit_valid[side] && !flit_half[side] && flit_good[side] &&
        (flit_control[side].flit_type inside {FlitNop, FlitPayload});
    round_trip_ack_stage[side].control = flit_control[side];
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      for (int side = 0; side < Sides; side++) begin
        round_trip_step(side);
      end
    end
  end

  // The DUT's value must follow the rule in every cycle
  always @(negedge clk) begin
    if (rst_n) begin
      for (int side = 0; side < Sides; side++) begin
        if (round_trip_dut(side) != round_trip_expected[side]) begin
          round_trip_mismatches[side]++;
        end
      end
    end
  end

  // NAKs as the packer reports them sent
  always @(posedge clk) begin
    if (rst_n) begin
      for (int side = 0; side < Sides; side++) begin
        if (nak_sent[side]) begin
          nak_sample_log[side].push_back(cycle);
          nak_kind_log[side].push_back(packer_control[side].nak_kind);
        end
      end
    end
  end

  // With expected_cycles zero only the rule and the lower bound of a clean channel are checked
  task automatic round_trip_check(int side, int expected_cycles, int least_cycles = 0);
    int automatic_expected;
    if (round_trip_mismatches[side] != 0) begin
      fail($sformatf(
           "side %0d round trip differs from the rule in %0d cycles", side,
           round_trip_mismatches[side]));
    end
    if (round_trip_samples[side] == 0) begin
      fail($sformatf("side %0d took no round-trip sample", side));
    end
    if (expected_cycles > 0 && round_trip_expected[side] != expected_cycles) begin
      fail($sformatf(
           "side %0d round trip %0d, the channel gives %0d", side, round_trip_expected[side],
           expected_cycles));
    end
    if (round_trip_expected[side] < least_cycles) begin
      fail($sformatf(
           "side %0d round trip %0d below the channel's %0d", side, round_trip_expected[side],
           least_cycles));
    end
    automatic_expected = automatic_timeout_rule(round_trip_expected[side],
                                                width_flit_cycles(width[side]));
    if (automatic_timeout_dut(side) != automatic_expected) begin
      fail($sformatf(
           "side %0d automatic NAK timeout %0d, expected %0d", side, automatic_timeout_dut(side),
           automatic_expected));
    end
    $display("%s: side %0d round trip %0d cycles (%0d samples, %0d dropped), automatic NAK timeout %0d",
             test_name, side, round_trip_expected[side], round_trip_samples[side],
             round_trip_dropped[side], automatic_expected);
  endtask

  // Flit k leaves in cycle 4k, reaches the partner delay slots later, its ack leaves in the
  // partner's next slot and is taken a cycle after it arrives.
  function automatic int channel_round_trip(int delay);
    return CyclesPerFlit * (2 * delay + 1) + 1;
  endfunction

  // Clean traffic both ways. Every sample equals the channel's round trip.
  task automatic test_round_trip_clean(int delay);
    test_name = $sformatf("round_trip_clean_delay_%0d", delay);
    reset_all();
    round_trip_reset();
    for (int side = 0; side < Sides; side++) begin
      control[side].nak_timeout = '0;
      channel_delay[side] = delay;
      tx_budget[side] = 200;
      tx_load_permille[side] = 700;
    end
    drain(40000);
    for (int side = 0; side < Sides; side++) begin
      round_trip_check(side, channel_round_trip(delay));
    end
    finish_test();
  endtask

  // Random loss both ways. A sample across a NAK or a go-back is dropped, and a lost ack only
  // delays the sample to the next flit, so the largest sample is never below the clean round trip.
  task automatic test_round_trip_noisy(int delay);
    test_name = $sformatf("round_trip_noisy_delay_%0d", delay);
    reset_all();
    round_trip_reset();
    for (int side = 0; side < Sides; side++) begin
      control[side].nak_timeout = '0;
      channel_delay[side] = delay;
      tx_budget[side] = 1500;
      tx_load_permille[side] = 950;
      corrupt_permille[side] = 20;
      burst_permille[side] = 5;
    end
    drain(200000);
    for (int side = 0; side < Sides; side++) begin
      round_trip_check(side, 0, channel_round_trip(delay));
      if (round_trip_dropped[side] == 0) begin
        fail($sformatf("side %0d dropped no sample on a noisy link", side));
      end
    end
    finish_test();
  endtask

  // Flit 50 and its first resend are lost. Side 1 then waits the automatic timeout after its
  // first NAK of 50 and goes back.
  task automatic test_round_trip_nak_timer(int delay);
    longint first_nak;
    longint go_back;
    longint limit;
    test_name = $sformatf("round_trip_nak_timer_delay_%0d", delay);
    reset_all();
    round_trip_reset();
    for (int side = 0; side < Sides; side++) begin
      control[side].nak_timeout = '0;
      channel_delay[side] = delay;
      tx_budget[side] = 60;
    end
    target_valid[0] = 1'b1;
    target_sequence[0] = 8'd50;
    target_times[0] = 2;
    drain(40000);
    round_trip_check(1, 0, channel_round_trip(delay));
    limit = automatic_timeout_rule(round_trip_expected[1]);
    first_nak = -1;
    go_back = -1;
    for (int i = 0; i < nak_sample_log[1].size(); i++) begin
      if (first_nak < 0) begin
        first_nak = nak_sample_log[1][i];
      end else if (nak_kind_log[1][i] == NakGoBackN) begin
        go_back = nak_sample_log[1][i];
        break;
      end
    end
    // The timer starts when the packer reports the NAK and the go-back NAK waits for a boundary
    if (first_nak < 0 || go_back < 0) begin
      fail("no NAK followed by a go-back-N NAK");
    end else if (go_back - first_nak < limit || go_back - first_nak > limit + 2 * CyclesPerFlit)
        begin
      fail($sformatf(
           "go-back-N NAK %0d cycles after the first NAK, automatic timeout %0d",
           go_back - first_nak, limit));
    end else begin
      $display("%s: go-back-N NAK %0d cycles after the first NAK", test_name, go_back - first_nak);
    end
    finish_test();
  endtask

  // A link that leaves L0 clears the round trip, and the timeout is 800 until a new sample
  task automatic test_round_trip_entry();
    test_name = "round_trip_entry";
    reset_all();
    round_trip_reset();
    for (int side = 0; side < Sides; side++) begin
      control[side].nak_timeout = '0;
      tx_budget[side] = 40;
    end
    drain(20000);
    for (int side = 0; side < Sides; side++) begin
      link_up[side] = 1'b0;
    end
    wait_cycles(20);
    for (int side = 0; side < Sides; side++) begin
      if (round_trip_dut(side) == 0) begin
        fail($sformatf("side %0d round trip cleared before the link returned to L0", side));
      end
      link_up[side] = 1'b1;
      recovery_exit[side] = 1'b1;
    end
    @(negedge clk);
    for (int side = 0; side < Sides; side++) begin
      recovery_exit[side] = 1'b0;
    end
    wait_cycles(2);
    for (int side = 0; side < Sides; side++) begin
      if (round_trip_dut(side) != 0 || automatic_timeout_dut(side) != int'(FirstNakTimeout)) begin
        fail($sformatf(
             "side %0d after entry to L0: round trip %0d, automatic NAK timeout %0d", side,
             round_trip_dut(side), automatic_timeout_dut(side)));
      end
      tx_budget[side] = 40;
    end
    drain(20000);
    for (int side = 0; side < Sides; side++) begin
      round_trip_check(side, channel_round_trip(8));
    end
    finish_test();
  endtask

  // The resend wait of the automatic NAK timeout grows with the cycles of a flit at x4 and x2.
  // The channel still moves a flit every four cycles, so only the timeout sees the width.
  task automatic test_round_trip_width(ikr_width_e lanes);
    test_name = $sformatf("round_trip_width_x%0d", ikr_width_lanes(lanes));
    reset_all();
    round_trip_reset();
    for (int side = 0; side < Sides; side++) begin
      control[side].nak_timeout = '0;
      width[side] = lanes;
      channel_delay[side] = 4;
      tx_budget[side] = 0;
    end
    wait_cycles(2);
    for (int side = 0; side < Sides; side++) begin
      if (automatic_timeout_dut(side) != automatic_timeout_rule(0, width_flit_cycles(lanes))) begin
        fail($sformatf("side %0d automatic NAK timeout %0d before the first sample", side,
                       automatic_timeout_dut(side)));
      end
      tx_budget[side] = 100;
    end
    drain(40000);
    for (int side = 0; side < Sides; side++) begin
      round_trip_check(side, channel_round_trip(4));
    end
    finish_test();
  endtask

  task automatic test_round_trip();
    test_round_trip_clean(4);
    test_round_trip_clean(8);
    test_round_trip_noisy(4);
    test_round_trip_noisy(8);
    test_round_trip_nak_timer(4);
    test_round_trip_nak_timer(8);
    test_round_trip_entry();
    test_round_trip_width(WidthX4);
    test_round_trip_width(WidthX2);
  endtask
