-- Ikaite-RC transmit replay pipeline, cycle by cycle, 3-bit sequence numbers

const
  SEQ_SIZE: 8;
  ID_SIZE: 16;
  TX_WINDOW: 4;
  HOLD_DEPTH: 2;
  ROWS: 2;
  PACKER_PHASES: 4;

  -- partner control flit choices per cycle
  CONTROL_NONE: 0;
  CONTROL_ACK: 1;
  CONTROL_GO_BACK: 2;
  CONTROL_SELECTIVE_FIRST: 3;
  CONTROL_SELECTIVE_LAST: 4;
  CONTROL_REPEAT: 5;
  CONTROL_LAST: 5;

type
  seq_t: 0..SEQ_SIZE-1;
  id_t: 0..ID_SIZE-1;
  slot_t: 0..TX_WINDOW-1;
  row_t: 0..ROWS-1;
  beat_t: 0..PACKER_PHASES-1;
  count_t: 0..SEQ_SIZE;
  wide_t: 0..ID_SIZE;
  offset_t: 0..HOLD_DEPTH-1;
  phase_t: 0..PACKER_PHASES-1;
  control_t: CONTROL_NONE..CONTROL_LAST;

  nak_kind_t: enum { NAK_SELECTIVE, NAK_GO_BACK, NAK_REPEAT };
  slot_kind_t: enum { SLOT_NOP, SLOT_NEW, SLOT_RESEND };

var
  -- sequence state, registered
  tx_oldest: id_t;
  tx_next: id_t;

  -- tables per replay slot
  naked: array [slot_t] of boolean;
  requested: array [slot_t] of boolean;
  replay_row: array [slot_t] of array [row_t] of id_t;

  -- The requests as the message rules keep them, with the go-back clear in
  -- the cycle of the restart. A checking aid only.
  owed: array [slot_t] of boolean;

  -- partner control capture
  control_valid: boolean;
  control_ack: seq_t;
  control_nak_valid: boolean;
  control_nak_kind: nak_kind_t;
  control_nak_offset: offset_t;

  -- NAK stage, one cycle behind the ack
  nak_valid: boolean;
  nak_kind: nak_kind_t;
  nak_sequence: seq_t;

  -- go-back clear, one cycle behind the restart
  clear_valid: boolean;
  clear_from: seq_t;

  -- resend pick, found a cycle ahead
  pick_valid: boolean;
  pick: seq_t;

  -- go-back-N pointer
  go_back_active: boolean;
  go_back_pointer: id_t;

  -- resend reader
  flit_active: boolean;
  active_flit: id_t;
  active_beat: beat_t;

  -- packer
  packer_phase: phase_t;
  slot_kind: slot_kind_t;
  write_flit: id_t;

  -- partner receiver at message level, window [E, E + 2)
  rx_expected: id_t;
  rx_held_next: boolean;
  rx_revealed: count_t;
  rx_go_back: boolean;

-- sequence helpers

function seq_of(id: id_t): seq_t;
begin
  return id % SEQ_SIZE;
end;

function slot_of(id: id_t): slot_t;
begin
  return id % TX_WINDOW;
end;

function seq_distance(origin: seq_t; target: seq_t): seq_t;
begin
  return (target + SEQ_SIZE - origin) % SEQ_SIZE;
end;

function id_distance(origin: id_t; target: id_t): id_t;
begin
  return (target + ID_SIZE - origin) % ID_SIZE;
end;

function id_add(id: id_t; step: wide_t): id_t;
begin
  return (id + step) % ID_SIZE;
end;

function in_window(id: id_t): boolean;
begin
  return id_distance(tx_oldest, id) < id_distance(tx_oldest, tx_next);
end;

-- partner receiver

procedure rx_advance();
begin
  rx_expected := id_add(rx_expected, 1);
  if rx_revealed > 0 then
    rx_revealed := rx_revealed - 1;
  endif;
  if rx_held_next then
    rx_held_next := false;
    rx_expected := id_add(rx_expected, 1);
    if rx_revealed > 0 then
      rx_revealed := rx_revealed - 1;
    endif;
  endif;
end;

procedure rx_take_payload(seq: seq_t; data: id_t);
var
  ahead: seq_t;
