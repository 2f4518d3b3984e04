-- Ikaite-RC selective replay, message level, 3-bit sequence numbers

const
  SEQ_SIZE: 8;
  ID_SIZE: 16;
  TX_WINDOW: 4;
  HOLD_DEPTH: 2;
  CHANNEL_DEPTH: 2;

type
  seq_t: 0..SEQ_SIZE-1;
  id_t: 0..ID_SIZE-1;
  slot_t: 0..HOLD_DEPTH-1;
  count_t: 0..SEQ_SIZE;
  wide_t: 0..ID_SIZE;
  offset_t: 0..HOLD_DEPTH-1;
  channel_index_t: 0..CHANNEL_DEPTH-1;
  channel_count_t: 0..CHANNEL_DEPTH;

  flit_kind_t: enum { NOP, PAYLOAD };
  nak_kind_t: enum { NAK_NONE, NAK_SELECTIVE, NAK_GO_BACK, NAK_REPEAT };
  nak_state_t: enum { NAK_IDLE, NAK_PENDING, NAK_SENT };

  -- The data field is the absolute flit number modulo 16. It is a checking
  -- aid only and never steers the protocol.
  data_flit_t: record
    kind: flit_kind_t;
    seq: seq_t;
    data: id_t;
  end;

  control_flit_t: record
    ack: seq_t;
    nak: nak_kind_t;
    offset: offset_t;
  end;

var
  -- transmitter
  tx_oldest: id_t;
  tx_next: id_t;
  tx_resend: id_t;
  tx_request: array [seq_t] of boolean;
  tx_naked: array [seq_t] of boolean;

  -- receiver
  rx_expected: id_t;
  rx_unread: id_t;
  rx_slot: array [slot_t] of id_t;
  rx_nak: array [slot_t] of nak_state_t;
  rx_go_back: boolean;
  rx_go_back_nak: nak_state_t;
  rx_naked_since_write: array [slot_t] of boolean;
  -- The repeat of E's selective NAK, once per E
  rx_repeat: nak_state_t;

  -- channels
  forward: array [channel_index_t] of data_flit_t;
  forward_count: channel_count_t;
  backward: array [channel_index_t] of control_flit_t;
  backward_count: channel_count_t;

-- sequence helpers

function seq_of(id: id_t): seq_t;
begin
  return id % SEQ_SIZE;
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

function tx_unacked(): count_t;
begin
  return id_distance(tx_oldest, tx_next);
end;

-- Offset of a wire sequence from A, and whether it lies in [A, S).
function tx_offset(seq: seq_t): seq_t;
begin
  return seq_distance(seq_of(tx_oldest), seq);
end;

function rx_window(): count_t;
begin
  return id_distance(rx_expected, id_add(rx_unread, HOLD_DEPTH));
end;

function slot_of_offset(offset: count_t): slot_t;
begin
  return id_add(rx_expected, offset) % HOLD_DEPTH;
end;

function tx_requested(): boolean;
begin
  return exists seq: seq_t do tx_request[seq] endexists;
end;

-- channel operations

procedure forward_push(kind: flit_kind_t; seq: seq_t; data: id_t);
begin
  forward[forward_count].kind := kind;
  forward[forward_count].seq := seq;
  if kind = PAYLOAD then
    forward[forward_count].data := data;
  else
    undefine forward[forward_count].data;
  endif;
  forward_count := forward_count + 1;
end;

procedure forward_pop();
begin
  for i: channel_index_t do
    if i + 1 < forward_count then
      forward[i] := forward[i + 1];
    endif;
  endfor;
  undefine forward[forward_count - 1];
  forward_count := forward_count - 1;
end;

procedure backward_pop();
begin
  for i: channel_index_t do
    if i + 1 < backward_count then
      backward[i] := backward[i + 1];
    endif;
  endfor;
  undefine backward[backward_count - 1];
  backward_count := backward_count - 1;
end;

-- transmitter

-- A go-back resends x..S-1, so their NAK flags and requests are cleared. A
-- NOP that was in flight before the go-back can then NAK one of them again
-- without forcing a second go-back.
procedure tx_go_back(seq: seq_t);
begin
  for offset: count_t do
    if offset >= tx_offset(seq) & offset < tx_unacked() then
      tx_naked[seq_of(id_add(tx_oldest, offset))] := false;
      tx_request[seq_of(id_add(tx_oldest, offset))] := false;
    endif;
  endfor;
  tx_resend := id_add(tx_oldest, tx_offset(seq));
end;

procedure tx_take_control(flit: control_flit_t);
var
  step: seq_t;
  naked: seq_t;
