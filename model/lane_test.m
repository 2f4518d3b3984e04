-- Ikaite-RC lane test handshake, both sides, 4 lanes

const
  LANES: 4;
  CHANNEL_DEPTH: 1;

  -- scaled down from 8 good blocks, 8 LT2 a lane and 16 LT2 sent
  GOOD_BLOCKS: 2;
  LT2_BLOCKS: 2;
  LT2_SENT: 4;

  -- Faults over the whole run: lane failures, failed blocks, lane events,
  -- MAX_WIDTH writes, training timeouts and recoveries from L0. A failed
  -- lane may heal at any time.
  FAULTS: 1;

  -- 1 keeps a run of LT2 that every frozen lane has reached, as the config
  -- step keeps its run of TS2. 0 is the rule of the chapter as written.
  RUN_HOLDS: 1;

  -- 1 drops a lane in a long lane test only for a lane event after its
  -- first good block, so the partner's flits at the start do not count. 0
  -- is the rule of the chapter as written.
  DROP_SEEN_ONLY: 1;

  -- width codes, lanes = 2 ^ (code - 1)
  WIDTH_NONE: 0;
  WIDTH_X1: 1;
  WIDTH_X2: 2;
  WIDTH_X4: 3;

type
  side_t: scalarset(2);
  lane_t: 0..LANES-1;
  group_t: 0..LANES-1;
  width_t: WIDTH_NONE..WIDTH_X4;
  cap_t: WIDTH_X1..WIDTH_X4;
  good_t: 0..GOOD_BLOCKS;
  lt2_count_t: 0..LT2_BLOCKS;
  sent_t: 0..LT2_SENT;
  fault_t: 0..FAULTS;
  channel_index_t: 0..CHANNEL_DEPTH-1;
  channel_count_t: 0..CHANNEL_DEPTH;
  mask_t: array [lane_t] of boolean;

  -- LOCK is the lock step and config with TS1 and TS2 left out, L0 follows
  -- once both sides have trained at one width and group.
  step_t: enum { LT1, LT2, LOCK, L0 };
  long_lane_t: enum { LANE_UNSEEN, LANE_SEEN, LANE_DROPPED };

  block_kind_t: enum { BLOCK_LT1, BLOCK_LT2 };

  -- No side reads the mask and cap of an LT1, so they stay undefined.
  block_t: record
    kind: block_kind_t;
    mask: mask_t;
    cap: cap_t;
    long: boolean;
  end;

  -- Every lane carries the same blocks, so one direction keeps the last
  -- blocks sent and each lane how many of them it has still to deliver.
  channel_t: record
    blocks: array [channel_index_t] of block_t;
    pending: array [lane_t] of channel_count_t;
  end;

  choice_t: record
    width: width_t;
    group: group_t;
  end;

  side_state_t: record
    step: step_t;
    max_width: cap_t;
    long: boolean;
    received: boolean;
    -- an LT1 sent since the receive mask last changed
    stable: boolean;

    -- lane test
    good: array [lane_t] of good_t;
    long_lane: array [lane_t] of long_lane_t;

    -- frozen at LT2, kept after the lane test
    frozen_mask: mask_t;
    frozen_cap: cap_t;

    -- LT2
    partner_mask: mask_t;
    partner_cap: cap_t;
    partner_long: boolean;
    lt2_count: array [lane_t] of lt2_count_t;
    sent: sent_t;

    -- after the lane test
    choice: choice_t;
  end;

var
  side: array [side_t] of side_state_t;

  -- indexed by the sending side
  channel: array [side_t] of channel_t;
  lane_up: array [side_t] of array [lane_t] of boolean;
  faults: fault_t;

-- helpers

function partner(s: side_t): side_t;
var
  result: side_t;
begin
  for other: side_t do
    if other != s then
      result := other;
    endif;
  endfor;
  return result;
end;