begin
  ahead := seq_distance(seq_of(rx_expected), seq);

  -- older than E, a duplicate
  if ahead >= SEQ_SIZE / 2 then
    assert data = id_add(rx_expected, ID_SIZE - (SEQ_SIZE - ahead)) "aliased duplicate";
    return;
  endif;

  assert data = id_add(rx_expected, ahead) "aliased sequence";
  if rx_revealed < ahead + 1 then
    rx_revealed := ahead + 1;
  endif;

  if rx_go_back then
    if ahead = 0 then
      rx_go_back := false;
      rx_advance();
    endif;
  elsif ahead >= HOLD_DEPTH then
    rx_go_back := true;
    rx_held_next := false;
  elsif ahead = 0 then
    rx_advance();
  else
    rx_held_next := true;
  endif;
end;

procedure rx_take_nop(next: seq_t);
var
  ahead: seq_t;
begin
  ahead := seq_distance(seq_of(rx_expected), next);
  assert ahead <= TX_WINDOW "unexpected NOP sequence";
  if rx_revealed < ahead then
    rx_revealed := ahead;
  endif;
end;

-- Rotate every number so that A is 0. The pipeline is invariant under that
-- rotation, and it divides the states by 16.
procedure normalize();
var
  shift: id_t;
  seq_shift: seq_t;
  slot_shift: slot_t;
  naked_rotated: array [slot_t] of boolean;
  requested_rotated: array [slot_t] of boolean;
  owed_rotated: array [slot_t] of boolean;
  row_rotated: array [slot_t] of array [row_t] of id_t;
  target: slot_t;
begin
  shift := tx_oldest;
  if shift = 0 then
    return;
  endif;
  seq_shift := seq_of(shift);
  slot_shift := slot_of(shift);

  tx_oldest := 0;
  tx_next := id_distance(shift, tx_next);
  rx_expected := id_distance(shift, rx_expected);

  undefine row_rotated;
  for slot: slot_t do
    target := (slot + TX_WINDOW - slot_shift) % TX_WINDOW;
    naked_rotated[target] := naked[slot];
    requested_rotated[target] := requested[slot];
    owed_rotated[target] := owed[slot];
    for row: row_t do
      if !isundefined(replay_row[slot][row]) then
        row_rotated[target][row] := id_distance(shift, replay_row[slot][row]);
      endif;
    endfor;
  endfor;
  naked := naked_rotated;
  requested := requested_rotated;
  owed := owed_rotated;
  replay_row := row_rotated;

  if control_valid then
    control_ack := seq_distance(seq_shift, control_ack);
  endif;
  if nak_valid then
    nak_sequence := seq_distance(seq_shift, nak_sequence);
  endif;
  if clear_valid then
    clear_from := seq_distance(seq_shift, clear_from);
  endif;
  if pick_valid then
    pick := seq_distance(seq_shift, pick);
  endif;
  if go_back_active then
    go_back_pointer := id_distance(shift, go_back_pointer);
  endif;
  if flit_active then
    active_flit := id_distance(shift, active_flit);
  endif;
  if !isundefined(write_flit) then
    write_flit := id_distance(shift, write_flit);
  endif;
end;

startstate
begin
  tx_oldest := 0;
  tx_next := 0;
  for slot: slot_t do
    naked[slot] := false;
    requested[slot] := false;
    owed[slot] := false;
  endfor;
  undefine replay_row;

  control_valid := false;
  undefine control_ack;
  undefine control_nak_valid;
  undefine control_nak_kind;
  undefine control_nak_offset;
  nak_valid := false;
  undefine nak_kind;
  undefine nak_sequence;
  clear_valid := false;
  undefine clear_from;
  pick_valid := false;
  undefine pick;
  go_back_active := false;
  undefine go_back_pointer;

  flit_active := false;
  undefine active_flit;
  undefine active_beat;

  packer_phase := 0;
  slot_kind := SLOT_NOP;
  undefine write_flit;

  rx_expected := 0;
  rx_held_next := false;
  rx_revealed := 0;
  rx_go_back := false;
end;

-- One rule is one clock cycle. The partner chooses whether a control flit is
-- captured in this cycle and what it carries, whether the ack timer expires,
-- whether a TLP region is ready at the slot start and whether the flit that
-- ends in this cycle is lost.
ruleset control: control_t; timer: boolean; region_ready: boolean; lose: boolean do
rule "cycle"
  (control = CONTROL_NONE | !control_valid)
  & (control != CONTROL_GO_BACK | rx_go_back | rx_revealed > 0)
  & (control < CONTROL_SELECTIVE_FIRST
     | (control = CONTROL_REPEAT & !rx_go_back & rx_revealed > 0)
     | (control <= CONTROL_SELECTIVE_LAST
        & !rx_go_back
        & control - CONTROL_SELECTIVE_FIRST < rx_revealed
        & (control = CONTROL_SELECTIVE_FIRST | !rx_held_next)))
  & (!timer | tx_oldest != tx_next)
  & (!region_ready | packer_phase = 0)
  & (!lose | packer_phase = PACKER_PHASES - 1)
