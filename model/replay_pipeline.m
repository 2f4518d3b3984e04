-- Ikaite-RC receive replay pipeline, cycle by cycle, 3-bit sequence numbers

const
  SEQ_SIZE: 8;
  ID_SIZE: 16;
  TX_WINDOW: 4;
  HOLD_DEPTH: 4;
  HALVES: 2;
  PACKER_PHASES: 4;

  -- incoming flit choices per cycle
  INPUT_NONE: 0;
  INPUT_PAYLOAD_FIRST: 1;
  INPUT_PAYLOAD_LAST: 6;
  INPUT_NOP_FIRST: 7;
  INPUT_NOP_LAST: 11;
  OLDEST_DUPLICATE: 2;

type
  seq_t: 0..SEQ_SIZE-1;
  id_t: 0..ID_SIZE-1;
  slot_t: 0..HOLD_DEPTH-1;
  half_t: 0..HALVES-1;
  count_t: 0..SEQ_SIZE;
  wide_t: 0..ID_SIZE;
  phase_t: 0..PACKER_PHASES-1;
  input_t: INPUT_NONE..INPUT_NOP_LAST;

  nak_state_t: enum { NAK_IDLE, NAK_PENDING, NAK_SENT };

var
  -- sequence state, registered
  rx_expected: id_t;
  rx_unread: id_t;
  rx_go_back: boolean;
  rx_go_back_nak: nak_state_t;

  -- tables
  hold_valid: array [slot_t] of boolean;
  hold_word: array [slot_t] of array [half_t] of id_t;
  nak_table: array [slot_t] of nak_state_t;
  naked_since_write: array [slot_t] of boolean;

  -- second beat of the flit being written
  beat_slot: slot_t;
  beat_data: id_t;

  -- unpacker reads half 1 next
  unpack_second: boolean;

  -- repeat of E's NAK, once per E
  rx_repeat: nak_state_t;

  -- packer side
  packer_phase: phase_t;
  nak_select: id_t;
  repeat_select: boolean;

-- sequence helpers

function id_distance(origin: id_t; target: id_t): id_t;
begin
  return (target + ID_SIZE - origin) % ID_SIZE;
end;

function id_add(id: id_t; step: wide_t): id_t;
begin
  return (id + step) % ID_SIZE;
end;

function slot_of(id: id_t): slot_t;
begin
  return id % HOLD_DEPTH;
end;

procedure enter_go_back(expected: id_t; unread: id_t);
begin
  for offset: count_t do
    if offset < id_distance(expected, id_add(unread, HOLD_DEPTH)) then
      hold_valid[slot_of(id_add(expected, offset))] := false;
      undefine hold_word[slot_of(id_add(expected, offset))];
    endif;
  endfor;
  rx_go_back := true;
  rx_go_back_nak := NAK_PENDING;
  rx_repeat := NAK_IDLE;
end;

procedure mark_missing(expected: id_t; unread: id_t; limit: count_t);
var
  slot: slot_t;
begin
  for offset: count_t do
    if offset < limit & offset < id_distance(expected, id_add(unread, HOLD_DEPTH)) then
      slot := slot_of(id_add(expected, offset));
      if !hold_valid[slot] & nak_table[slot] = NAK_IDLE then
        nak_table[slot] := NAK_PENDING;
      endif;
    endif;
  endfor;
end;

-- Rotate every number so that U is 0. The pipeline is invariant under that
-- rotation, and it divides the states by 16.
procedure normalize();
var
  shift: id_t;
  valid: array [slot_t] of boolean;
  word: array [slot_t] of array [half_t] of id_t;
  nak: array [slot_t] of nak_state_t;
  naked: array [slot_t] of boolean;
  target: slot_t;
begin
  shift := rx_unread;
  if shift != 0 then
    rx_unread := 0;
    rx_expected := id_distance(shift, rx_expected);
    undefine word;
    for slot: slot_t do
      target := (slot + HOLD_DEPTH - shift % HOLD_DEPTH) % HOLD_DEPTH;
      valid[target] := hold_valid[slot];
      nak[target] := nak_table[slot];
      naked[target] := naked_since_write[slot];
      for half: half_t do
        if !isundefined(hold_word[slot][half]) then
          word[target][half] := id_distance(shift, hold_word[slot][half]);
        endif;
      endfor;
    endfor;
    hold_valid := valid;
    hold_word := word;
    nak_table := nak;
    naked_since_write := naked;
    if !isundefined(beat_slot) then
      beat_slot := (beat_slot + HOLD_DEPTH - shift % HOLD_DEPTH) % HOLD_DEPTH;
      beat_data := id_distance(shift, beat_data);
    endif;
    if !isundefined(nak_select) then
      nak_select := id_distance(shift, nak_select);
    endif;
  endif;