function width_lanes(width: width_t): 0..LANES;
begin
  switch width
    case WIDTH_X4: return 4;
    case WIDTH_X2: return 2;
    case WIDTH_X1: return 1;
  else
    return 0;
  endswitch;
end;

function in_group(choice: choice_t; lane: lane_t): boolean;
begin
  return choice.width != WIDTH_NONE
         & lane >= choice.group * width_lanes(choice.width)
         & lane < (choice.group + 1) * width_lanes(choice.width);
end;

function receive_mask(s: side_t): mask_t;
var
  mask: mask_t;
begin
  for lane: lane_t do
    mask[lane] := side[s].good[lane] = GOOD_BLOCKS;
    if side[s].long then
      mask[lane] := mask[lane] & side[s].long_lane[lane] != LANE_DROPPED;
    endif;
  endfor;
  return mask;
end;

function mask_empty(mask: mask_t): boolean;
begin
  return forall lane: lane_t do !mask[lane] endforall;
end;

-- the width decision of section Width decision, scaled to 4 lanes
function decide(own_mask: mask_t; own_cap: cap_t; partner_mask: mask_t;
                partner_cap: cap_t): choice_t;
var
  cap: cap_t;
  lanes: 0..LANES;
  choice: choice_t;
  usable: boolean;
begin
  cap := own_cap;
  if partner_cap < cap then
    cap := partner_cap;
  endif;

  choice.width := WIDTH_NONE;
  choice.group := 0;
  for width := WIDTH_X4 to WIDTH_X1 by -1 do
    if choice.width = WIDTH_NONE & width <= cap then
      lanes := width_lanes(width);
      for group: group_t do
        if choice.width = WIDTH_NONE & (group + 1) * lanes <= LANES then
          usable := true;
          for lane: lane_t do
            if lane >= group * lanes & lane < (group + 1) * lanes then
              usable := usable & own_mask[lane] & partner_mask[lane];
            endif;
          endfor;
          if usable then
            choice.width := width;
            choice.group := group;
          endif;
        endif;
      endfor;
    endif;
  endfor;
  return choice;
end;

-- rumur emits C that does not compile for an invariant that calls a function
-- returning a record, so the comparison is done here.
function is_decision(s: side_t): boolean;
var
  choice: choice_t;
begin
  choice := decide(side[s].frozen_mask, side[s].frozen_cap,
                   side[partner(s)].frozen_mask, side[partner(s)].frozen_cap);
  return side[s].choice = choice;
end;

-- channel operations

-- The newest block sent is the last one. Blocks that no lane has still to
-- deliver are undefined.
function channel_head(s: side_t; lane: lane_t): block_t;
begin
  return channel[s].blocks[CHANNEL_DEPTH - channel[s].pending[lane]];
end;

procedure channel_tidy(s: side_t);
begin
  for i: channel_index_t do
    if forall lane: lane_t do channel[s].pending[lane] < CHANNEL_DEPTH - i endforall then
      undefine channel[s].blocks[i];
    endif;
  endfor;
end;

procedure channel_pop(s: side_t; lane: lane_t);
begin
  channel[s].pending[lane] := channel[s].pending[lane] - 1;
  channel_tidy(s);
end;

procedure channel_push(s: side_t; block: block_t);
begin
  for i: channel_index_t do
    if i + 1 < CHANNEL_DEPTH then
      channel[s].blocks[i] := channel[s].blocks[i + 1];
    endif;
  endfor;
  channel[s].blocks[CHANNEL_DEPTH - 1] := block;
  for lane: lane_t do
    if lane_up[s][lane] then
      channel[s].pending[lane] := channel[s].pending[lane] + 1;
    endif;
  endfor;
  channel_tidy(s);
end;

procedure channel_clear(s: side_t; lane: lane_t);
begin
  channel[s].pending[lane] := 0;
  channel_tidy(s);
end;

