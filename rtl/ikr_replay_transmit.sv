// Every new payload flit is kept in a 1R1W RAM as two 1024-bit rows until an ack passes it.
// Acks and NAKs from good received flits pass a live-window check one stage apart, so the NAK
// check sees the updated A. Resends come from the oldest selectively NAKed slot first, then from
// the go-back-N pointer, and are read a row ahead so the packer gets four beats back to back.
module ikr_replay_transmit
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg,
    parameter int unsigned SequenceWidth = SeqWidth
) (
    input logic clk,
    input logic rst_n,
    input logic [15:0] ack_timeout,
    input logic link_up,
    input logic recovery_exit,

    input logic replay_write_valid,
    input logic [SequenceWidth-1:0] replay_write_sequence,
    input logic [1:0] replay_write_index,
    input logic [BeatWidth-1:0] replay_write_data,

    output logic resend_valid,
    input logic resend_ready,
    output logic [SequenceWidth-1:0] resend_sequence,
    output logic [1:0] resend_index,
    output logic [BeatWidth-1:0] resend_data,

    output logic [SequenceWidth-1:0] next_sequence,
    output logic window_full,
    input logic new_flit_sent,

    input logic flit_valid,
    input logic flit_half,
    input ikr_flit_type_e flit_type,
    input logic [SequenceWidth-1:0] flit_ack,
    input ikr_nak_kind_e flit_nak_kind,
    input logic [NakOffsetWidth-1:0] flit_nak_offset,
    input logic flit_good,

    output logic [SequenceWidth-1:0] acked_sequence,
    output logic nak_accepted,
    output logic ack_timer_expired,
    output logic [15:0] round_trip
);

  localparam int unsigned ReplayDepth = Cfg.replay_depth;
  localparam int unsigned SlotWidth = $clog2(ReplayDepth);
  localparam int unsigned RowAddressWidth = SlotWidth + 1;
  localparam bit SelectiveReplay = Cfg.selective_replay;

  typedef logic [SequenceWidth-1:0] seq_t;
  typedef logic [ReplayDepth-1:0] slots_t;
  typedef logic [SlotWidth-1:0] slot_t;

  // Slot vector functions
  function automatic slots_t rotate_right(slots_t value, slot_t amount);
    return (value >> amount) | (value << (ReplayDepth - int'(amount)));
  endfunction

  // Slots of the sequences [first, first + count), count at most the depth
  function automatic slots_t slots_from(slot_t first, seq_t count);
    slots_t mask;
    for (int i = 0; i < ReplayDepth; i++) begin
      mask[i] = (seq_t'(i) < count);
    end
    return (mask << first) | (mask >> (ReplayDepth - int'(first)));
  endfunction

  function automatic logic [SlotWidth:0] first_set(slots_t value);
    logic [SlotWidth:0] index;
    index = (SlotWidth + 1)'(ReplayDepth);
    for (int i = ReplayDepth - 1; i >= 0; i--) begin
      if (value[i]) begin
        index = (SlotWidth + 1)'(i);
      end
    end
    return index;
  endfunction

  // Sequence state
  seq_t oldest;  // A
  seq_t next;  // S
  seq_t unacked;

  assign unacked = next - oldest;
  assign next_sequence = next;
  assign acked_sequence = oldest;
  assign window_full = (unacked == seq_t'(ReplayDepth));

  // Partner control capture
  logic control_valid;
  seq_t control_ack;
  ikr_nak_kind_e control_nak_kind;
  logic [NakOffsetWidth-1:0] control_nak_offset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_valid <= 1'b0;
      control_ack <= '0;
      control_nak_kind <= NakNone;
      control_nak_offset <= '0;
    end else begin
      control_valid <= flit_valid && !flit_half && flit_good &&
          (flit_type inside {FlitNop, FlitPayload});
      if (flit_valid && !flit_half) begin
        control_ack <= flit_ack;
        control_nak_kind <= flit_nak_kind;
        control_nak_offset <= flit_nak_offset;
      end
    end
  end

  // Ack window check
  seq_t ack_step;
  logic ack_take;
  seq_t oldest_after_ack;

  assign ack_step = control_ack + 1'b1 - oldest;
  assign ack_take = control_valid && (ack_step != '0) && (ack_step <= unacked);
  assign oldest_after_ack = ack_take ? control_ack + 1'b1 : oldest;

  // NAK stage, one cycle behind the ack
  logic nak_valid;
  ikr_nak_kind_e nak_kind;
  seq_t nak_sequence;
  logic nak_live;
  logic nak_go_back;
  logic nak_queue;
  slots_t naked;
  slots_t requested;
  logic pick_valid;
  seq_t pick;
  slot_t nak_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nak_valid <= 1'b0;
      nak_kind <= NakNone;
      nak_sequence <= '0;
    end else begin
      nak_valid <= control_valid && (control_nak_kind inside {NakSelective, NakGoBackN, NakRepeat});
      nak_kind <= control_nak_kind;
      nak_sequence <= control_ack + 1'b1 + seq_t'(control_nak_offset);
    end
  end

  assign nak_slot = nak_sequence[SlotWidth-1:0];
  assign nak_live = nak_valid && ((nak_sequence - oldest) < unacked);
  // A repeat stands for a first NAK that was lost. It never goes back, and once the NAKed flag
  // is set it is dropped.
  assign nak_go_back = nak_live && ((nak_kind == NakGoBackN) || !SelectiveReplay ||
      ((nak_kind == NakSelective) && naked[nak_slot]));
  assign nak_queue = nak_live && !nak_go_back && ((nak_kind != NakRepeat) || !naked[nak_slot]);
  // A repeat that is dropped starts no resend, so it is not counted
  assign nak_accepted = nak_go_back || nak_queue;

  // NAKed flags and resend requests
  // A go-back from x resends x to S - 1, so their flags and requests are cleared a cycle later,
  // and a NAK of one of them that was already on its way is taken as a first NAK. A slot's
  // flags are cleared when it takes a new flit, which for a NAK inside [A, S) is the same as
  // clearing them when the slot is acked.
  logic   clear_valid;
  seq_t   clear_from;
  slots_t clear_mask;
  slots_t written_mask;
  slots_t set_mask;
  slots_t resent_mask;
  logic   resend_from_request;

  assign clear_mask = clear_valid ? slots_from(clear_from[SlotWidth-1:0], next - clear_from) : '0;
  assign written_mask = (replay_write_valid && replay_write_index == 2'd0) ?
      slots_t'(1) << replay_write_sequence[SlotWidth-1:0] : '0;
  assign set_mask = nak_queue ? slots_t'(1) << nak_slot : '0;
  assign resent_mask = resend_from_request ? slots_t'(1) << pick[SlotWidth-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      naked <= '0;
      requested <= '0;
    end else begin
      naked <= (naked & ~clear_mask & ~written_mask) | set_mask;
      requested <= (requested & ~clear_mask & ~written_mask & ~resent_mask) | set_mask;
    end
  end

  // Ack timer
  logic [15:0] ack_timer;

  assign ack_timer_expired = link_up && (ack_timeout != '0) && (unacked != '0) &&
      !ack_take && (ack_timer >= ack_timeout);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_timer <= '0;
    end else if (ack_take || (unacked == '0) || ack_timer_expired || recovery_exit) begin
      ack_timer <= '0;
    end else if (link_up && (ack_timer != '1)) begin
      ack_timer <= ack_timer + 1'b1;
    end
  end

  // Sequence update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest <= '0;
      next   <= '0;
    end else begin
      oldest <= oldest_after_ack;
      if (new_flit_sent) begin
        next <= next + 1'b1;
      end
    end
  end

  // Round-trip measurement, one new flit at a time
  // The largest sample since the link entered L0 goes to the receiver's NAK timer.
  // A NAK or a go-back while a sample runs drops it, because the ack of the sampled flit may then
  // wait for a resend, and only a clean round trip may set the NAK timeout.
  logic link_up_previous;
  logic link_entry;
  logic sample_running;
  seq_t sample_sequence;
  logic [15:0] sample_cycles;
  logic sample_abandon;
  logic sample_start;
  logic sample_done;
  logic [15:0] round_trip_max;

  assign link_entry = link_up && !link_up_previous;
  assign sample_abandon = !link_up || nak_accepted || ack_timer_expired;
  assign sample_start = !sample_running && new_flit_sent && !sample_abandon;
  assign sample_done = sample_running && !sample_abandon && ack_take &&
      ((sample_sequence - oldest) < ack_step);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_up_previous <= 1'b0;
      sample_running <= 1'b0;
      sample_sequence <= '0;
      sample_cycles <= '0;
    end else begin
      link_up_previous <= link_up;
      if (sample_start) begin
        sample_running  <= 1'b1;
        sample_sequence <= next;
        sample_cycles   <= 16'd1;
      end else if (sample_abandon || sample_done) begin
        sample_running <= 1'b0;
      end else if (sample_running && (sample_cycles != '1)) begin
        sample_cycles <= sample_cycles + 1'b1;
      end
    end
  end

  // Largest sample since the last entry to L0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_trip_max <= '0;
    end else if (link_entry) begin
      round_trip_max <= '0;
    end else if (sample_done && (sample_cycles > round_trip_max)) begin
      round_trip_max <= sample_cycles;
    end
  end

  assign round_trip = round_trip_max;

  // Replay buffer writes, two beats to a row
  logic [BeatWidth-1:0] write_stage;
  logic ram_write_enable;
  logic [RowAddressWidth-1:0] ram_write_address;
  logic [WideWidth-1:0] ram_write_data;

  always_ff @(posedge clk) begin
    if (replay_write_valid && !replay_write_index[0]) begin
      write_stage <= replay_write_data;
    end
  end

  assign ram_write_enable = replay_write_valid && replay_write_index[0];
  assign ram_write_address = {replay_write_sequence[SlotWidth-1:0], replay_write_index[1]};
  assign ram_write_data = {replay_write_data, write_stage};

  // Oldest resend request from A, found a cycle ahead and checked again when used
  logic [SlotWidth:0] request_offset;
  logic request_found;
  logic pick_live;
  logic go_back_active;
  seq_t go_back_pointer;
  logic candidate_valid;
  logic candidate_from_request;
  seq_t candidate;

  assign request_offset = first_set(rotate_right(requested, oldest[SlotWidth-1:0]));
  assign request_found  = (seq_t'(request_offset) < unacked);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
      pick <= '0;
    end else begin
      pick_valid <= request_found;
      pick <= oldest + seq_t'(request_offset);
    end
  end

  assign pick_live = pick_valid && !clear_valid && requested[pick[SlotWidth-1:0]] &&
      ((pick - oldest) < unacked);
  assign candidate_from_request = pick_live;
  assign candidate = pick_live ? pick : go_back_pointer;
  assign candidate_valid = pick_live || go_back_active;

  // Resend reader
  logic flit_active;
  logic row_high;
  logic beat_high;
  seq_t active_sequence;
  logic resend_accept;
  logic row_done;
  logic flit_done;
  logic resend_start;
  logic ram_read_enable;
  logic [RowAddressWidth-1:0] ram_read_address;
  logic [WideWidth-1:0] ram_read_data;

  assign resend_accept = resend_valid && resend_ready;
  assign row_done = resend_accept && beat_high && !row_high;
  assign flit_done = resend_accept && beat_high && row_high;
  assign resend_start = candidate_valid && (!flit_active || flit_done);
  assign resend_from_request = resend_start && candidate_from_request;

  assign ram_read_enable = resend_start || row_done;
  assign ram_read_address = resend_start ? {candidate[SlotWidth-1:0], 1'b0} :
      {active_sequence[SlotWidth-1:0], 1'b1};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_active <= 1'b0;
      row_high <= 1'b0;
      beat_high <= 1'b0;
      active_sequence <= '0;
    end else if (resend_start) begin
      flit_active <= 1'b1;
      row_high <= 1'b0;
      beat_high <= 1'b0;
      active_sequence <= candidate;
    end else if (flit_done) begin
      flit_active <= 1'b0;
      row_high <= 1'b0;
      beat_high <= 1'b0;
    end else if (row_done) begin
      row_high  <= 1'b1;
      beat_high <= 1'b0;
    end else if (resend_accept) begin
      beat_high <= 1'b1;
    end
  end

  assign resend_valid = flit_active;
  assign resend_sequence = active_sequence;
  assign resend_index = {row_high, beat_high};
  assign resend_data = beat_high ? ram_read_data[WideWidth-1:BeatWidth] :
      ram_read_data[BeatWidth-1:0];

  // Go-back-N pointer
  logic restart_from_oldest;
  logic restart;
  seq_t restart_sequence;
  logic pointer_step;
  seq_t pointer_base;
  logic active_base;
  logic pointer_acked;

  // A timer expiry or recovery exit in the cycle of a go-back NAK goes back from A, which also
  // covers the NAKed flit; going back from the NAK alone would leave the flits before it waiting
  // for another full ack timeout.
  assign restart_from_oldest = ack_timer_expired || (recovery_exit && (unacked != '0));
  assign restart = nak_go_back || restart_from_oldest;
  assign restart_sequence = (nak_go_back && !restart_from_oldest) ? nak_sequence : oldest;
  assign pointer_step = resend_start && !candidate_from_request;

  always_comb begin
    pointer_base = go_back_pointer;
    active_base  = go_back_active;
    if (restart) begin
      pointer_base = restart_sequence;
      active_base  = 1'b1;
    end else if (pointer_step) begin
      pointer_base = go_back_pointer + 1'b1;
      active_base  = (go_back_pointer + 1'b1) != next;
    end
  end

  assign pointer_acked = ack_take && ((pointer_base - oldest) < ack_step);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_valid <= 1'b0;
      clear_from  <= '0;
    end else begin
      clear_valid <= restart;
      clear_from  <= restart_sequence;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_back_active  <= 1'b0;
      go_back_pointer <= '0;
    end else if (active_base && pointer_acked) begin
      go_back_active  <= (oldest_after_ack != next);
      go_back_pointer <= oldest_after_ack;
    end else begin
      go_back_active  <= active_base;
      go_back_pointer <= pointer_base;
    end
  end

  ikr_ram_1r1w #(
      .Width(WideWidth),
      .Depth(2 * ReplayDepth)
  ) u_replay_ram (
      .clk          (clk),
      .write_enable (ram_write_enable),
      .write_address(ram_write_address),
      .write_data   (ram_write_data),
      .read_enable  (ram_read_enable),
      .read_address (ram_read_address),
      .read_data    (ram_read_data)
  );

`ifndef SYNTHESIS
  // Shadow count of free slots, kept apart from A and S
  logic [SequenceWidth:0] free_slots;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_slots <= (SequenceWidth + 1)'(ReplayDepth);
    end else begin
      free_slots <= free_slots + (ack_take ? (SequenceWidth + 1)'(ack_step) : '0) -
          (SequenceWidth + 1)'(new_flit_sent);
    end
  end

  state_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {oldest, next, naked, requested, go_back_active, go_back_pointer, flit_active, clear_valid}
  ));
  slots_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_slots + (SequenceWidth + 1)'(unacked) == (SequenceWidth + 1)'(ReplayDepth));
  window_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) unacked <= seq_t'(ReplayDepth));
  no_send_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) new_flit_sent |-> !window_full);
  write_into_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_write_valid |-> (replay_write_sequence - oldest) < seq_t'(ReplayDepth));
  // A flit is written on four consecutive cycles from the one that counts it, so a resend
  // never reads a row before it is written.
  counted_with_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      new_flit_sent |-> replay_write_valid && (replay_write_index == 2'd0) &&
      (replay_write_sequence == next));
  first_beat_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_write_valid && (replay_write_index == 2'd0) |-> new_flit_sent);
  write_beats_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_write_valid && (replay_write_index != 2'd3) |=> replay_write_valid &&
      (replay_write_index == $past(
      replay_write_index
  ) + 2'd1) && $stable(
      replay_write_sequence
  ));
  one_read_request :
  assert property (@(posedge clk) disable iff (!rst_n) !(resend_start && row_done));
  no_read_of_written_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ram_read_enable && ram_write_enable && ram_read_address == ram_write_address));
  resend_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      resend_valid && !resend_ready |=> resend_valid && $stable(
      resend_index
  ) && $stable(
      resend_sequence
  ) && $stable(
      resend_data
  ));
  resend_beats_follow :
  assert property (@(posedge clk) disable iff (!rst_n)
      resend_accept && (resend_index != 2'd3) |=> resend_valid &&
      (resend_index == $past(
      resend_index
  ) + 2'd1) && $stable(
      resend_sequence
  ));
  pointer_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      go_back_active |-> (go_back_pointer - oldest) < unacked);
  // The pick is a cycle old, and its request may have been taken or cleared since
  pick_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      resend_from_request |-> !clear_valid && requested[pick[SlotWidth-1:0]]);
  round_trip_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {sample_running, sample_cycles, round_trip_max}
  ));
  round_trip_rises_in_l0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_up && $past(link_up && !link_entry) |-> round_trip_max >= $past(round_trip_max));
  round_trip_set_by_entry_or_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
      $changed(round_trip_max) |-> $past(link_entry || sample_done));
  sample_dropped_on_nak_or_go_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      sample_running && (nak_accepted || ack_timer_expired) |=> !sample_running);
  round_trip_cleared_on_entry :
  assert property (@(posedge clk) disable iff (!rst_n) link_entry |=> round_trip_max == '0);
  sample_only_in_l0 :
  assert property (@(posedge clk) disable iff (!rst_n) !link_up |=> !sample_running);
  sample_of_unacked_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
      sample_running |-> (sample_sequence - oldest) < unacked);
`endif

endmodule