==>
var
  oldest: id_t;
  next: id_t;
  unacked: count_t;
  naked_registered: array [slot_t] of boolean;
  requested_registered: array [slot_t] of boolean;

  ack_step: seq_t;
  ack_take: boolean;
  oldest_after_ack: id_t;

  nak_live: boolean;
  nak_flit: id_t;
  nak_go_back: boolean;
  nak_queue: boolean;

  timer_expired: boolean;
  restart: boolean;
  restart_flit: id_t;

  pick_live: boolean;
  pick_flit: id_t;
  candidate_valid: boolean;
  candidate: id_t;

  resend_ready: boolean;
  resend_accept: boolean;
  row_done: boolean;
  flit_done: boolean;
  resend_start: boolean;
  new_flit_sent: boolean;
  written_row: row_t;
  written_slot: slot_t;
  read_slot: slot_t;

  pointer_base: id_t;
  active_base: boolean;
  found: boolean;
  offset_found: count_t;
  cleared: boolean;
  wire_ack: seq_t;
begin
  -- registered values seen by every stage
  oldest := tx_oldest;
  next := tx_next;
  unacked := id_distance(oldest, next);
  naked_registered := naked;
  requested_registered := requested;
  undefine written_row;
  undefine written_slot;
  undefine read_slot;

  -- The partner makes its control flit from its state at the start of the
  -- cycle. Sending a go-back-N NAK puts it into go-back-N.
  wire_ack := seq_of(id_add(rx_expected, ID_SIZE - 1));
  if control = CONTROL_GO_BACK then
    rx_go_back := true;
    rx_held_next := false;
  endif;

  -- ack stage
  ack_take := false;
  oldest_after_ack := oldest;
  if control_valid then
    ack_step := seq_distance(seq_of(oldest), (control_ack + 1) % SEQ_SIZE);
    if ack_step >= 1 & ack_step <= unacked then
      ack_take := true;
      oldest_after_ack := id_add(oldest, ack_step);
    else
      assert ack_step = 0 "unexpected ack";
    endif;
  endif;

  -- NAK stage, sees the A its own ack left
  nak_live := false;
  nak_go_back := false;
  nak_queue := false;
  if nak_valid then
    nak_live := seq_distance(seq_of(oldest), nak_sequence) < unacked;
    assert nak_live "unexpected NAK";
    nak_flit := id_add(oldest, seq_distance(seq_of(oldest), nak_sequence));
    -- A repeat never goes back, and with the NAKed flag set it is dropped
    nak_go_back := nak_kind = NAK_GO_BACK
                   | (nak_kind = NAK_SELECTIVE & naked_registered[slot_of(nak_flit)]);
    nak_queue := !nak_go_back
                 & (nak_kind = NAK_SELECTIVE | !naked_registered[slot_of(nak_flit)]);
  endif;

  -- The ack timer goes back from A, also over a go-back NAK in the same cycle.
  timer_expired := timer & !ack_take;
  restart := nak_go_back | timer_expired;
  if timer_expired then
    restart_flit := oldest;
  elsif nak_go_back then
    restart_flit := nak_flit;
  endif;

  -- resend pick, checked again against this cycle's tables
  pick_live := false;
  if pick_valid & !clear_valid then
    pick_flit := id_add(oldest, seq_distance(seq_of(oldest), pick));
    pick_live := requested_registered[slot_of(pick_flit)]
                 & seq_distance(seq_of(oldest), pick) < unacked;
  endif;
  candidate_valid := pick_live | go_back_active;
  if pick_live then
    candidate := pick_flit;
  elsif go_back_active then
    candidate := go_back_pointer;
  endif;

  -- packer slot choice and the beats it takes
  if packer_phase = 0 then
    if flit_active then
      assert active_beat = 0 "resend offered mid-flit at a slot start";
      slot_kind := SLOT_RESEND;
    elsif region_ready & unacked < TX_WINDOW then
      slot_kind := SLOT_NEW;
    else
      slot_kind := SLOT_NOP;
    endif;
  endif;
  resend_ready := slot_kind = SLOT_RESEND;
  resend_accept := flit_active & resend_ready;
  if resend_accept then
    assert active_beat = packer_phase "resend beat out of step";
  endif;
  row_done := resend_accept & active_beat = 1;
  flit_done := resend_accept & active_beat = PACKER_PHASES - 1;
  resend_start := candidate_valid & (!flit_active | flit_done);

  -- new flit writes, beat 0 to 3 from the cycle after the slot start
  new_flit_sent := false;
  if slot_kind = SLOT_NEW & packer_phase = 1 then
    write_flit := next;
    new_flit_sent := true;
  endif;
  if !isundefined(write_flit) & (packer_phase = 2 | packer_phase = 0) then
    written_slot := slot_of(write_flit);
    written_row := (packer_phase = 2) ? 0 : 1;
    if flit_active then
      assert slot_of(active_flit) != written_slot | active_flit = write_flit
        "replay slot overwritten while resent";
    endif;
    assert isundefined(replay_row[written_slot][written_row])
           | replay_row[written_slot][written_row] = write_flit
      "replay slot overwritten before its ack";
    replay_row[written_slot][written_row] := write_flit;
  endif;

  -- replay buffer reads, row 0 at the start and row 1 after two beats
  if resend_start then
    read_slot := slot_of(candidate);
    assert isundefined(written_slot) | read_slot != written_slot | written_row != 0
      "replay row read while written";
    assert !isundefined(replay_row[read_slot][0]) "resend read an unwritten row";
    assert replay_row[read_slot][0] = candidate "resend read another flit";
  elsif row_done then
    read_slot := slot_of(active_flit);
    assert isundefined(written_slot) | read_slot != written_slot | written_row != 1
      "replay row read while written";
    assert !isundefined(replay_row[read_slot][1]) "resend read an unwritten row";
    assert replay_row[read_slot][1] = active_flit "resend read another flit";
  endif;

  -- the flit that ends in this cycle reaches the partner or is lost
  if packer_phase = PACKER_PHASES - 1 & !lose then
    switch slot_kind
    case SLOT_NOP:
      rx_take_nop(seq_of(next));
    case SLOT_NEW:
      rx_take_payload(seq_of(write_flit), write_flit);
    case SLOT_RESEND:
      rx_take_payload(seq_of(active_flit), active_flit);
    endswitch;
  endif;
  if packer_phase = 0 then
    undefine write_flit;
  endif;

  -- resend reader
  if resend_start then
    flit_active := true;
    active_flit := candidate;
    active_beat := 0;
  elsif flit_done then
    flit_active := false;
    undefine active_flit;
    undefine active_beat;
  elsif resend_accept then
    active_beat := active_beat + 1;
  endif;

  -- go-back-N pointer
  active_base := go_back_active;
  if go_back_active then
    pointer_base := go_back_pointer;
  else
    undefine pointer_base;
  endif;
  if restart then
    pointer_base := restart_flit;
    active_base := true;
  elsif resend_start & !pick_live then
    pointer_base := id_add(go_back_pointer, 1);
    active_base := pointer_base != next;
  endif;
  if active_base & ack_take
     & id_distance(oldest, pointer_base) < id_distance(oldest, oldest_after_ack) then
    active_base := oldest_after_ack != next;
    pointer_base := oldest_after_ack;
  endif;
  go_back_active := active_base;
  if go_back_active then
    go_back_pointer := pointer_base;
  else
    undefine go_back_pointer;
  endif;

  -- NAKed flags and resend requests
  for offset: count_t do
    if offset < SEQ_SIZE / 2 then
      cleared := false;
      -- acked slots
      if offset < id_distance(oldest, oldest_after_ack) then
        cleared := true;
      endif;
      -- go-back clear from the restart of the last cycle
      if clear_valid & offset < unacked
         & seq_distance(clear_from, seq_of(id_add(oldest, offset)))
           < seq_distance(clear_from, seq_of(next)) then
        cleared := true;
      endif;
      if cleared then
        naked[slot_of(id_add(oldest, offset))] := false;
        requested[slot_of(id_add(oldest, offset))] := false;
      endif;
    endif;
  endfor;
  if resend_start & pick_live then
    requested[slot_of(pick_flit)] := false;
  endif;
  if nak_queue then
    naked[slot_of(nak_flit)] := true;
    requested[slot_of(nak_flit)] := true;
  endif;

  -- message-level requests
  if resend_start & pick_live then
    assert owed[slot_of(pick_flit)] "resend of a request that a go-back has cleared";
    owed[slot_of(pick_flit)] := false;
  endif;
  if nak_queue then
    owed[slot_of(nak_flit)] := true;
  endif;
  for offset: count_t do
    if offset < SEQ_SIZE / 2 then
      if offset < id_distance(oldest, oldest_after_ack)
         | (restart & offset >= id_distance(oldest, restart_flit) & offset < unacked) then
        owed[slot_of(id_add(oldest, offset))] := false;
      endif;
    endif;
  endfor;

  -- next pick, from the registered tables and A
  found := false;
  for offset: count_t do
    if !found & offset < unacked then
      if requested_registered[slot_of(id_add(oldest, offset))] then
        found := true;
        offset_found := offset;
      endif;
    endif;
  endfor;
  pick_valid := found;
  if found then
    pick := seq_of(id_add(oldest, offset_found));
  else
    undefine pick;
  endif;

  clear_valid := restart;
  if restart then
    clear_from := seq_of(restart_flit);
  else
    undefine clear_from;
  endif;

  -- NAK stage register
  nak_valid := control_valid & control_nak_valid;
  if nak_valid then
    nak_kind := control_nak_kind;
    nak_sequence := (control_ack + 1 + control_nak_offset) % SEQ_SIZE;
  else
    undefine nak_kind;
    undefine nak_sequence;
  endif;

  -- capture register
  control_valid := control != CONTROL_NONE;
  if control_valid then
    control_ack := wire_ack;
    control_nak_valid := control != CONTROL_ACK;
  else
    undefine control_ack;
    undefine control_nak_valid;
  endif;
  undefine control_nak_kind;
  undefine control_nak_offset;
  if control = CONTROL_GO_BACK then
    control_nak_kind := NAK_GO_BACK;
    control_nak_offset := 0;
  elsif control = CONTROL_REPEAT then
    control_nak_kind := NAK_REPEAT;
    control_nak_offset := 0;
  elsif control >= CONTROL_SELECTIVE_FIRST then
    control_nak_kind := NAK_SELECTIVE;
    control_nak_offset := control - CONTROL_SELECTIVE_FIRST;
  endif;

  -- sequence update
  tx_oldest := oldest_after_ack;
  if new_flit_sent then
    tx_next := id_add(next, 1);
  endif;

  -- Rows of a freed slot are undefined, unless a resend of an acked flit is
  -- still reading them.
  for slot: slot_t do
    if !exists offset: count_t do
         offset < id_distance(tx_oldest, tx_next)
         & slot_of(id_add(tx_oldest, offset)) = slot
       endexists
       & !(flit_active & slot_of(active_flit) = slot)
       & !(!isundefined(write_flit) & slot_of(write_flit) = slot) then
      undefine replay_row[slot];
    endif;
  endfor;

  packer_phase := (packer_phase + 1) % PACKER_PHASES;
  normalize();