begin
  -- ack window check
  step := seq_distance(seq_of(tx_oldest), (flit.ack + 1) % SEQ_SIZE);
  if step >= 1 & step <= tx_unacked() then
    for i: count_t do
      if i < step then
        tx_naked[seq_of(id_add(tx_oldest, i))] := false;
        tx_request[seq_of(id_add(tx_oldest, i))] := false;
      endif;
    endfor;
    tx_oldest := id_add(tx_oldest, step);
    if !isundefined(tx_resend) then
      if id_distance(tx_oldest, tx_resend) >= tx_unacked() then
        if tx_unacked() = 0 then
          undefine tx_resend;
        else
          tx_resend := tx_oldest;
        endif;
      endif;
    endif;
  else
    -- Only a repeat of the last ack can arrive over an in-order link.
    assert step = 0 "unexpected ack";
  endif;

  -- NAK
  if flit.nak != NAK_NONE then
    naked := (flit.ack + 1 + flit.offset) % SEQ_SIZE;
    assert tx_offset(naked) < tx_unacked() "unexpected NAK";
    if flit.nak = NAK_REPEAT then
      -- A repeat stands for the first NAK and never goes back. A flag that
      -- is already set means the first NAK arrived and its resend is on its
      -- way or lost, and the receiver's NAK timer deals with a lost one.
      if !tx_naked[naked] then
        tx_naked[naked] := true;
        tx_request[naked] := true;
      endif;
    elsif flit.nak = NAK_GO_BACK | tx_naked[naked] then
      tx_go_back(naked);
    else
      tx_naked[naked] := true;
      tx_request[naked] := true;
    endif;
  endif;
end;

-- receiver

-- Held flits are dropped. NAK flags stay, so a sequence NAKed before the
-- go-back is not NAKed again when a NOP reveals it after E arrives.
procedure rx_enter_go_back();
begin
  for offset: count_t do
    if offset < rx_window() then
      undefine rx_slot[slot_of_offset(offset)];
    endif;
  endfor;
  rx_go_back := true;
  rx_go_back_nak := NAK_PENDING;
  rx_repeat := NAK_IDLE;
end;

procedure rx_mark_missing(limit: count_t);
begin
  for offset: count_t do
    if offset < limit & offset < rx_window() then
      if isundefined(rx_slot[slot_of_offset(offset)])
         & rx_nak[slot_of_offset(offset)] = NAK_IDLE then
        rx_nak[slot_of_offset(offset)] := NAK_PENDING;
      endif;
    endif;
  endfor;
end;

procedure rx_advance();
begin
  while rx_window() > 0 & !isundefined(rx_slot[rx_expected % HOLD_DEPTH]) do
    rx_expected := id_add(rx_expected, 1);
    rx_repeat := NAK_IDLE;
  endwhile;
end;

procedure rx_take_payload(seq: seq_t; data: id_t);
var
  ahead: seq_t;
  slot: slot_t;
begin
  ahead := seq_distance(seq_of(rx_expected), seq);

  -- duplicate of an accepted flit
  if ahead >= SEQ_SIZE / 2 then
    assert data = id_add(rx_expected, ID_SIZE - (SEQ_SIZE - ahead)) "aliased duplicate";
    return;
  endif;

  assert data = id_add(rx_expected, ahead) "aliased sequence";
  slot := seq % HOLD_DEPTH;

  -- go-back-N takes only E
  if rx_go_back then
    if ahead = 0 then
      if rx_window() > 0 then
        rx_slot[slot] := data;
        rx_nak[slot] := NAK_IDLE;
        rx_naked_since_write[slot] := false;
        rx_go_back := false;
        undefine rx_go_back_nak;
        rx_advance();
      else
        rx_go_back_nak := NAK_PENDING;
      endif;
    endif;
    return;
  endif;

  -- beyond the window
  if ahead >= rx_window() then
    rx_enter_go_back();
    return;
  endif;

  -- hold or accept
  if !isundefined(rx_slot[slot]) then
    assert rx_slot[slot] = data "held slot holds another flit";
    return;
  endif;
  rx_slot[slot] := data;
  rx_nak[slot] := NAK_IDLE;
  rx_naked_since_write[slot] := false;
  rx_mark_missing(ahead);
  rx_advance();
end;

procedure rx_take_nop(next: seq_t);
var
  ahead: seq_t;
begin
  ahead := seq_distance(seq_of(rx_expected), next);

  -- A full window puts S exactly half the space ahead of E, which must count
  -- as ahead and not as old.
  assert ahead <= TX_WINDOW "unexpected NOP sequence";
  if !rx_go_back then
    rx_mark_missing(ahead);
  endif;
end;

