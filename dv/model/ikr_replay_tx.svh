// Transmit side of replay: replay buffer, acks, NAKs, resend requests and the resend pointer

class ikr_replay_tx;
  localparam int unsigned SeqSpace = 256;

  bit [SeqWidth-1:0] acked;  // A, oldest unacked
  bit [SeqWidth-1:0] next;  // S, next new sequence
  ikr_flit_t replay[int];
  bit naked[SeqSpace];
  bit requested[SeqSpace];
  bit going_back;
  bit [SeqWidth-1:0] pointer;
  bit last_selective;  // the last resend came from a request, not the pointer
  longint unsigned ack_progress;

  // Round trip: a new flit out to the ack that covers it, the largest sample since L0 was entered
  bit sampling;
  bit [SeqWidth-1:0] sample_sequence;
  longint unsigned sample_start;
  int unsigned round_trip;
  int unsigned round_trip_samples;
  int unsigned abandoned_samples;

  int unsigned resent_flits;
  int unsigned selective_resends;
  int unsigned go_backs;
  int unsigned stale_acks;
  int unsigned stale_naks;
  int unsigned repeats_taken;
  int unsigned repeats_ignored;

  function void reset();
    acked = 0;
    next  = 0;
    replay.delete();
    for (int i = 0; i < SeqSpace; i++) begin
      naked[i] = 0;
      requested[i] = 0;
    end
    going_back = 0;
    pointer = 0;
    restart_round_trip();
  endfunction

  // On every entry to L0; no sample runs outside L0
  function void restart_round_trip();
    sampling   = 0;
    round_trip = 0;
  endfunction

  function void abandon_sample();
    if (sampling) abandoned_samples++;
    sampling = 0;
  endfunction

  function int unsigned unacked();
    return int'(SeqWidth'(next - acked));
  endfunction

  function bit in_window(bit [SeqWidth-1:0] sequence_number);
    return SeqWidth'(sequence_number - acked) < SeqWidth'(next - acked);
  endfunction

  function void go_back_from(bit [SeqWidth-1:0] first);
    go_backs++;
    abandon_sample();
    pointer = first;
    going_back = first != next;
    for (bit [SeqWidth-1:0] s = first; s != next; s++) begin
      naked[s] = 0;
      requested[s] = 0;
    end
  endfunction

  // Ack first, then the NAK of the same flit
  function void take_control(ikr_link_control_t control, longint unsigned now);
    bit [SeqWidth-1:0] step;
    bit [SeqWidth-1:0] naked_sequence;
    step = control.ack - (acked - 1);
    if (step >= 1 && int'(step) <= unacked()) begin
      bit pointer_passed;
      pointer_passed = going_back && SeqWidth'(pointer - acked) < step;
      for (bit [SeqWidth-1:0] s = acked; s != SeqWidth'(control.ack + 1); s++) begin
        replay.delete(int'(s));
        naked[s] = 0;
        requested[s] = 0;
      end
      if (sampling && SeqWidth'(sample_sequence - acked) < step) end_sample(now);
      acked = control.ack + 1;
      ack_progress = now;
      if (pointer_passed) begin
        pointer = acked;
        going_back = acked != next;
      end
    end else if (step != 0) stale_acks++;

    if (control.nak_kind == NakNone) return;
    naked_sequence = control.ack + 1 + SeqWidth'(control.nak_offset);
    if (!in_window(naked_sequence)) begin
      stale_naks++;
      return;
    end
    abandon_sample();
    // A repeat is a first NAK or nothing, never a go-back
    if (control.nak_kind == ikr_flit_codec::NakRepeat) begin
      if (naked[naked_sequence]) repeats_ignored++;
      else begin
        naked[naked_sequence] = 1;
        requested[naked_sequence] = 1;
        repeats_taken++;
      end
      return;
    end
    if (control.nak_kind == NakSelective && !naked[naked_sequence]) begin
      naked[naked_sequence] = 1;
      requested[naked_sequence] = 1;
    end else go_back_from(naked_sequence);
  endfunction

  function void check_timer(longint unsigned now, int unsigned timeout);
    if (next == acked) ack_progress = now;
    else if (now - ack_progress > longint'(timeout)) begin
      go_back_from(acked);
      ack_progress = now;
    end
  endfunction

  // Oldest requested slot, then the resend pointer; returns 0 when nothing is to be resent
  function bit next_resend(output bit [SeqWidth-1:0] sequence_number);
    for (bit [SeqWidth-1:0] s = acked; s != next; s++)
    if (requested[s]) begin
      requested[s] = 0;
      sequence_number = s;
      last_selective = 1;
      selective_resends++;
      resent_flits++;
      return 1;
    end
    if (going_back) begin
      last_selective  = 0;
      sequence_number = pointer;
      pointer++;
      going_back = pointer != next;
      resent_flits++;
      return 1;
    end
    return 0;
  endfunction

  function void end_sample(longint unsigned now);
    longint unsigned cycles = now - sample_start;
    sampling = 0;
    round_trip_samples++;
    if (cycles > 64'hFFFF) cycles = 64'hFFFF;
    if (int'(cycles) > round_trip) round_trip = int'(cycles);
  endfunction

  function bit [SeqWidth-1:0] store(const ref ikr_flit_t flit, input longint unsigned now);
    bit [SeqWidth-1:0] sequence_number;
    if (next == acked) ack_progress = now;
    if (!sampling) begin
      sampling = 1;
      sample_sequence = next;
      sample_start = now;
    end
    sequence_number = next;
    replay[int'(next)] = flit;
    next++;
    return sequence_number;
  endfunction
endclass