end;
end;

-- properties

invariant "transmitter window"
  id_distance(tx_oldest, tx_next) <= TX_WINDOW;

invariant "receiver between A and S"
  id_distance(tx_oldest, rx_expected) <= id_distance(tx_oldest, tx_next);

invariant "flags only on unacked slots"
  forall slot: slot_t do
    (!naked[slot] & !requested[slot])
    | exists offset: count_t do
        offset < id_distance(tx_oldest, tx_next)
        & slot_of(id_add(tx_oldest, offset)) = slot
      endexists
  endforall;

invariant "request only with its NAKed flag"
  forall slot: slot_t do
    !requested[slot] | naked[slot]
  endforall;

invariant "requests as the message rules keep them"
  clear_valid
  | forall slot: slot_t do
      requested[slot] = owed[slot]
    endforall;

invariant "pointer in window"
  !go_back_active | in_window(go_back_pointer);

invariant "unacked rows hold their own flit"
  forall offset: count_t do
    offset >= id_distance(tx_oldest, tx_next)
    | forall row: row_t do
        isundefined(replay_row[slot_of(id_add(tx_oldest, offset))][row])
        | replay_row[slot_of(id_add(tx_oldest, offset))][row] = id_add(tx_oldest, offset)
      endforall
  endforall;

liveness "transmitter drains"
  tx_oldest = tx_next & rx_expected = tx_next & !flit_active & !go_back_active
  & !rx_go_back;