function can_send(s: side_t): boolean;
begin
  return forall lane: lane_t do
    !lane_up[s][lane] | channel[s].pending[lane] < CHANNEL_DEPTH
  endforall;
end;

-- side steps

procedure enter_lane_test(s: side_t; long: boolean);
begin
  side[s].step := LT1;
  side[s].long := long;
  side[s].received := false;
  side[s].stable := false;
  for lane: lane_t do
    side[s].good[lane] := 0;
    if long then
      side[s].long_lane[lane] := LANE_UNSEEN;
    else
      undefine side[s].long_lane[lane];
    endif;
  endfor;
  undefine side[s].frozen_mask;
  undefine side[s].frozen_cap;
  undefine side[s].partner_mask;
  undefine side[s].partner_cap;
  undefine side[s].partner_long;
  undefine side[s].lt2_count;
  undefine side[s].sent;
  undefine side[s].choice;
end;

procedure drop_lane(s: side_t; lane: lane_t);
begin
  if DROP_SEEN_ONLY = 0 | side[s].long_lane[lane] = LANE_SEEN then
    side[s].long_lane[lane] := LANE_DROPPED;
  endif;
end;

procedure clear_lt2_counts(s: side_t);
begin
  for lane: lane_t do
    side[s].lt2_count[lane] := 0;
  endfor;
end;

procedure freeze(s: side_t);
begin
  side[s].step := LT2;
  undefine side[s].stable;
  side[s].frozen_mask := receive_mask(s);
  side[s].frozen_cap := side[s].max_width;
  clear_lt2_counts(s);
end;

procedure unfreeze(s: side_t);
begin
  side[s].step := LT1;
  side[s].stable := false;
  undefine side[s].frozen_mask;
  undefine side[s].frozen_cap;
  undefine side[s].partner_mask;
  undefine side[s].partner_cap;
  undefine side[s].partner_long;
  undefine side[s].lt2_count;
  undefine side[s].sent;
end;

-- Detect quiet or surprise link down. The side idles its lanes, which the
-- partner sees as lost: a lane test takes a lane event on every lane, and
-- LOCK or L0 goes down too. Blocks in flight either way are lost.
procedure give_up(s: side_t);
begin
  for lane: lane_t do
    channel_clear(s, lane);
    channel_clear(partner(s), lane);
  endfor;
  enter_lane_test(s, false);
  if side[partner(s)].step = LOCK | side[partner(s)].step = L0 then
    enter_lane_test(partner(s), false);
  else
    for lane: lane_t do
      side[partner(s)].good[lane] := 0;
      if side[partner(s)].long then
        drop_lane(partner(s), lane);
      endif;
    endfor;
    if side[partner(s)].step = LT2 then
      unfreeze(partner(s));
    endif;
  endif;
end;

procedure end_lane_test(s: side_t);
var
  choice: choice_t;
begin
  choice := decide(side[s].frozen_mask, side[s].frozen_cap,
                   side[s].partner_mask, side[s].partner_cap);
  if choice.width = WIDTH_NONE then
    give_up(s);
  else
    side[s].step := LOCK;
    side[s].choice := choice;
    undefine side[s].received;
    undefine side[s].stable;
    undefine side[s].good;
    undefine side[s].long_lane;
    undefine side[s].partner_mask;
    undefine side[s].partner_cap;
    undefine side[s].partner_long;
    undefine side[s].lt2_count;
    undefine side[s].sent;
  endif;
end;

function run_reached(s: side_t): boolean;
begin
  return RUN_HOLDS = 1 & side[s].step = LT2
         & forall lane: lane_t do
             !side[s].frozen_mask[lane] | side[s].lt2_count[lane] = LT2_BLOCKS
           endforall;
end;

procedure check_end(s: side_t);
begin
  if side[s].step = LT2 & !isundefined(side[s].sent) then
    if side[s].sent = LT2_SENT
       & forall lane: lane_t do
           !side[s].frozen_mask[lane] | side[s].lt2_count[lane] = LT2_BLOCKS
         endforall then
      end_lane_test(s);
    endif;
  endif;
