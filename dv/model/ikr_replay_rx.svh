// Receive side of replay: hold slots, NAK table, go-back-N and the NAK timer

typedef enum int {
  NakIdle,
  NakPending,
  NakSent
} ikr_nak_state_e;

class ikr_replay_rx;
  localparam int unsigned Slots = 32;

  bit selective = 1;
  int unsigned window = Slots;  // hold slots, the receive window is [E, E + window)

  bit [SeqWidth-1:0] expected;  // E; the partner unpacks at once, so U = E
  ikr_flit_t hold[int];
  ikr_nak_state_e nak_state[Slots];
  bit go_back;
  bit go_back_pending;
  bit go_back_sent;
  longint unsigned timer_start;
  bit repeat_pending;  // repeat NAK of E due at the next flit
  bit repeated;  // repeat NAK of E sent
  longint unsigned repeat_start;

  int unsigned duplicates;
  int unsigned beyond_window;
  int unsigned selective_naks;
  int unsigned go_back_naks;
  int unsigned timer_expiries;
  int unsigned repeat_naks;

  function void reset();
    expected = 0;
    recovery_clear();
  endfunction

  // Held flits, the NAK table, the timer and go-back-N state
  function void recovery_clear();
    hold.delete();
    for (int i = 0; i < Slots; i++) nak_state[i] = NakIdle;
    go_back = 0;
    go_back_pending = 0;
    go_back_sent = 0;
    clear_repeat();
  endfunction

  // The repeat state belongs to the current E
  function void clear_repeat();
    repeat_pending = 0;
    repeated = 0;
  endfunction

  function int slot(bit [SeqWidth-1:0] sequence_number);
    return int'(sequence_number) % Slots;
  endfunction

  function bit held(bit [SeqWidth-1:0] sequence_number);
    return hold.exists(int'(sequence_number));
  endfunction

  // A NAK timer already running goes on, since E has not moved
  function void enter_go_back();
    go_back = 1;
    go_back_pending = 1;
    hold.delete();
    clear_repeat();
  endfunction

  function void mark_pending(bit [SeqWidth-1:0] last);
    for (bit [SeqWidth-1:0] s = expected; s != last; s++)
    if (int'(SeqWidth'(s - expected)) < int'(window) && !held(s) && nak_state[slot(s)] == NakIdle)
      nak_state[slot(s)] = NakPending;
  endfunction

  // Good payload flit x; the flits that move E are returned in order
  function void payload(bit [SeqWidth-1:0] sequence_number, const ref ikr_flit_t flit,
                        input longint unsigned now, ref ikr_flit_t deliver[$]);
    bit [SeqWidth-1:0] distance;
    distance = sequence_number - expected;
    if (distance >= 128) begin
      duplicates++;
      return;
    end
    if (go_back || !selective) begin
      if (distance == 0) begin
        go_back = 0;
        go_back_pending = 0;
        go_back_sent = 0;
        accept(flit, now, deliver);
      end else if (!go_back) begin
        beyond_window++;
        enter_go_back();
      end
      return;
    end
    if (int'(distance) >= int'(window)) begin
      beyond_window++;
      enter_go_back();
      return;
    end
    if (held(sequence_number)) begin
      duplicates++;
      return;
    end
    if (distance == 0) begin
      accept(flit, now, deliver);
      while (held(
          expected
      )) begin
        ikr_flit_t next_flit;
        next_flit = hold[int'(expected)];
        hold.delete(int'(expected));
        accept(next_flit, now, deliver);
      end
      return;
    end
    hold[int'(sequence_number)] = flit;
    nak_state[slot(sequence_number)] = NakIdle;
    mark_pending(sequence_number);
  endfunction

  function void accept(const ref ikr_flit_t flit, input longint unsigned now,
                       ref ikr_flit_t deliver[$]);
    nak_state[slot(expected)] = NakIdle;
    deliver.push_back(flit);
    expected++;
    timer_start = now;
    clear_repeat();
    repeat_start = now;
  endfunction

  // A NOP reveals the holes before its next sequence
  function void nop(bit [SeqWidth-1:0] next_sequence);
    bit [SeqWidth-1:0] distance;
    distance = next_sequence - expected;
    if (go_back || !selective || distance == 0 || distance > 128) return;
    mark_pending(next_sequence);
  endfunction

  // NAK for the next flit: go-back-N, else a repeat of E, else the oldest pending sequence
  function void select_nak(output ikr_nak_kind_e kind, output bit [NakOffsetWidth-1:0] offset,
                           input longint unsigned now);
    kind   = NakNone;
    offset = 0;
    if (go_back_pending) begin
      kind = NakGoBackN;
      go_back_pending = 0;
      if (!timer_running()) timer_start = now;
      go_back_sent = 1;
      go_back_naks++;
      return;
    end
    if (go_back) return;
    if (repeat_pending) begin
      kind = ikr_flit_codec::NakRepeat;
      repeat_pending = 0;
      repeated = 1;
      repeat_naks++;
      return;
    end
    for (int i = 0; i < int'(window); i++) begin
      bit [SeqWidth-1:0] s;
      s = expected + SeqWidth'(i);
      if (nak_state[slot(s)] == NakPending && !held(s)) begin
        if (!timer_running()) timer_start = now;
        if (i == 0) repeat_start = now;
        nak_state[slot(s)] = NakSent;
        kind = NakSelective;
        offset = NakOffsetWidth'(i);
        selective_naks++;
        return;
      end
    end
  endfunction

  function bit timer_running();
    if (go_back_sent) return 1;
    for (int i = 0; i < Slots; i++) if (nak_state[i] == NakSent) return 1;
    return 0;
  endfunction

  function void check_timer(longint unsigned now, int unsigned timeout);
    if (!timer_running() || now - timer_start <= longint'(timeout)) return;
    timer_expiries++;
    timer_start = now;
    if (go_back) go_back_pending = 1;
    else enter_go_back();
  endfunction

  // Repeat timer: not in go-back-N, NAK of E sent and not repeated, E unchanged; 0 is off
  function void check_repeat(longint unsigned now, int unsigned repeat_time);
    if (repeat_time == 0 || go_back || repeated || repeat_pending) return;
    if (nak_state[slot(expected)] != NakSent || held(expected)) return;
    if (now - repeat_start > longint'(repeat_time)) repeat_pending = 1;
  endfunction
endclass
