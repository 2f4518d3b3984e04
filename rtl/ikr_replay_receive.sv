// Receive half of the replay engine: expected sequence E, hold buffer, receive window and NAKs.
// A good payload flit inside the window [E, U + depth) is written to the hold buffer at slot
// sequence mod depth, and E steps over every consecutive valid slot in the same cycle. Holes
// that a held flit or a NOP reveals are NAKed selectively once, and E's NAK is repeated once if
// E has not come after the repeat time. A NAK that times out, or a flit beyond the window, drops
// the held flits and falls back to go-back-N for E. The check runs on the first beat of the
// burst, which is written at once, and the second beat follows.
module ikr_replay_receive
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg,
    parameter int unsigned SequenceWidth = SeqWidth
) (
    input logic clk,
    input logic rst_n,
    input logic [15:0] nak_timeout,
    input logic [7:0] nak_repeat,
    input logic [15:0] round_trip,
    input ikr_width_e width,
    output logic [15:0] nak_limit,
    input logic link_up,
    input logic recovery_exit,

    input logic flit_valid,
    input logic flit_half,
    input logic [WideWidth-1:0] flit_data,
    input ikr_flit_type_e flit_type,
    input logic [SequenceWidth-1:0] flit_sequence,
    input logic flit_good,

    output logic [SequenceWidth-1:0] control_ack,
    output ikr_nak_kind_e control_nak_kind,
    output logic [NakOffsetWidth-1:0] control_nak_offset,
    input logic nak_sent,

    output logic hold_available,
    input logic hold_read_enable,
    input logic hold_read_half,
    output logic [WideWidth-1:0] hold_read_data,
    input logic hold_release,

    output logic [SequenceWidth-1:0] expected_sequence
);

  localparam int unsigned HoldDepth = Cfg.hold_depth;
  localparam int unsigned SlotWidth = (HoldDepth > 1) ? $clog2(HoldDepth) : 1;
  localparam int unsigned RunWidth = $clog2(HoldDepth + 1);
  localparam int unsigned RowAddressWidth = SlotWidth + 1;
  localparam bit SelectiveReplay = Cfg.selective_replay;
  localparam int unsigned HalfSpace = 1 << (SequenceWidth - 1);

  typedef logic [SequenceWidth-1:0] seq_t;
  typedef logic [HoldDepth-1:0] slots_t;
  typedef logic [SlotWidth-1:0] slot_t;

  // Slot vector functions
  function automatic slots_t rotate_left(slots_t value, slot_t amount);
    return (value << amount) | (value >> (HoldDepth - int'(amount)));
  endfunction

  function automatic slots_t rotate_right(slots_t value, slot_t amount);
    return (value >> amount) | (value << (HoldDepth - int'(amount)));
  endfunction

  function automatic slots_t low_mask(seq_t count);
    slots_t mask;
    for (int i = 0; i < HoldDepth; i++) begin
      mask[i] = (seq_t'(i) < count);
    end
    return mask;
  endfunction

  // Slots of the sequences [first, first + count), count at most the depth
  function automatic slots_t range_mask(slot_t first, seq_t count);
    return rotate_left(low_mask(count), first);
  endfunction

  function automatic logic [RunWidth-1:0] first_set(slots_t value);
    logic [RunWidth-1:0] index;
    index = RunWidth'(HoldDepth);
    for (int i = HoldDepth - 1; i >= 0; i--) begin
      if (value[i]) begin
        index = RunWidth'(i);
      end
    end
    return index;
  endfunction

  // Sequence state
  seq_t   expected;  // E
  seq_t   unread;  // U
  seq_t   room;
  slots_t filled;
  slots_t nak_pending;
  slots_t nak_waiting;
  logic   go_back;
  logic   go_back_nak_pending;
  logic   go_back_nak_waiting;

  assign room = unread + seq_t'(HoldDepth) - expected;
  assign expected_sequence = expected;
  assign hold_available = (unread != expected);

  // Sequence check on the first beat
  logic  arrival;
  logic  arrival_payload;
  seq_t  ahead;
  slot_t arrival_slot;
  logic  in_window;
  logic  take_write;
  logic  take_expected;
  logic  take_go_back;
  logic  take_renak;
  seq_t  mark_count;

  // Flits received outside L0 are dropped. After a port reset the partner may still send its old
  // stream until it sees the training flits, and a flit in flight in recovery is resent from A.
  assign arrival = link_up && flit_valid && !flit_half && flit_good &&
      (flit_type inside {FlitNop, FlitPayload});
  assign arrival_payload = (flit_type == FlitPayload);
  assign ahead = flit_sequence - expected;
  assign arrival_slot = flit_sequence[SlotWidth-1:0];
  assign in_window = (ahead < room);

  always_comb begin
    take_write = 1'b0;
    take_expected = 1'b0;
    take_go_back = 1'b0;
    take_renak = 1'b0;
    mark_count = '0;
    if (arrival && arrival_payload && !ahead[SequenceWidth-1]) begin
      if (go_back) begin
        if (ahead == '0) begin
          take_write = in_window;
          take_expected = in_window;
          take_renak = !in_window;
        end
      end else if (!in_window || (!SelectiveReplay && (ahead != '0))) begin
        take_go_back = 1'b1;
      end else if (!filled[arrival_slot]) begin
        take_write = 1'b1;
        take_expected = (ahead == '0);
        mark_count = ahead;
      end
    end else if (arrival && !arrival_payload && !go_back && (ahead != '0) &&
                 (ahead <= seq_t'(HalfSpace))) begin
      if (SelectiveReplay) begin
        mark_count = (ahead < room) ? ahead : room;
      end else begin
        take_go_back = 1'b1;
      end
    end
  end

  // Hold buffer writes, first beat at once, second beat next cycle
  logic second_pending;
  slot_t second_slot;
  logic ram_write_enable;
  logic [RowAddressWidth-1:0] ram_write_address;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_pending <= 1'b0;
      second_slot <= '0;
    end else begin
      second_pending <= take_write;
      second_slot <= arrival_slot;
    end
  end

  // The second-beat register picks the address, so the deep window check behind take_write
  // drives only the enable and not the address pins of every tile.
  assign ram_write_enable  = take_write || second_pending;
  assign ram_write_address = second_pending ? {second_slot, 1'b1} : {arrival_slot, 1'b0};

  // E steps over the accepted flit and every valid slot behind it
  slot_t after_expected;
  seq_t  held_run;
  seq_t  advance;

  assign after_expected = expected[SlotWidth-1:0] + 1'b1;
  assign held_run = seq_t'(first_set(~rotate_right(filled, after_expected)));
  assign advance = (held_run < room - 1'b1) ? held_run + 1'b1 : room;

  // Fall-backs wait for a cycle without a sequence check
  logic recovery_request;
  logic recovery_pending;
  logic recovery_apply;

  assign recovery_request = recovery_exit || recovery_pending;
  assign recovery_apply   = recovery_request && !arrival;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recovery_pending <= 1'b0;
    end else begin
      recovery_pending <= recovery_request && arrival;
    end
  end

  // Automatic NAK timeout: the round trip, the resends of one burst queued ahead of ours and a
  // margin. The sum is registered for timing, which delays a larger timeout by one cycle.
  localparam int unsigned TimeoutMargin = 64;
  localparam int unsigned FirstNakTimeout = 800;

  // Resend wait and margin, and the timeout before the first sample, at each width
  function automatic logic [16:0] resend_allowance(ikr_width_e lanes);
    return 17'(HoldDepth * ikr_flit_cycles(lanes) + TimeoutMargin);
  endfunction

  function automatic logic [15:0] first_timeout(ikr_width_e lanes);
    return 16'(FirstNakTimeout + HoldDepth * (ikr_flit_cycles(lanes) - FlitBeats));
  endfunction

  logic [16:0] automatic_sum;
  logic [15:0] automatic_timeout;
  logic [15:0] timeout_limit;

  assign automatic_sum = {1'b0, round_trip} + resend_allowance(width);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      automatic_timeout <= 16'(FirstNakTimeout);
    end else if (round_trip == '0) begin
      automatic_timeout <= first_timeout(width);
    end else if (automatic_sum[16]) begin
      automatic_timeout <= '1;
    end else begin
      automatic_timeout <= automatic_sum[15:0];
    end
  end

  assign timeout_limit = (nak_timeout != '0) ? nak_timeout : automatic_timeout;
  assign nak_limit = timeout_limit;

  // NAK timer
  logic nak_outstanding;
  logic [15:0] nak_timer;
  logic nak_timer_due;
  logic timer_go_back;
  logic timer_renak;

  assign nak_outstanding = (|nak_waiting) || go_back_nak_waiting;
  assign nak_timer_due = link_up && nak_outstanding && (nak_timer >= timeout_limit);
  assign timer_renak = nak_timer_due && go_back && !recovery_request;
  assign timer_go_back = nak_timer_due && !go_back && !arrival && !recovery_request;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nak_timer <= '0;
    end else if (!nak_outstanding || take_expected || timer_renak || timer_go_back ||
                 recovery_apply) begin
      nak_timer <= '0;
    end else if (link_up && !nak_timer_due) begin
      nak_timer <= nak_timer + 1'b1;
    end
  end

  // NAK repeat timer and repeat state, the flags for the current E only. The timer is not
  // restarted when E moves onto a hole whose NAK is already sent, so it counts about the age of
  // the oldest unanswered NAK and a second hole of a burst gets its repeat in time.
  logic expected_waiting;
  logic repeat_running;
  logic repeat_due;
  logic repeat_pending;
  logic repeat_done;
  logic repeat_clear;
  logic [7:0] repeat_timer;
  logic enter_go_back;

  assign expected_waiting = nak_waiting[expected[SlotWidth-1:0]];
  assign repeat_running = SelectiveReplay && link_up && !go_back && (nak_repeat != '0) &&
      expected_waiting && !repeat_pending && !repeat_done;
  assign repeat_due = repeat_running && (repeat_timer >= nak_repeat);
  assign repeat_clear = take_expected || enter_go_back || recovery_apply;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repeat_timer <= '0;
    end else if (!repeat_running || repeat_due || enter_go_back || recovery_apply) begin
      repeat_timer <= '0;
    end else begin
      repeat_timer <= repeat_timer + 1'b1;
    end
  end

  // NAK to send
  // The selected NAK is held until it is sent or its slot stops pending, so a packer that
  // reports nak_sent a cycle after it sampled the fields still marks the NAK it sent. For the
  // same reason the offer changes between a repeat and a selective NAK only through a cycle
  // with neither, so a report in the sampling cycle or the next one marks the kind that left.
  // A repeat that falls due in the report cycle therefore withdraws the selective NAK only
  // after the report has marked it, or the NAK goes out a second time and the partner goes back.
  logic [RunWidth-1:0] select_offset;
  logic held_valid;
  seq_t held_sequence;
  logic held_live;
  logic present_go_back;
  logic present_repeat;
  logic present_selective;
  logic consume_selective;
  logic consume_repeat;
  ikr_nak_kind_e offered_kind;

  assign select_offset = first_set(rotate_right(nak_pending, expected[SlotWidth-1:0]));
  assign held_live = held_valid && nak_pending[held_sequence[SlotWidth-1:0]];
  assign present_go_back = go_back && go_back_nak_pending;
  // A repeat goes out only while E is still missing, so E arriving in the sampling cycle wins
  assign present_repeat = !go_back && repeat_pending && expected_waiting && !recovery_request &&
      (offered_kind != NakSelective) && !(take_write && (arrival_slot == expected[SlotWidth-1:0]));
  assign present_selective = !go_back && held_live &&
      (!repeat_pending || (nak_sent && (offered_kind == NakSelective))) &&
      (offered_kind != NakRepeat) && ((held_sequence - expected) < room) &&
      !(take_write && (arrival_slot == held_sequence[SlotWidth-1:0]));
  assign consume_selective = nak_sent && present_selective;
  assign consume_repeat = nak_sent && present_repeat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_kind <= NakNone;
    end else begin
      offered_kind <= control_nak_kind;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repeat_pending <= 1'b0;
      repeat_done <= 1'b0;
    end else if (repeat_clear) begin
      repeat_pending <= 1'b0;
      repeat_done <= 1'b0;
    end else if (consume_repeat) begin
      repeat_pending <= 1'b0;
      repeat_done <= 1'b1;
    end else if (repeat_due) begin
      repeat_pending <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
      held_sequence <= '0;
    end else if (consume_selective) begin
      held_valid <= 1'b0;
    end else if (!held_live) begin
      held_valid <= |nak_pending;
      held_sequence <= expected + seq_t'(select_offset);
    end
  end

  assign control_ack = expected - 1'b1;
  assign control_nak_kind = present_go_back ? NakGoBackN :
      (present_repeat ? NakRepeat : (present_selective ? NakSelective : NakNone));
  assign control_nak_offset = present_selective ? NakOffsetWidth'(held_sequence - expected) : '0;

  // Slot state update
  slots_t write_mask;
  slots_t release_mask;
  slots_t sent_mask;
  slots_t missing_mask;
  slots_t keep_mask;

  assign enter_go_back = take_go_back || timer_go_back;
  assign write_mask = take_write ? slots_t'(1) << arrival_slot : '0;
  assign release_mask = hold_release ? slots_t'(1) << unread[SlotWidth-1:0] : '0;
  assign sent_mask = consume_selective ? slots_t'(1) << held_sequence[SlotWidth-1:0] : '0;
  assign missing_mask = SelectiveReplay ? range_mask(
      expected[SlotWidth-1:0], mark_count
  ) & ~filled & ~nak_waiting : '0;
  assign keep_mask = range_mask(unread[SlotWidth-1:0], expected - unread);

  // NAK flags survive a go-back, so a sequence NAKed before it is not NAKed again when a NOP
  // reveals it after E arrives. Recovery clears them, since anything in flight may be lost.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled <= '0;
      nak_pending <= '0;
      nak_waiting <= '0;
    end else if (recovery_apply) begin
      filled <= filled & keep_mask & ~release_mask;
      nak_pending <= '0;
      nak_waiting <= '0;
    end else if (enter_go_back) begin
      filled <= filled & keep_mask & ~release_mask;
      nak_pending <= nak_pending & ~sent_mask;
      nak_waiting <= nak_waiting | sent_mask;
    end else begin
      filled <= (filled | write_mask) & ~release_mask;
      nak_pending <= (nak_pending | missing_mask) & ~write_mask & ~sent_mask;
      nak_waiting <= (nak_waiting | sent_mask) & ~write_mask;
    end
  end

  // Go-back-N state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_back <= 1'b0;
      go_back_nak_pending <= 1'b0;
      go_back_nak_waiting <= 1'b0;
    end else if (recovery_apply) begin
      go_back <= 1'b0;
      go_back_nak_pending <= 1'b0;
      go_back_nak_waiting <= 1'b0;
    end else if (enter_go_back) begin
      go_back <= 1'b1;
      go_back_nak_pending <= 1'b1;
      go_back_nak_waiting <= 1'b0;
    end else if (go_back && take_expected) begin
      go_back <= 1'b0;
      go_back_nak_pending <= 1'b0;
      go_back_nak_waiting <= 1'b0;
    end else if (take_renak || timer_renak) begin
      go_back_nak_pending <= 1'b1;
      go_back_nak_waiting <= 1'b0;
    end else if (nak_sent && present_go_back) begin
      go_back_nak_pending <= 1'b0;
      go_back_nak_waiting <= 1'b1;
    end
  end

  // Sequence update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected <= '0;
      unread   <= '0;
    end else begin
      if (take_expected) begin
        expected <= expected + advance;
      end
      if (hold_release) begin
        unread <= unread + 1'b1;
      end
    end
  end

  ikr_ram_1r1w #(
      .Width(WideWidth),
      .Depth(2 * HoldDepth)
  ) u_hold_ram (
      .clk          (clk),
      .write_enable (ram_write_enable),
      .write_address(ram_write_address),
      .write_data   (flit_data),
      .read_enable  (hold_read_enable),
      .read_address ({unread[SlotWidth-1:0], hold_read_half}),
      .read_data    (hold_read_data)
  );

`ifndef SYNTHESIS
  // Shadow count of free slots, kept apart from the filled flags
  logic [RunWidth:0] free_slots;
  logic [RunWidth:0] dropped;

  assign dropped = (enter_go_back || recovery_apply) ? (RunWidth + 1)'($countones(
      filled & ~keep_mask & ~release_mask
  )) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_slots <= (RunWidth + 1)'(HoldDepth);
    end else begin
      free_slots <= free_slots + (RunWidth + 1)'(hold_release) + dropped -
          (RunWidth + 1)'(take_write);
    end
  end

  state_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {expected, unread, filled, nak_pending, nak_waiting, go_back, held_valid}
  ));
  slots_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) free_slots + (RunWidth + 1)'($countones(
      filled
  )) == (RunWidth + 1)'(HoldDepth));
  no_write_to_unread_slot :
  assert property (@(posedge clk) disable iff (!rst_n) take_write |-> !filled[arrival_slot]);
  write_inside_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_write |-> (flit_sequence - unread) < seq_t'(HoldDepth));
  accepted_slots_filled :
  assert property (@(posedge clk) disable iff (!rst_n) (filled & keep_mask) == keep_mask);
  unread_behind_expected :
  assert property (@(posedge clk) disable iff (!rst_n) (expected - unread) <= seq_t'(HoldDepth));
  one_write_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !(take_write && second_pending));
  second_half_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      flit_valid && !flit_half |=> flit_valid && flit_half);
  bursts_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      flit_valid && flit_half |=> !flit_valid ##1 !flit_valid);
  write_with_first_half :
  assert property (@(posedge clk) disable iff (!rst_n) take_write |-> flit_valid && !flit_half);
  write_with_second_half :
  assert property (@(posedge clk) disable iff (!rst_n) second_pending |-> flit_valid && flit_half);
  one_fall_back_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(take_go_back && timer_go_back) && !(recovery_apply && (enter_go_back || take_write)));
  sequence_state_only_in_l0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      !link_up |-> !take_write && !take_expected && !take_go_back && !take_renak &&
      (mark_count == '0));
  read_only_available :
  assert property (@(posedge clk) disable iff (!rst_n) hold_read_enable |-> hold_available);
  release_only_available :
  assert property (@(posedge clk) disable iff (!rst_n) hold_release |-> hold_available);
  held_nak_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_live |-> (held_sequence - expected) < room);
  nak_states_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      (nak_pending & nak_waiting) == '0 && (nak_pending & filled) == '0);
  repeat_only_for_missing_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      repeat_pending || repeat_done |-> !go_back && expected_waiting && !filled[expected[SlotWidth-1:0]]);
  // Rule of the Replay chapter, written apart from the sum above
  function automatic int unsigned expected_timeout(logic [15:0] trip, ikr_width_e lanes);
    int unsigned flit_cycles;
    int unsigned sum;
    flit_cycles = (lanes == WidthX4) ? 8 : (lanes == WidthX2) ? 16 : 4;
    if (trip == '0) return 800 + HoldDepth * (flit_cycles - 4);
    sum = int'(trip) + HoldDepth * flit_cycles + 64;
    return (sum > 65535) ? 65535 : sum;
  endfunction

  automatic_timeout_rule :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> int'(automatic_timeout) == expected_timeout(
      $past(round_trip), $past(width)
  ));
  timeout_never_zero :
  assert property (@(posedge clk) disable iff (!rst_n) timeout_limit != '0);
  repeat_never_in_go_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      control_nak_kind == NakRepeat |-> !go_back && (control_nak_offset == '0));

`endif

endmodule