-- Every rule ends by rotating all numbers so that A is 0. The protocol is
-- invariant under that rotation, and it divides the states by 16.
procedure normalize();
var
  shift: id_t;
  naked: array [seq_t] of boolean;
  request: array [seq_t] of boolean;
  slot: array [slot_t] of id_t;
  nak: array [slot_t] of nak_state_t;
  naked_since_write: array [slot_t] of boolean;
begin
  shift := tx_oldest;
  if shift != 0 then
    tx_oldest := 0;
    tx_next := id_distance(shift, tx_next);
    if !isundefined(tx_resend) then
      tx_resend := id_distance(shift, tx_resend);
    endif;
    for seq: seq_t do
      naked[seq_distance(seq_of(shift), seq)] := tx_naked[seq];
      request[seq_distance(seq_of(shift), seq)] := tx_request[seq];
    endfor;
    tx_naked := naked;
    tx_request := request;

    rx_expected := id_distance(shift, rx_expected);
    rx_unread := id_distance(shift, rx_unread);
    undefine slot;
    for index: slot_t do
      if !isundefined(rx_slot[index]) then
        slot[(index + HOLD_DEPTH - shift % HOLD_DEPTH) % HOLD_DEPTH] :=
          id_distance(shift, rx_slot[index]);
      endif;
      nak[(index + HOLD_DEPTH - shift % HOLD_DEPTH) % HOLD_DEPTH] := rx_nak[index];
      naked_since_write[(index + HOLD_DEPTH - shift % HOLD_DEPTH) % HOLD_DEPTH] :=
        rx_naked_since_write[index];
    endfor;
    rx_slot := slot;
    rx_nak := nak;
    rx_naked_since_write := naked_since_write;

    for i: channel_index_t do
      if i < forward_count then
        forward[i].seq := seq_distance(seq_of(shift), forward[i].seq);
        if forward[i].kind = PAYLOAD then
          forward[i].data := id_distance(shift, forward[i].data);
        endif;
      endif;
      if i < backward_count then
        backward[i].ack := seq_distance(seq_of(shift), backward[i].ack);
      endif;
    endfor;
  endif;
end;

startstate
begin
  tx_oldest := 0;
  tx_next := 0;
  undefine tx_resend;
  for seq: seq_t do
    tx_naked[seq] := false;
    tx_request[seq] := false;
  endfor;

  rx_expected := 0;
  rx_unread := 0;
  undefine rx_slot;
  for slot: slot_t do
    rx_nak[slot] := NAK_IDLE;
    rx_naked_since_write[slot] := false;
  endfor;
  rx_go_back := false;
  undefine rx_go_back_nak;
  rx_repeat := NAK_IDLE;

  undefine forward;
  forward_count := 0;
  undefine backward;
  backward_count := 0;
end;

-- transmitter sends

-- oldest requested slot first
rule "tx selective resend"
  tx_requested() & forward_count < CHANNEL_DEPTH
==>
var
  found: boolean;
  seq: seq_t;
begin
  found := false;
  for offset: count_t do
    if !found & offset < tx_unacked() then
      seq := seq_of(id_add(tx_oldest, offset));
      if tx_request[seq] then
        tx_request[seq] := false;
        forward_push(PAYLOAD, seq, id_add(tx_oldest, offset));
        found := true;
      endif;
    endif;
  endfor;
  normalize();
end;

rule "tx go-back resend"
  !tx_requested() & !isundefined(tx_resend) & forward_count < CHANNEL_DEPTH
==>
begin
  forward_push(PAYLOAD, seq_of(tx_resend), tx_resend);
  tx_resend := id_add(tx_resend, 1);
  if tx_resend = tx_next then
    undefine tx_resend;
  endif;
  normalize();
end;

rule "tx new flit"
  !tx_requested() & isundefined(tx_resend) & tx_unacked() < TX_WINDOW
  & forward_count < CHANNEL_DEPTH
==>
begin
  forward_push(PAYLOAD, seq_of(tx_next), tx_next);
  tx_next := id_add(tx_next, 1);
  normalize();
end;

rule "tx NOP"
  !tx_requested() & isundefined(tx_resend) & forward_count < CHANNEL_DEPTH
==>
begin
  forward_push(NOP, seq_of(tx_next), 0);
  normalize();
end;

rule "tx ack timer"
  tx_unacked() > 0
==>
begin
  tx_go_back(seq_of(tx_oldest));
  normalize();
end;

-- channels deliver or lose

rule "forward deliver"
  forward_count > 0
==>
var
  flit: data_flit_t;
begin
  flit := forward[0];
  forward_pop();
  if flit.kind = PAYLOAD then
    rx_take_payload(flit.seq, flit.data);
  else
    rx_take_nop(flit.seq);
  endif;
  normalize();