end;

-- A lane that is not good in a cycle of its block, or a failed block
procedure lane_event(s: side_t; lane: lane_t);
begin
  switch side[s].step
    case LT1:
      if side[s].good[lane] = GOOD_BLOCKS then
        side[s].stable := false;
      endif;
      side[s].good[lane] := 0;
      if side[s].long then
        drop_lane(s, lane);
      endif;
    case LT2:
      side[s].good[lane] := 0;
      if side[s].long then
        drop_lane(s, lane);
      endif;
      if side[s].frozen_mask[lane] & !run_reached(s) then
        unfreeze(s);
      endif;
  else
    -- Loss of some active lanes goes back to the lane test, and loss of
    -- every one is surprise link down. The side only sees the lane lost
    -- while it stays down, so a corrupted block does not count here.
    if in_group(side[s].choice, lane) & !lane_up[partner(s)][lane] then
      if forall other: lane_t do
           !in_group(side[s].choice, other) | !lane_up[partner(s)][other]
         endforall then
        give_up(s);
      else
        enter_lane_test(s, false);
      endif;
    endif;
  endswitch;
end;

procedure good_block(s: side_t; lane: lane_t);
begin
  if side[s].step = LT1 & side[s].good[lane] = GOOD_BLOCKS - 1
     & (!side[s].long | side[s].long_lane[lane] != LANE_DROPPED) then
    side[s].stable := false;
  endif;
  if side[s].good[lane] < GOOD_BLOCKS then
    side[s].good[lane] := side[s].good[lane] + 1;
  endif;
  if side[s].long then
    if side[s].long_lane[lane] = LANE_UNSEEN then
      side[s].long_lane[lane] := LANE_SEEN;
    endif;
  endif;
end;

procedure take_lt2(s: side_t; lane: lane_t; block: block_t);
begin
  if isundefined(side[s].partner_cap)
     | side[s].partner_mask != block.mask
     | side[s].partner_cap != block.cap
     | side[s].partner_long != block.long then
    side[s].partner_mask := block.mask;
    side[s].partner_cap := block.cap;
    side[s].partner_long := block.long;
    clear_lt2_counts(s);
  endif;
  if side[s].lt2_count[lane] < LT2_BLOCKS then
    side[s].lt2_count[lane] := side[s].lt2_count[lane] + 1;
  endif;
  if isundefined(side[s].sent) then
    side[s].sent := 0;
  endif;
end;

-- The lanes are deskewed, so a side takes the next block of every lane in
-- the same cycle. A failed block on one lane is a lane event there.
procedure receive(s: side_t; failed: 0..LANES);
var
  arrived: array [lane_t] of boolean;
  blocks: array [lane_t] of block_t;
  lt2_seen: boolean;
  restart: boolean;