end;

startstate
begin
  rx_expected := 0;
  rx_unread := 0;
  rx_go_back := false;
  undefine rx_go_back_nak;
  for slot: slot_t do
    hold_valid[slot] := false;
    nak_table[slot] := NAK_IDLE;
    naked_since_write[slot] := false;
  endfor;
  undefine hold_word;
  undefine beat_slot;
  undefine beat_data;
  unpack_second := false;
  packer_phase := 0;
  undefine nak_select;
  rx_repeat := NAK_IDLE;
  repeat_select := false;
end;

-- One rule is one clock cycle. The partner chooses the flit that starts in
-- this cycle and whether the NAK timer and the NAK repeat timer expire.
ruleset input: input_t; timer: boolean; repeat: boolean do
rule "cycle"
  (input = INPUT_NONE | isundefined(beat_slot))
  & (!timer
     | (rx_go_back & rx_go_back_nak = NAK_SENT)
     | (!rx_go_back & exists slot: slot_t do nak_table[slot] = NAK_SENT endexists))
  & (!repeat
     | (!rx_go_back & rx_repeat = NAK_IDLE & rx_expected != id_add(rx_unread, HOLD_DEPTH)
        & nak_table[slot_of(rx_expected)] = NAK_SENT))
==>
var
  expected: id_t;
  unread: id_t;
  window: count_t;
  ahead: count_t;
  slot: slot_t;
  written: slot_t;
  selected: id_t;
  found: boolean;
  nak_registered: array [slot_t] of nak_state_t;
  repeat_registered: nak_state_t;
