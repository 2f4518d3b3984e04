  // ---------------------------------------------------------------------------
  // Repeat NAK cases of the Replay chapter and design review rows N1, N2 and N4
  // ---------------------------------------------------------------------------
  localparam int RepeatTime = 32;
  localparam int RepeatNakTimeout = 800;
  localparam int RepeatAckTimeout = 1000;
  localparam int RepeatLost = 40;

  typedef struct {
    longint              cycle;
    ikr_nak_kind_e       kind;
    logic [SeqWidth-1:0] sequence_number;
  } sampled_nak_t;

  // channel knobs
  int                          lose_repeats          [Sides];
  bit                          delay_resend_valid;
  logic         [SeqWidth-1:0] delay_resend_sequence;
  int                          delay_resend_slots;

  // observations
  sampled_nak_t                sampled_naks          [Sides] [$];
  longint                      repeat_capture_log    [Sides] [$];
  longint                      ack_move_cycle        [Sides];
  logic         [SeqWidth-1:0] ack_last_seen         [Sides];
  int                          repeats_met_arrival   [Sides];
  int                          repeat_offers_down    [Sides];
  bit                          repeat_offered        [Sides];
  logic         [SeqWidth-1:0] repeat_offered_named  [Sides];
  longint                      last_repeat_offer     [Sides];
  logic         [SeqWidth-1:0] last_repeat_named     [Sides];
  logic         [SeqWidth-1:0] expected_last         [Sides];

  // Recovery loses every flit in flight, so the queued entries are marked lost at link down.
  // The packer model knows no link state, so its new flits stop until the go-back from A has
  // started, as a port in training sends none.
  int                          recovery_budget       [Sides];

  task automatic repeat_link_down();
    for (int side = 0; side < Sides; side++) begin
      recovery_budget[side] = tx_budget[side];
      tx_budget[side] = 0;
      blackout[side] = 1'b1;
      link_up[side] = 1'b0;
      for (int i = 0; i < channel[side].size(); i++) begin
        channel[side][i].corrupt = 1'b1;
      end
    end
  endtask

  // The link returns at a slot boundary, so that a flit begun while it was down is lost too
  task automatic repeat_link_return();
    while (phase != 0) begin
      @(negedge clk);
    end
    for (int side = 0; side < Sides; side++) begin
      link_up[side] = 1'b1;
      blackout[side] = 1'b0;
      recovery_exit[side] = 1'b1;
    end
    @(negedge clk);
    for (int side = 0; side < Sides; side++) begin
      recovery_exit[side] = 1'b0;
    end
    wait_cycles(8);
    for (int side = 0; side < Sides; side++) begin
      tx_budget[side] = recovery_budget[side];
    end
  endtask

  function automatic bit repeat_sampled_before(int side, logic [SeqWidth-1:0] named,
                                               longint until_cycle);
    for (int i = 0; i < sampled_naks[side].size(); i++) begin
      if (sampled_naks[side][i].cycle < until_cycle && sampled_naks[side][i].kind == NakRepeat &&
          sampled_naks[side][i].sequence_number == named) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // NAKs of one kind naming one sequence that the packer of a side took from a cycle on
  function automatic int sampled_count(int side, ikr_nak_kind_e kind, logic [SeqWidth-1:0] named,
                                       longint from = 0);
    int count;
    count = 0;
    for (int i = 0; i < sampled_naks[side].size(); i++) begin
      if (sampled_naks[side][i].cycle >= from && sampled_naks[side][i].kind == kind &&
          (kind == NakGoBackN || sampled_naks[side][i].sequence_number == named)) begin
        count++;
      end
    end
    return count;
  endfunction

  // Repeats from a cycle on whose sequence had no selective NAK from that cycle on and at least
  // the repeat time before the repeat
  function automatic int repeats_without_nak(int side, longint from);
    int count;
    bit found;
    count = 0;
    for (int i = 0; i < sampled_naks[side].size(); i++) begin
      if (sampled_naks[side][i].cycle >= from && sampled_naks[side][i].kind == NakRepeat) begin
        found = 1'b0;
        for (int j = 0; j < i; j++) begin
          if (sampled_naks[side][j].cycle >= from && sampled_naks[side][j].kind == NakSelective &&
              sampled_naks[side][j].sequence_number == sampled_naks[side][i].sequence_number &&
              sampled_naks[side][j].cycle + longint'(RepeatTime) <= sampled_naks[side][i].cycle) begin
            found = 1'b1;
          end
        end
        if (!found) begin
          count++;
        end
      end
    end
    return count;
  endfunction

  // Resends of one sequence from a cycle on, from requests or from the resend pointer
  function automatic int resend_count(int side, logic [SeqWidth-1:0] sequence_number,
                                      bit from_request, longint from = 0);
    int count;
    count = 0;
    for (int i = 0; i < resend_log[side].size(); i++) begin
      if (resend_log[side][i].cycle >= from && resend_log[side][i].sequence_number == sequence_number
          && resend_log[side][i].from_request == from_request) begin
        count++;
      end
    end
    return count;
  endfunction

  // Every rising edge, after the packer model and the channel have stepped
  always @(posedge clk) begin
    sampled_nak_t sample;
    bit met;
    if (rst_n) begin
      for (int side = 0; side < Sides; side++) begin
        // Packer sample of this slot, taken at phase 0
        if (phase == 1 && packer_control[side].nak_kind != NakNone) begin
          sample.cycle = cycle;
          sample.kind = packer_control[side].nak_kind;
          sample.sequence_number = packer_control[side].ack + 1'b1 +
              8'(packer_control[side].nak_offset);
          sampled_naks[side].push_back(sample);
        end

        // Newest channel entry, pushed at phase 3 of the slot before
        if (phase == 0 && channel[side].size() > 0 &&
            channel[side][$].due_slot == slot - 1 + longint'(channel_delay[side])) begin
          if (lose_repeats[side] > 0 && channel[side][$].control.nak_kind == NakRepeat) begin
            channel[side][$].corrupt = 1'b1;
            lose_repeats[side]--;
          end
          if (delay_resend_valid && side == 0 && !channel[side][$].corrupt &&
              channel[side][$].control.flit_type == FlitPayload &&
              channel[side][$].control.sequence_number == delay_resend_sequence) begin
            channel[side][$].due_slot += longint'(delay_resend_slots);
            delay_resend_valid = 1'b0;
          end
        end

        // Arrivals and repeat captures
        if (flit_valid[side] && !flit_half[side] && flit_good[side]) begin
          if (flit_control[side].flit_type inside {FlitNop, FlitPayload} &&
              flit_control[side].nak_kind == NakRepeat) begin
            repeat_capture_log[side].push_back(cycle);
          end
        end
        if (acked_sequence[side] != ack_last_seen[side]) begin
          ack_move_cycle[side] = cycle;
        end
        ack_last_seen[side] = acked_sequence[side];

        // A repeat of E is offered only with offset zero and while E stays. The offer seen at one
        // edge is checked against E at the next, which shows whether E moved in that cycle.
        if (repeat_offered[side] && expected_sequence[side] != repeat_offered_named[side]) begin
          fail($sformatf(
               "side %0d offered a repeat of %0d in the cycle that E moved to %0d",
               side,
               repeat_offered_named[side],
               expected_sequence[side]
               ));
        end
        // E arrived with its repeat offered just before and not yet taken
        met = repeat_sampled_before(side, expected_last[side], cycle - 1);
        if (expected_sequence[side] != expected_last[side] && !met &&
            last_repeat_named[side] == expected_last[side] &&
            last_repeat_offer[side] >= cycle - 5) begin
          repeats_met_arrival[side]++;
        end
        expected_last[side] = expected_sequence[side];
        repeat_offered[side] = (control_nak_kind[side] == NakRepeat);
        repeat_offered_named[side] = 8'(control_ack[side] + 1'b1);
        if (repeat_offered[side]) begin
          last_repeat_offer[side] = cycle;
          if (!link_up[side]) begin
            repeat_offers_down[side]++;
          end
          last_repeat_named[side] = repeat_offered_named[side];
          if (control_nak_offset[side] != '0 ||
              repeat_offered_named[side] != expected_sequence[side]) begin
            fail($sformatf(
                 "side %0d offered a repeat with offset %0d, naming %0d, E %0d",
                 side,
                 control_nak_offset[side],
                 repeat_offered_named[side],
                 expected_sequence[side]
                 ));
          end
        end
      end
    end
  end

  // Reset with the repeat on, fixed NAK and ack timeouts, and side 0 sending
  task automatic repeat_reset(string name, int flits = 120);
    test_name = name;
    reset_all();
    for (int side = 0; side < Sides; side++) begin
      control[side].nak_repeat = 8'(RepeatTime);
      control[side].nak_timeout = 16'(RepeatNakTimeout);
      control[side].ack_timeout = 16'(RepeatAckTimeout);
      lose_repeats[side] = 0;
      sampled_naks[side].delete();
      repeat_capture_log[side].delete();
      ack_move_cycle[side] = 0;
      ack_last_seen[side] = '0;
      repeats_met_arrival[side] = 0;
      repeat_offers_down[side] = 0;
      repeat_offered[side] = 1'b0;
      repeat_offered_named[side] = '0;
      last_repeat_offer[side] = -100;
      last_repeat_named[side] = '0;
      expected_last[side] = '0;
    end
    delay_resend_valid = 1'b0;
    delay_resend_sequence = '0;
    delay_resend_slots = 0;
    tx_budget[0] = flits;
  endtask

  // The lite build sends no repeat, so its runs check delivery alone
  task automatic repeat_check_lite();
    if (!Cfg.selective_replay && repeat_naks[1] != 0) begin
      fail($sformatf("lite build sent %0d repeat NAKs", repeat_naks[1]));
    end
  endtask

  task automatic repeat_report(string label, logic [SeqWidth-1:0] lost, longint from = 0);
    $display(
        "%s [%s]: %0d selective NAKs and %0d repeats of %0d, %0d go-back NAKs, resends of %0d: %0d from requests, %0d from the pointer, %0d flits delivered in order",
        test_name, label, sampled_count(1, NakSelective, lost, from), sampled_count(
        1, NakRepeat, lost, from), lost, sampled_count(1, NakGoBackN, lost, from), lost,
        resend_count(0, lost, 1'b1, from), resend_count(0, lost, 1'b0, from), rx_count[1]);
  endtask

  // Replay chapter, section Receiver: 40 is NAKed, the NAK arrives and its resend is lost. The
  // NAKed flag of 40 is set, so the repeat is ignored and the full hold buffer goes back.
  task automatic test_repeat_lost_resend();
    logic [SeqWidth-1:0] lost;
    lost = 8'(RepeatLost);
    repeat_reset("repeat_lost_resend");
    loss_pattern[0][lost] = 32'b011;
    drain(40000);
    repeat_report("Replay chapter, Receiver, lost resend", lost);
    if (Cfg.selective_replay) begin
      if (sampled_count(1, NakSelective, lost) != 1 || sampled_count(1, NakRepeat, lost) != 1) begin
        fail($sformatf(
             "%0d selective NAKs and %0d repeats of %0d, expected one each",
             sampled_count(
                 1, NakSelective, lost
             ),
             sampled_count(
                 1, NakRepeat, lost
             ),
             lost
             ));
      end
      if (resend_count(0, lost, 1'b1) != 1 || resend_count(0, lost, 1'b0) != 1) begin
        fail($sformatf(
             "%0d resent %0d times from requests and %0d from the pointer, expected once each",
             lost,
             resend_count(
                 0, lost, 1'b1
             ),
             resend_count(
                 0, lost, 1'b0
             )
             ));
      end
      if (go_back_naks[1] == 0) begin
        fail("a lost resend did not end in go-back-N");
      end
    end
    repeat_check_lite();
    if (stall_events[0] != 0) begin
      fail("ack timer expired");
    end
    finish_test();
  endtask

  // Replay chapter, section Receiver: 40, its selective NAK and its repeat are all lost. The
  // repeat goes out once for the current E, so the full hold buffer goes back and 40 is resent
  // once, from the resend pointer.
  task automatic test_repeat_lost_repeat();
    logic [SeqWidth-1:0] lost;
    lost = 8'(RepeatLost);
    repeat_reset("repeat_lost_repeat");
    loss_pattern[0][lost] = 32'b001;
    lose_naks[1] = 1;
    lose_nak_named[1] = 1'b1;
    lose_nak_sequence[1] = lost;
    lose_repeats[1] = 1;
    drain(40000);
    repeat_report("Replay chapter, Receiver, lost repeat", lost);
    if (Cfg.selective_replay) begin
      if (sampled_count(1, NakSelective, lost) != 1 || sampled_count(1, NakRepeat, lost) != 1) begin
        fail($sformatf(
             "%0d selective NAKs and %0d repeats of %0d, expected one each",
             sampled_count(
                 1, NakSelective, lost
             ),
             sampled_count(
                 1, NakRepeat, lost
             ),
             lost
             ));
      end
      if (lose_naks[1] != 0 || lose_repeats[1] != 0) begin
        fail("the NAK or the repeat of 40 never went out to be lost");
      end
      if (resend_count(0, lost, 1'b1) != 0 || resend_count(0, lost, 1'b0) != 1) begin
        fail($sformatf(
             "%0d resent %0d times from requests and %0d from the pointer, expected 0 and 1",
             lost,
             resend_count(
                 0, lost, 1'b1
             ),
             resend_count(
                 0, lost, 1'b0
             )
             ));
      end
      if (go_back_naks[1] == 0) begin
        fail("a lost NAK and a lost repeat did not end in go-back-N");
      end
    end
    repeat_check_lite();
    if (stall_events[0] != 0) begin
      fail("ack timer expired");
    end
    finish_test();
  endtask

  // Case P3, design review N4. 40 is lost and NAKed, the NAK arrives, and its resend is delayed
  // by 0 to 7 slots so that in some run it reaches side 1 in the boundary cycle of a pending
  // repeat of E = 40. Side 1 must never offer a repeat of E in a cycle in which E moves. The
  // packer model takes the link control before it drives the flit of its boundary cycle, so the
  // wire itself may still carry that repeat; the NAKed flag of 40 is set and side 0 ignores it.
  task automatic test_repeat_p3();
    logic [SeqWidth-1:0] lost;
    int reached;
    lost = 8'(RepeatLost);
    reached = 0;
    for (int delay = 0; delay < 8; delay++) begin
      repeat_reset($sformatf("repeat_p3_delay_%0d", delay), 60);
      for (int side = 0; side < Sides; side++) begin
        channel_delay[side] = 2;
      end
      loss_pattern[0][lost] = 32'b001;
      delay_resend_valid = 1'b1;
      delay_resend_sequence = lost;
      delay_resend_slots = delay;
      drain(20000);
      reached += repeats_met_arrival[1];
      repeat_report(
          $sformatf(
          "case P3, design review N4, repeat pending at arrival %0d", repeats_met_arrival[1]),
          lost);
      if (Cfg.selective_replay) begin
        if (sampled_count(1, NakSelective, lost) != 1) begin
          fail($sformatf(
               "%0d NAKed %0d times, expected once", lost, sampled_count(1, NakSelective, lost)));
        end
        if (resend_count(0, lost, 1'b1) != 1 || resends[0][lost] != 1 || resend_total[0] != 1) begin
          fail($sformatf(
               "%0d resent %0d times, %0d from requests, %0d resends in all, expected one",
               lost,
               resends[0][lost],
               resend_count(
                   0, lost, 1'b1
               ),
               resend_total[0]
               ));
        end
        if (go_back_naks[1] != 0) begin
          fail("go-back-N NAK after one lost flit");
        end
      end
      repeat_check_lite();
      if (stall_events[0] != 0) begin
        fail("ack timer expired");
      end
      finish_test();
    end

    // The sweep must reach the case
    test_name = "repeat_p3_reached";
    $display("%s [case P3, design review N4]: %0d runs met a pending repeat with the arrival of E",
             test_name, reached);
    if (Cfg.selective_replay && reached == 0) begin
      fail("no run delivered E while its repeat was pending");
    end
    finish_test();
  endtask

  // Design review N1. The NAK of 40 arrives and its resend is lost. The ack timer expires
  // between the NAK check and the repeat check, goes back from 40 and clears its NAKed flag, so
  // the repeat is taken as a first NAK and 40 is sent once more beside the go-back copy.
  task automatic test_repeat_after_ack_go_back();
    logic [SeqWidth-1:0] lost;
    longint nak_check;
    longint repeat_check;
    int timeout;
    lost = 8'(RepeatLost);

    // Aim run with the default ack timeout: the NAK check, the repeat check and the last A move
    repeat_reset("repeat_after_ack_go_back_aim");
    for (int side = 0; side < Sides; side++) begin
      channel_delay[side] = 4;
    end
    loss_pattern[0][lost] = 32'b011;
    drain(40000);
    nak_check = -1;
    for (int i = 0; i < nak_log[0].size(); i++) begin
      if (nak_log[0][i].sequence_number == lost && nak_check < 0) begin
        nak_check = nak_log[0][i].cycle;
      end
    end
    repeat_check = (repeat_capture_log[0].size() > 0) ? repeat_capture_log[0][0] + 2 : -1;
    finish_test();

    test_name = "repeat_after_ack_go_back";
    if (Cfg.selective_replay && (nak_check < 0 || repeat_check <= nak_check + 4)) begin
      fail($sformatf("aim run: NAK check at %0d, repeat check at %0d", nak_check, repeat_check));
      finish_test();
      return;
    end

    // Expiry half way between the two checks, counted from the ack of 39
    repeat_reset("repeat_after_ack_go_back");
    for (int side = 0; side < Sides; side++) begin
      channel_delay[side] = 4;
    end
    loss_pattern[0][lost] = 32'b011;
    if (Cfg.selective_replay) begin
      while (!(acked_sequence[0] == lost && cycle > 8)) begin
        @(negedge clk);
      end
      timeout = int'((nak_check + repeat_check) / 2 - ack_move_cycle[0]);
      control[0].ack_timeout = 16'(timeout);
      timeout_plan[0].push_back(RepeatAckTimeout);
    end
    drain(40000);
    repeat_report("design review N1", lost);
    if (Cfg.selective_replay) begin
      if (expiry_log[0].size() != 1 || expiry_log[0][0] <= nak_check ||
          expiry_log[0][0] >= repeat_check) begin
        fail($sformatf(
             "%0d ack timer expiries, the first at %0d, aimed between %0d and %0d",
             expiry_log[0].size(),
             (expiry_log[0].size() > 0) ? expiry_log[0][0] : -1,
             nak_check,
             repeat_check
             ));
      end
      if (sampled_count(1, NakSelective, lost) != 1 || sampled_count(1, NakRepeat, lost) != 1) begin
        fail($sformatf(
             "%0d selective NAKs and %0d repeats of %0d, expected one each",
             sampled_count(
                 1, NakSelective, lost
             ),
             sampled_count(
                 1, NakRepeat, lost
             ),
             lost
             ));
      end
      // First NAK (lost copy), go-back copy, repeat taken as a first NAK
      if (resend_count(0, lost, 1'b1) != 2 || resend_count(0, lost, 1'b0) != 1) begin
        fail($sformatf(
             "%0d resent %0d times from requests and %0d from the pointer, expected 2 and 1",
             lost,
             resend_count(
                 0, lost, 1'b1
             ),
             resend_count(
                 0, lost, 1'b0
             )
             ));
      end
      if (go_back_naks[1] != 0) begin
        fail($sformatf("%0d go-back-N NAKs, the ack timer found the lost resend", go_back_naks[1]));
      end
    end
    repeat_check_lite();
    finish_test();
  endtask

  // Design review N2, first half. 40 and its NAK are lost, and the link goes down 0 to 7 cycles
  // after the repeat time has run out, so that in some run the repeat is pending when recovery
  // starts. Recovery clears the repeat and the transmitter goes back from A. No repeat follows in
  // L0, because 40 arrives within the repeat time of any NAK sent after recovery.
  task automatic test_repeat_pending_across_recovery();
    logic [SeqWidth-1:0] lost;
    longint nak_sample;
    longint back;
    int reached;
    lost = 8'(RepeatLost);
    reached = 0;
    for (int offset = 0; offset < 8; offset++) begin
      repeat_reset($sformatf("repeat_pending_across_recovery_%0d", offset));
      loss_pattern[0][lost] = 32'b001;
      lose_naks[1] = 1;
      lose_nak_named[1] = 1'b1;
      lose_nak_sequence[1] = lost;
      while (Cfg.selective_replay && sampled_count(
          1, NakSelective, lost
      ) == 0 && cycle < 4000) begin
        @(negedge clk);
      end
      nak_sample = cycle;
      wait_cycles(RepeatTime + offset);
      if (repeat_offered[1] && sampled_count(1, NakRepeat, lost) == 0) begin
        reached++;
      end
      repeat_link_down();
      wait_cycles(100);
      back = cycle;
      repeat_link_return();
      drain(40000);
      repeat_report($sformatf(
                    "design review N2, link down %0d cycles after the NAK, %0d cycles of repeat offered with the link down",
                    RepeatTime + offset,
                    repeat_offers_down[1]
                    ), lost, back);
      if (Cfg.selective_replay) begin
        if (nak_sample >= 4000) begin
          fail("the NAK of 40 never went out");
        end
        // A NOP sent ahead of the go-back copies may reveal 40 and its NAK is a first NAK
        if (repeats_without_nak(1, back) != 0 || sampled_count(1, NakRepeat, lost, back) != 0) begin
          fail($sformatf(
               "%0d repeats after recovery without a NAK sent there, %0d repeats of %0d, expected none",
               repeats_without_nak(
                   1, back
               ),
               sampled_count(
                   1, NakRepeat, lost, back
               ),
               lost
               ));
        end
        if (resend_count(
                0, lost, 1'b0, back
            ) != 1 || resend_count(
                0, lost, 1'b1, back
            ) > sampled_count(
                1, NakSelective, lost, back
            )) begin
          fail($sformatf(
               "%0d resent %0d times from the pointer and %0d from requests after recovery, NAKed %0d times there",
               lost,
               resend_count(
                   0, lost, 1'b0, back
               ),
               resend_count(
                   0, lost, 1'b1, back
               ),
               sampled_count(
                   1, NakSelective, lost, back
               )
               ));
        end
        if (sampled_count(1, NakGoBackN, lost, back) != 0) begin
          fail("go-back-N NAK after recovery");
        end
      end
      repeat_check_lite();
      finish_test();
    end

    test_name = "repeat_pending_across_recovery_reached";
    $display("%s [design review N2]: %0d runs took the link down with a repeat pending", test_name,
             reached);
    if (Cfg.selective_replay && reached == 0) begin
      fail("no run took the link down with a repeat pending");
    end
    finish_test();
  endtask

  // Design review N2, second half. 40, its NAK and its repeat are lost, then the link goes down.
  // After recovery the go-back copy of 40 and its new NAK are lost as well. The repeat flags were
  // cleared in recovery, so 40 gets a new repeat, which brings its resend without go-back-N.
  task automatic test_repeat_flag_across_recovery();
    logic [SeqWidth-1:0] lost;
    longint back;
    lost = 8'(RepeatLost);
    repeat_reset("repeat_flag_across_recovery");
    loss_pattern[0][lost] = 32'b011;
    lose_naks[1] = 2;
    lose_nak_named[1] = 1'b1;
    lose_nak_sequence[1] = lost;
    lose_repeats[1] = 1;
    if (Cfg.selective_replay) begin
      while (sampled_count(
          1, NakRepeat, lost
      ) == 0 && cycle < 4000) begin
        @(negedge clk);
      end
      wait_cycles(8);
    end else begin
      wait_cycles(400);
    end
    repeat_link_down();
    wait_cycles(100);
    back = cycle;
    repeat_link_return();
    drain(40000);
    repeat_report("design review N2", lost, back);
    if (Cfg.selective_replay) begin
      if (sampled_count(
              1, NakRepeat, lost
          ) != 2 || sampled_count(
              1, NakRepeat, lost, back
          ) != 1 || sampled_count(
              1, NakSelective, lost, back
          ) != 1) begin
        fail($sformatf(
             "%0d repeats of %0d in all, %0d repeats and %0d selective NAKs after recovery, expected 2, 1 and 1",
             sampled_count(
                 1, NakRepeat, lost
             ),
             lost,
             sampled_count(
                 1, NakRepeat, lost, back
             ),
             sampled_count(
                 1, NakSelective, lost, back
             )
             ));
      end
      if (lose_naks[1] != 0 || lose_repeats[1] != 0) begin
        fail("a NAK or the first repeat of 40 never went out to be lost");
      end
      if (repeats_without_nak(1, back) != 0) begin
        fail($sformatf(
             "%0d repeats after recovery without a NAK sent there", repeats_without_nak(1, back)));
      end
      if (resend_count(0, lost, 1'b1, back) != 1 || resend_count(0, lost, 1'b0, back) != 1) begin
        fail($sformatf(
             "%0d resent %0d times from requests and %0d from the pointer after recovery, expected once each",
             lost,
             resend_count(
                 0, lost, 1'b1, back
             ),
             resend_count(
                 0, lost, 1'b0, back
             )
             ));
      end
      if (go_back_naks[1] != 0) begin
        fail($sformatf("%0d go-back-N NAKs, expected none", go_back_naks[1]));
      end
    end
    repeat_check_lite();
    if (stall_events[0] != 0) begin
      fail("ack timer expired");
    end
    finish_test();
  endtask

  // Cycles in which side 1 reports a selective NAK sent while a repeat has just fallen due
  int report_cycle_repeats;

  always @(posedge clk) begin
    if (rst_n && nak_sent[1] && g_side[1].u_dut.u_receive.offered_kind == NakSelective
        && g_side[1].u_dut.u_receive.repeat_pending) begin
      report_cycle_repeats++;
    end
  end

  // Replay chapter, section Receiver: E and a second hole are lost, and the repeat of E falls due
  // in the cycle after the second hole's selective NAK was sampled. Side 1 reports the NAK in that
  // cycle, which must still mark it sent. We sweep the distance of the second hole and four repeat
  // times, one for each cycle of a flit slot, so that some runs land in the report cycle.
  task automatic test_repeat_in_report_cycle();
    logic [SeqWidth-1:0] first;
    logic [SeqWidth-1:0] second;
    int landed;
    first  = 8'(RepeatLost);
    landed = 0;
    for (int repeat_time = RepeatTime; repeat_time < RepeatTime + 4; repeat_time++) begin
      for (int gap = 4; gap <= 14; gap++) begin
        second = first + 8'(gap);
        repeat_reset($sformatf("repeat_in_report_cycle_%0d_%0d", repeat_time, gap));
        for (int side = 0; side < Sides; side++) begin
          control[side].nak_repeat = 8'(repeat_time);
        end
        loss_pattern[0][first] = 32'b001;
        loss_pattern[0][second] = 32'b001;
        report_cycle_repeats = 0;
        drain(40000);
        landed += report_cycle_repeats;
        if (Cfg.selective_replay) begin
          if (sampled_count(
                  1, NakSelective, first
              ) != 1 || sampled_count(
                  1, NakSelective, second
              ) != 1) begin
            fail($sformatf(
                 "%0d and %0d selective NAKs of %0d and %0d, expected one each",
                 sampled_count(
                     1, NakSelective, first
                 ),
                 sampled_count(
                     1, NakSelective, second
                 ),
                 first,
                 second
                 ));
          end
          if (go_back_naks[1] != 0) begin
            fail($sformatf("%0d go-back-N NAKs, expected none", go_back_naks[1]));
          end
        end
        repeat_check_lite();
        if (stall_events[0] != 0) begin
          fail("ack timer expired");
        end
        finish_test();
      end
    end
    if (Cfg.selective_replay && landed == 0) begin
      test_name   = "repeat_in_report_cycle";
      test_errors = 0;
      fail("no run had a repeat fall due in a selective NAK's report cycle");
      finish_test();
    end
  endtask