begin
  undefine blocks;
  lt2_seen := false;
  restart := false;
  for lane: lane_t do
    arrived[lane] := channel[partner(s)].pending[lane] > 0 & lane != failed;
    if arrived[lane] then
      blocks[lane] := channel_head(partner(s), lane);
    endif;
  endfor;
  for lane: lane_t do
    if channel[partner(s)].pending[lane] > 0 then
      channel_pop(partner(s), lane);
    endif;
  endfor;

  if side[s].step = LT1 | side[s].step = LT2 then
    side[s].received := true;
  endif;

  -- good counts and the long flag
  if side[s].step = LT1 | side[s].step = LT2 then
    for lane: lane_t do
      if arrived[lane] then
        good_block(s, lane);
        lt2_seen := lt2_seen | blocks[lane].kind = BLOCK_LT2;
        if side[s].step = LT1 & blocks[lane].kind = BLOCK_LT1 & blocks[lane].long
           & !side[s].long then
          side[s].long := true;
          for other: lane_t do
            if side[s].good[other] > 0 then
              side[s].long_lane[other] := LANE_SEEN;
            else
              side[s].long_lane[other] := LANE_UNSEEN;
            endif;
          endfor;
        endif;
      endif;
    endfor;
  endif;

  -- freeze on the first LT2
  if side[s].step = LT1 & lt2_seen & !side[s].long & !mask_empty(receive_mask(s)) then
    freeze(s);
  endif;

  -- LT2 counts
  if side[s].step = LT2 & !run_reached(s) then
    for lane: lane_t do
      if arrived[lane] & side[s].frozen_mask[lane] then
        if blocks[lane].kind = BLOCK_LT2 then
          take_lt2(s, lane, blocks[lane]);
        else
          side[s].lt2_count[lane] := 0;
        endif;
      endif;
    endfor;
  endif;

  -- LT1 restarts the lane test
  if side[s].step = LOCK | side[s].step = L0 then
    for lane: lane_t do
      if arrived[lane] & in_group(side[s].choice, lane) then
        restart := restart | blocks[lane].kind = BLOCK_LT1;
      endif;
    endfor;
    if restart then
      enter_lane_test(s, false);
    endif;
  endif;

  if failed < LANES then
    lane_event(s, failed);
  endif;
  check_end(s);
end;

-- Only the lane test sends here. The flits of a side past it are the rule
-- "partner flits", and its LT0 are left out.
procedure send(s: side_t);
var
  block: block_t;
begin
  undefine block;
  if side[s].step = LT1 then
    block.kind := BLOCK_LT1;
    block.long := side[s].long;
    side[s].stable := true;
  else
    block.kind := BLOCK_LT2;
    block.mask := side[s].frozen_mask;
    block.cap := side[s].frozen_cap;
    block.long := side[s].long;
  endif;
  channel_push(s, block);
  side[s].received := false;
  if side[s].step = LT2 & !isundefined(side[s].sent) then
    if side[s].sent < LT2_SENT then
      side[s].sent := side[s].sent + 1;
    endif;
  endif;
  check_end(s);
end;

startstate
begin
  undefine channel;
  for s: side_t do
    undefine side[s];
    side[s].max_width := WIDTH_X4;
    enter_lane_test(s, false);
    for lane: lane_t do
      channel[s].pending[lane] := 0;
      lane_up[s][lane] := true;
    endfor;
  endfor;
  faults := 0;
end;