begin
  -- registered values seen by every stage
  expected := rx_expected;
  nak_registered := nak_table;
  repeat_registered := rx_repeat;
  unread := rx_unread;
  window := id_distance(expected, id_add(unread, HOLD_DEPTH));
  undefine written;

  -- unpacker
  slot := slot_of(unread);
  if unpack_second then
    assert !isundefined(hold_word[slot][1]) "unpacker read an unwritten half";
    assert hold_word[slot][1] = unread "unpacker read another flit";
    hold_valid[slot] := false;
    undefine hold_word[slot];
    rx_unread := id_add(unread, 1);
    unpack_second := false;
  elsif unread != expected then
    assert !isundefined(hold_word[slot][0]) "unpacker read an unwritten half";
    assert hold_word[slot][0] = unread "unpacker read another flit";
    unpack_second := true;
  endif;

  -- A go-back between the two beats has freed the slot. The second half
  -- then lands in a free slot, which its next owner rewrites in full.
  if !isundefined(beat_slot) then
    if hold_valid[beat_slot] then
      assert isundefined(hold_word[beat_slot][1]) "hold word overwritten while unread";
      hold_word[beat_slot][1] := beat_data;
    endif;
    undefine beat_slot;
    undefine beat_data;
  endif;

  -- sequence check and first beat write
  if input >= INPUT_PAYLOAD_FIRST & input <= INPUT_PAYLOAD_LAST then
    ahead := (input - INPUT_PAYLOAD_FIRST + SEQ_SIZE - OLDEST_DUPLICATE) % SEQ_SIZE;
    if ahead < TX_WINDOW then
      slot := slot_of(id_add(expected, ahead));
      if rx_go_back then
        if ahead = 0 then
          if window > 0 then
            written := slot;
            rx_go_back := false;
            undefine rx_go_back_nak;
          else
            rx_go_back_nak := NAK_PENDING;
          endif;
        endif;
      elsif ahead >= window then
        enter_go_back(expected, unread);
      elsif !hold_valid[slot] then
        written := slot;
        mark_missing(expected, unread, ahead);
      endif;
      if !isundefined(written) then
        assert isundefined(hold_word[written][0]) "hold word overwritten while unread";
        hold_valid[written] := true;
        hold_word[written][0] := id_add(expected, ahead);
        beat_slot := written;
        beat_data := id_add(expected, ahead);
        nak_table[written] := NAK_IDLE;
        naked_since_write[written] := false;
      endif;
    endif;
  elsif input >= INPUT_NOP_FIRST then
    if !rx_go_back then
      mark_missing(expected, unread, input - INPUT_NOP_FIRST);
    endif;
  endif;

  -- E passes every valid slot in the window
  while id_distance(rx_expected, id_add(rx_unread, HOLD_DEPTH)) > 0
        & hold_valid[slot_of(rx_expected)]
        & id_distance(rx_unread, rx_expected) < HOLD_DEPTH do
    rx_expected := id_add(rx_expected, 1);
    rx_repeat := NAK_IDLE;
  endwhile;

  -- NAK repeat timer, for the E of the start of the cycle
  if repeat & rx_expected = expected & !rx_go_back then
    rx_repeat := NAK_PENDING;
  endif;

  -- NAK timer
  if timer then
    if rx_go_back then
      rx_go_back_nak := NAK_PENDING;
    else
      enter_go_back(rx_expected, rx_unread);
    endif;
  endif;

  -- The packer selects the oldest pending NAK one cycle before the flit
  -- boundary and samples the ack and the NAK at the boundary. A selected
  -- NAK whose sequence is no longer pending is dropped there.
  -- A pending repeat is for E, the oldest hole, and is selected first.
  if packer_phase = PACKER_PHASES - 1 then
    found := false;
    undefine nak_select;
    repeat_select := false;
    if !rx_go_back & repeat_registered = NAK_PENDING then
      nak_select := expected;
      repeat_select := true;
      found := true;
    endif;
    for offset: count_t do
      if !found & offset < window then
        if nak_registered[slot_of(id_add(expected, offset))] = NAK_PENDING then
          nak_select := id_add(expected, offset);
          found := true;
        endif;
      endif;
    endfor;
  elsif packer_phase = 0 then
    if rx_go_back & rx_go_back_nak = NAK_PENDING then
      rx_go_back_nak := NAK_SENT;
    elsif !rx_go_back & repeat_select then
      -- The repeat is sent only while its E is still missing and unchanged
      if nak_select = expected & repeat_registered = NAK_PENDING
         & rx_repeat = NAK_PENDING
         & (isundefined(written) | written != slot_of(expected)) then
        assert !hold_valid[slot_of(expected)] "repeat of a held flit";
        assert nak_registered[slot_of(expected)] = NAK_SENT "repeat before the first NAK";
        rx_repeat := NAK_SENT;
      endif;
    elsif !rx_go_back & !isundefined(nak_select) then
      selected := nak_select;
      if id_distance(expected, selected) < window
         & nak_registered[slot_of(selected)] = NAK_PENDING
         & (isundefined(written) | written != slot_of(selected)) then
        assert id_distance(expected, selected) < HOLD_DEPTH "NAK offset out of range";
        assert !naked_since_write[slot_of(selected)] "missing flit NAKed twice";
        nak_table[slot_of(selected)] := NAK_SENT;
        naked_since_write[slot_of(selected)] := true;
      endif;
    endif;
    undefine nak_select;
    repeat_select := false;
  endif;
  packer_phase := (packer_phase + 1) % PACKER_PHASES;

  normalize();
end;
end;

-- properties

invariant "unpacker behind E"
  id_distance(rx_unread, rx_expected) <= HOLD_DEPTH;

invariant "accepted slots valid"
  forall offset: count_t do
    offset >= id_distance(rx_unread, rx_expected)
    | hold_valid[slot_of(id_add(rx_unread, offset))]
  endforall;

invariant "one owner per hold slot"
  forall slot: slot_t do
    forall half: half_t do
      isundefined(hold_word[slot][half])
      | (id_distance(rx_unread, hold_word[slot][half]) < HOLD_DEPTH
         & slot_of(hold_word[slot][half]) = slot)
    endforall
  endforall;

invariant "valid slot has no NAK"
  forall slot: slot_t do
    !hold_valid[slot] | nak_table[slot] = NAK_IDLE
  endforall;

invariant "repeat only for a missing E with its NAK sent"
  rx_go_back | rx_repeat = NAK_IDLE
  | (!hold_valid[slot_of(rx_expected)] & nak_table[slot_of(rx_expected)] = NAK_SENT);

liveness "pipeline drains"
  rx_unread = rx_expected & !rx_go_back & isundefined(beat_slot) & !unpack_second;