end;

rule "forward lose"
  forward_count > 0
==>
begin
  forward_pop();
  normalize();
end;

rule "backward deliver"
  backward_count > 0
==>
var
  flit: control_flit_t;
begin
  flit := backward[0];
  backward_pop();
  tx_take_control(flit);
  normalize();
end;

rule "backward lose"
  backward_count > 0
==>
begin
  backward_pop();
  normalize();
end;

-- receiver sends ack and at most one NAK

rule "rx control flit"
  backward_count < CHANNEL_DEPTH
==>
var
  flit: control_flit_t;
  found: boolean;
begin
  flit.ack := seq_of(id_add(rx_expected, ID_SIZE - 1));
  flit.nak := NAK_NONE;
  undefine flit.offset;
  found := false;
  if rx_go_back then
    if rx_go_back_nak = NAK_PENDING then
      flit.nak := NAK_GO_BACK;
      flit.offset := 0;
      rx_go_back_nak := NAK_SENT;
    endif;
  elsif rx_repeat = NAK_PENDING then
    -- E is the oldest hole, so its repeat goes ahead of every pending NAK
    flit.nak := NAK_REPEAT;
    flit.offset := 0;
    rx_repeat := NAK_SENT;
  else
    for offset: count_t do
      if !found & offset < rx_window() then
        if rx_nak[slot_of_offset(offset)] = NAK_PENDING then
          flit.nak := NAK_SELECTIVE;
          flit.offset := offset;
          rx_nak[slot_of_offset(offset)] := NAK_SENT;
          assert !rx_naked_since_write[slot_of_offset(offset)] "missing flit NAKed twice";
          rx_naked_since_write[slot_of_offset(offset)] := true;
          found := true;
        endif;
      endif;
    endfor;
  endif;
  backward[backward_count] := flit;
  backward_count := backward_count + 1;
  normalize();
end;

-- The repeat timer is shorter than the NAK timer and may expire at any time
-- while E's NAK is sent and not yet repeated.
rule "rx NAK repeat timer"
  !rx_go_back & rx_window() > 0 & rx_nak[rx_expected % HOLD_DEPTH] = NAK_SENT
  & rx_repeat = NAK_IDLE
==>
begin
  rx_repeat := NAK_PENDING;
  normalize();
end;

rule "rx NAK timer"
  (!rx_go_back & exists slot: slot_t do rx_nak[slot] = NAK_SENT endexists)
  | (rx_go_back & rx_go_back_nak = NAK_SENT)
==>
begin
  if rx_go_back then
    rx_go_back_nak := NAK_PENDING;
  else
    rx_enter_go_back();
  endif;
  normalize();
end;

-- unpacker reads in order

rule "rx unpack"
  rx_unread != rx_expected
==>
var
  slot: slot_t;
begin
  slot := rx_unread % HOLD_DEPTH;
  assert !isundefined(rx_slot[slot]) "unread slot empty";
  assert rx_slot[slot] = rx_unread "delivered out of order";
  undefine rx_slot[slot];
  rx_unread := id_add(rx_unread, 1);
  normalize();
end;

-- properties

invariant "transmitter window"
  tx_unacked() <= TX_WINDOW;

invariant "receiver between A and S"
  id_distance(tx_oldest, rx_expected) <= tx_unacked();

invariant "unpacker behind E"
  id_distance(rx_unread, rx_expected) <= HOLD_DEPTH;

invariant "one owner per hold slot"
  forall slot: slot_t do
    isundefined(rx_slot[slot])
    | (id_distance(rx_unread, rx_slot[slot]) < HOLD_DEPTH
       & rx_slot[slot] % HOLD_DEPTH = slot)
  endforall;

invariant "accepted flits unread"
  forall offset: count_t do
    offset >= id_distance(rx_unread, rx_expected)
    | !isundefined(rx_slot[id_add(rx_unread, offset) % HOLD_DEPTH])
  endforall;

invariant "no hold in go-back"
  !rx_go_back
  | forall slot: slot_t do
      isundefined(rx_slot[slot])
      | id_distance(rx_unread, rx_slot[slot]) < id_distance(rx_unread, rx_expected)
    endforall;

invariant "repeat only for a missing E with its NAK sent"
  rx_go_back | rx_repeat = NAK_IDLE
  | (rx_window() > 0 & isundefined(rx_slot[rx_expected % HOLD_DEPTH])
     & rx_nak[rx_expected % HOLD_DEPTH] = NAK_SENT);

liveness "all sent flits delivered"
  rx_unread = tx_next & tx_oldest = tx_next;