ruleset s: side_t do

  rule "send"
    (side[s].step = LT1 | side[s].step = LT2) & can_send(s)
  ==>
  begin
    send(s);
  end;

  -- Both sides send and receive a block every four cycles. A side in the
  -- lane test therefore sends between two receives, unless its own blocks
  -- are still on the way.
  rule "receive"
    exists lane: lane_t do channel[partner(s)].pending[lane] > 0 endexists
    & (side[s].step = LOCK | side[s].step = L0 | !side[s].received | !can_send(s))
  ==>
  begin
    receive(s, LANES);
  end;

  -- The partner's flits follow its LT2 tail on its active lanes, and reach
  -- them all in the same cycle.
  rule "partner flits"
    (side[s].step = LT1 | side[s].step = LT2)
    & (side[partner(s)].step = LOCK | side[partner(s)].step = L0)
    & forall lane: lane_t do
        !in_group(side[partner(s)].choice, lane) | channel[partner(s)].pending[lane] = 0
      endforall
  ==>
  begin
    for lane: lane_t do
      if in_group(side[partner(s)].choice, lane) & lane_up[partner(s)][lane]
         & (side[s].step = LT1 | side[s].step = LT2) then
        lane_event(s, lane);
      endif;
    endfor;
    check_end(s);
  end;

  ruleset lane: lane_t do

    rule "block fails"
      channel[partner(s)].pending[lane] > 0 & faults < FAULTS
      & (side[s].step = LOCK | side[s].step = L0 | !side[s].received | !can_send(s))
    ==>
    begin
      faults := faults + 1;
      receive(s, lane);
    end;

    rule "lane event"
      (side[s].step = LT1 | side[s].step = LT2) & faults < FAULTS
    ==>
    begin
      faults := faults + 1;
      lane_event(s, lane);
      check_end(s);
    end;

    rule "lane down seen"
      !lane_up[partner(s)][lane]
    ==>
    begin
      lane_event(s, lane);
      check_end(s);
    end;

    rule "lane fails"
      lane_up[s][lane] & faults < FAULTS
    ==>
    begin
      lane_up[s][lane] := false;
      faults := faults + 1;
      channel_clear(s, lane);
    end;

    rule "lane heals"
      !lane_up[s][lane]
    ==>
    begin
      lane_up[s][lane] := true;
    end;

  endruleset;

  ruleset cap: cap_t do
    rule "MAX_WIDTH written"
      side[s].max_width != cap & faults < FAULTS
    ==>
    begin
      faults := faults + 1;
      side[s].max_width := cap;
    end;
  endruleset;

  rule "mask stable"
    side[s].step = LT1 & side[s].stable & !mask_empty(receive_mask(s))
  ==>
  begin
    freeze(s);
  end;

  -- The partner's LT2 tail has arrived before its training flits.
  rule "lock step done"
    side[s].step = LOCK
    & (side[partner(s)].step = LOCK | side[partner(s)].step = L0)
    & side[partner(s)].choice = side[s].choice
    & forall lane: lane_t do channel[partner(s)].pending[lane] = 0 endforall
    & forall lane: lane_t do
        !in_group(side[s].choice, lane)
        | (lane_up[s][lane] & lane_up[partner(s)][lane])
      endforall
  ==>
  begin
    side[s].step := L0;
  end;

  -- The time limit is left out while the partner sends LT1, which restarts
  -- the lock step anyway, or trains at the same width.
  rule "lock step time limit"
    side[s].step = LOCK & side[partner(s)].step != LT1
    & (side[partner(s)].step = LT2 | side[partner(s)].choice != side[s].choice)
  ==>
  begin
    enter_lane_test(s, false);
  end;

  ruleset long: boolean do
    rule "recovery from L0"
      side[s].step = L0 & faults < FAULTS
    ==>
    begin
      faults := faults + 1;
      enter_lane_test(s, long);
    end;
  endruleset;

  rule "training timeout"
    side[s].step != L0 & faults < FAULTS
  ==>
  begin
    faults := faults + 1;
    give_up(s);
  end;

endruleset;

-- Both sides in L0 with every fault spent is the end of a run. The rule
-- keeps that state from counting as stuck.
rule "link up"
  forall s: side_t do side[s].step = L0 endforall
==>
begin
end;

-- properties

-- Reachable, see the Model checking section of the link chapter: the lock
-- step's lane count is what finally keeps two widths apart.
cover "lock steps at two widths"
  exists s: side_t do
    side[s].step = LOCK & side[partner(s)].step = LOCK
    & side[s].choice != side[partner(s)].choice
  endexists;

invariant "one width in L0"
  forall s: side_t do
    side[s].step != L0 | side[partner(s)].step != L0
    | side[s].choice = side[partner(s)].choice
  endforall;

invariant "L0 lanes frozen on both sides"
  forall s: side_t do
    side[s].step != L0 | side[partner(s)].step != L0
    | forall lane: lane_t do
        !in_group(side[s].choice, lane)
        | (side[s].frozen_mask[lane] & side[partner(s)].frozen_mask[lane])
      endforall
  endforall;

invariant "L0 width is the decision of both frozen masks"
  forall s: side_t do
    side[s].step != L0 | side[partner(s)].step != L0
    | is_decision(s)
  endforall;

liveness "link reaches L0"
  forall s: side_t do side[s].step = L0 endforall;
