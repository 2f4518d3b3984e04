Link training and recovery
==========================

Each port has a link state machine that brings the PHY out of reset, trains the link with TS1 and
TS2 training flits, learns the partner's initial credits and then lets the flit packer send
payload and NOP flits in L0. It takes the link through recovery when flits keep failing or the
partner retrains, and it takes it down to disabled for software or for containment. Recovery
keeps the replay buffer and the sequence numbers A, S and E on both sides, so no flit is lost.
Training from detect and every recovery begin with a lane test, which decides the width of the
link (section Lanes and width).

The state is read in LINK_STATUS.LINK_STATE, with the encoding of the table below.

.. list-table::
   :header-rows: 1

   * - State
     - Code
     - PHY reset
     - Power down
     - TX electrical idle
     - Sends
     - Leaves to
   * - Detect
     - 0
     - see Detect
     - see Detect
     - 1
     - nothing
     - polling, disabled
   * - Polling
     - 1
     - 0
     - P0 (0)
     - 0
     - lane test blocks, then TS1 with from_detect set
     - config, detect, disabled
   * - Config
     - 2
     - 0
     - P0 (0)
     - 0
     - TS2 with credits, from_detect set
     - L0, detect, disabled
   * - L0
     - 3
     - 0
     - P0 (0)
     - 0
     - payload and NOP flits
     - recovery, detect, disabled
   * - Recovery
     - 4
     - 0
     - P0 (0)
     - 0
     - lane test blocks, then TS1, then TS2, from_detect clear
     - L0, detect, disabled
   * - Disabled
     - 5
     - 0
     - off (3)
     - 1 after the disable flits
     - 16 TS1 with disable set
     - detect

"PHY reset" in this table means ``phy_reset_n`` low. Disabled is entered from every state, detect included, as
soon as ``contained`` or DISABLE_LINK is high.

Training flits
--------------

A training flit has flit type 2. Bytes 0 to 11 of its TLP region carry the training set and the
rest of the flit up to the link control is zero.

.. list-table::
   :header-rows: 1

   * - Byte
     - Field
     - Value sent
   * - 0
     - kind
     - 0x01 TS1, 0x02 TS2
   * - 1
     - link number
     - PORT_IDENTITY.LINK_NUMBER
   * - 2
     - lane count
     - 8, 4 or 2, the width in use
   * - 3 bit 7
     - from_detect
     - 1 in polling and config, 0 in recovery and disabled
   * - 3 bit 6
     - disable
     - 1 in disabled only
   * - 3 bit 5
     - hot reset
     - always 0
   * - 3 bits 4:0
     - reserved
     - 0
   * - 4 to 11
     - initial credits
     - posted, non-posted and completion credit (8-bit header, 12-bit data each), then four zero bits

The initial credits are the advertised credits of the credit manager and are sent in every
training flit. They are taken from the partner only in config. A training flit is only counted
when it passed CRC (after FEC correction), its lane count is that of the width in use and, except
in polling, its link
number equals PORT_IDENTITY.LINK_NUMBER. The partner learns the link number from the TS1 it
receives and echoes it in its own TS2. A flit that fails CRC or a good flit that is not a matching
training flit breaks a run of consecutive training flits.

Detect
------

Detect brings the PHY up in three steps, which follow the usual PIPE handshake. The PHY holds
``phy_status`` high while ``phy_reset_n`` is low and lowers it once it is ready. It answers every
change of ``power_down`` with a one-cycle ``phy_status`` pulse once the new power state is in
effect.

1. Quiet. ``phy_reset_n`` is low, ``power_down`` is off (3) and TX electrical idle is high. The
   step holds ``phy_reset_n`` low for at least 16 cycles and until ENABLE is set. Coming from
   polling, config, L0 or recovery, these controls first wait for the flits still on their way
   (section Surprise link down), and the 16 cycles count from the fall of ``phy_reset_n``.
2. PHY ready. ``phy_reset_n`` goes high and the state machine waits for ``phy_status`` low.
3. Power up. ``power_down`` goes to P0 (0) and the state machine waits for a ``phy_status``
   pulse. The link then moves to polling and TX electrical idle goes low.

If step 2 or 3 has not finished after 16,384 cycles, detect starts again at quiet. ENABLE is only
looked at in quiet, so clearing it does not take down a link that is past detect.

Polling and config
------------------

Polling begins with the lane test (section Lane test), after which the port sends TS1 at the new
width. After 8 consecutive counted TS1 or TS2 it moves to config. The link number is not checked in
polling. Without that run within 2,048 cycles of the end of the lane test, the port goes back to a
lane test, and the 16,384-cycle polling timeout runs on over both.

In config the port sends TS2. The 8th consecutive counted TS2 gives the partner's initial credits,
which the port takes from that flit and announces with a one-cycle ``partner_credit_valid`` pulse
(once per training from detect). The port moves to L0 when it has received those 8 TS2 and has
sent 16 TS2 since it received the first counted TS2. A run of 8 that has been reached stays
reached, so payload or NOP flits from a partner that is already in L0 do not hold the port back.
The replay engine takes payload and NOP flits only in L0, so these flits and any flits of the
partner's old stream that arrive in polling are dropped (see Replay, section Receiver).

A training flit with the disable or hot reset bit does not count in polling or config. If polling
or config has not finished after 16,384 cycles, the link goes back to detect quiet.

L0
--

In L0 ``link_up`` is high and the packer sends NOP flits from the first slot. TLPs wait until the
partner has been seen in L0, that is until a good payload or NOP flit of the partner has arrived in
L0 or recovery since the link left detect. Until then ``tlp_enable`` is low and the transmit arbiter
offers the packer nothing (see Ordering, section Transmit side). Once seen, the partner stays seen
through every recovery until the link goes back to detect, so TLPs go from the first cycle of each
return to L0. LINK_UP reads 1 from the entry to L0 all the same. A request written at that point
waits in the transmit queues until the partner's first NOP arrives, about one wire delay after the
partner has entered L0 itself.

The rule means that a partner the port has not seen has taken no TLP, so a partner that restarts
from detect before it is seen can be trained back in the port's recovery without getting a request
twice (section Surprise link down). A partner whose payload and NOP flits all fail is never seen.
The waiting TLPs then count towards credit starvation (Flow control, section Credit starvation), so
after STARVATION_TIMEOUT_US in L0 the port raises ErrCreditStarvation, uncorrectable by default, and
is contained. Containment ends the waiting requests with SLVERR and drops the queued posted writes.

``link_trained`` is set on the first entry to L0 and stays set until the port is reset, through
recovery, disabled and a return to detect. The port is available to the host only while the link is
in L0 or recovery. A link that leaves them for detect or disabled takes its outstanding requests
with it, and the tag tracker ends them with error at once (see Tags and completions, section
Containment and link loss).

Recovery
--------

The link enters recovery from L0 on any trigger of section Triggers, two of which are described
here, and error 14 (Recovery) is reported once per entry. It is masked by default, so it shows in
ERROR_COUNT14 and not in ERROR_STATUS.

* RECOVERY_RUN consecutive flits fail CRC. A good flit of any type ends the run. RECOVERY_RUN of 0
  turns this trigger off.
* A good TS1 arrives with disable, hot reset and from_detect clear, which means the partner has
  entered recovery. A TS1 with from_detect in L0 is a restart (see Surprise link down). A partner
  that starts its recovery sends LT1, not TS1, so this trigger is normally met by the LT1 rule of
  section Lane test first.

The run trigger has to tell a lost lock from a transient burst. A transient burst on this link
spoils 2 to 4 flits in a row, and selective replay repairs it for about one slot a flit, while a
recovery costs the transmitter at least 37 slots of training flits (``make test
ONLY='^perf_host_writes_rt8_noisy$'``) and the go-back from A after it. A lost lock that leaves
``valid`` high fails every flit until the link retrains, so the run length only decides how soon
it is noticed. RECOVERY_RUN therefore resets to 8, twice the longest burst. A burst that meets an
independent uncorrectable flit next to it stays below that, and a lost lock is still caught within
8 flits (32 cycles), which is short against the recovery itself. With a reset value of 4, every
burst of the full length retrained the link, about a third of them.

Recovery begins with a lane test and then has two steps. In the lock step the port sends TS1 and
waits for 8 consecutive counted TS1 or TS2, and goes back to the lane test without them within
2,048 cycles. In the config step it sends TS2 and waits for 8 consecutive counted TS2 and 16 TS2
sent since the first counted TS2 was received. It then returns to L0 and pulses
``recovery_exit``, after which the replay engine resends from A. The credits from these TS2 are
ignored, because the credit state carries on from before recovery. The packer finishes the flit it
is sending before it sends the first TS1, and the link control of a training flit carries no ack,
NAK or credit update.

Ending the handshake
~~~~~~~~~~~~~~~~~~~~

The two sides leave the config step independently, so lost training flits can leave one side in
L0 while the other still waits for its run of 8 TS2. Two rules make the handshake converge
whichever training flits are lost. Each one sends the waiting side back through the lock step,
where a fresh run of training flits is exchanged.

* In L0, a TS2 is normally the tail of the partner's config step, which can end after the port's,
  so it does not start recovery. The port counts the good TS2 it receives in L0 until the first
  good payload or NOP flit. A partner that has completed sends at most its own 16 TS2 and one
  round trip (400 cycles in the round-trip budget) of TS2 after the port's L0 entry. A good TS2
  that arrives later than 16 flit times and 448 cycles after the L0 entry (512 cycles at x8, 576
  at x4 and 704 at x2), before any payload or NOP flit, shows that the partner is stuck in its
  config step, and the port enters recovery as if a TS1 had arrived. Its LT1 take the partner
  from its config step back to polling (section Lane test), and the partner's TS1 and TS2 then
  complete the port's lock and config steps. After a training from detect these carry
  from_detect. They count as usual, because the TS2 that started the recovery shows the partner
  still in its first config step (see Surprise link down).
* In the config step of recovery, a good payload or NOP flit that arrives before the run of 8 TS2
  has been reached means that the partner has returned to L0 without the port. The port goes back
  to the lock step and sends TS1, which take the partner into recovery again.

The payload or NOP flit of the second rule also marks the partner as seen in L0, and every
training flit of the partner that follows it belongs to the new recovery, with from_detect clear.
The recovery timer is not restarted by a return from the config step to the lock step, so a
partner that never completes still ends in surprise link down. A return from L0 through the first
rule is a new recovery and is reported as one.

Example: the port trains from detect, receives its 8 TS2 and sends its 16, so it enters L0. Two of
its TS2 were lost on the way, so the partner never saw 8 in a row and stays in its config step,
sending TS2 with from_detect. No payload or NOP flit has come from the partner, so with the first
of these TS2 after 512 cycles in L0 the port enters recovery. Its LT1 take the partner back to
polling, and the partner's TS1 and TS2 complete the port's lock step and then its config step.
Meanwhile the port's recovery TS1 and TS2 give the partner its runs, and it enters L0 for the first
time. If the partner gets there before the port has seen 8 TS2 in a row, its first NOP takes the
port back to the lock step, and the next TS1 takes the partner into a full recovery.

Surprise link down
------------------

Surprise link down (ERROR_STATUS bit 10) is reported, and the link goes to detect quiet, on any of
these in L0 or recovery:

* every active lane shows electrical idle, or loses lock (``valid`` low), for 4 consecutive cycles
  (when only some do, the link enters recovery and degrades, see section Triggers),
* a good training flit arrives with from_detect set from a partner that has left its first config
  step, which means the partner has restarted from detect and lost its sequence state,
* a good training flit (in L0 a TS1) arrives with disable or hot reset set, which means the
  partner is taking the link down,
* recovery has not returned to L0 within RECOVERY_TIMEOUT cycles of entering it (4,096 more
  with a long lane test),
* the lane test of a recovery finds no usable group.

The tail of the partner's first config step is TS2 with from_detect. It arrives for up to a round
trip after the port has entered L0 and can overlap an early recovery (after a burst of failing
flits, say) or the first rule of Ending the handshake, so these TS2 count toward the runs as usual.
The partner's flits arrive in the order they were sent, so whatever follows that tail shows that the
partner has left the step. The port keeps this in registers, which are cleared when the link goes
back to detect, and takes any of these as a partner that has left:

* a good payload or NOP flit in L0 or recovery, which also marks the partner as seen in L0,
* a good LT1 or TS1 in L0. The port sends no LT1 in L0, so the partner started this lane test or
  training itself.

From then on, and for that TS1 itself, every training flit with from_detect is a restart. In
recovery a TS1 with from_detect is a restart as well once a flit has failed in L0 with no good TS2
received after it, because such a flit can be a payload or NOP flit of a partner that has reached
L0. A restarted partner is back at sequence 0. If the port has seen it in L0, it may have taken
TLPs, and these must not be resent to it from A. If the port has only seen it leave its first
config step, it has taken no TLP (section L0), but it has been in L0, or may have been, and has
taken the link down on its own. The link goes down in both cases. A restart is seen by its polling
TS1, or by its config TS2 when all of those TS1 were lost and its LT1 reached the port in L0.

A partner that polls again is not always a restart. A partner still in its first config step goes
back to polling when a lane test of the port reaches it, and its TS1 and TS2 with from_detect then
complete the port's recovery. This holds in a recovery that the port started while no flit had
failed in L0 since the partner's last good TS2, for example through the first rule of Ending the
handshake. The port takes a partner the same way if the partner entered L0 only after the port had
left it, none of its flits got through, and it restarted before the port's LT1 reached it. Neither
partner has been seen in L0, so the port has sent neither of them a TLP, and after the recovery
every request reaches the partner exactly once.

Example: the wire takes 200 cycles each way, and the port enters L0 about 200 cycles before the
partner, whose last TS2 take that long to arrive. The host writes to the MMIO window as LINK_UP
turns 1, and the write waits for the partner. Software then sets RETRAIN, so the port leaves L0
before any flit of the partner's L0 can reach it. Every payload and NOP flit of the partner is
lost, and the partner restarts from detect before the port's LT1 reach it. Its polling TS1 with
from_detect complete the port's lock step, the port returns to L0, and the write leaves once the
restarted partner's first NOP has arrived. The partner receives it once, at sequence 0.

A partner that restarts on its own while the port is in L0, before any of its payload or NOP flits
got through, is a surprise link down even if it never reached L0, because the port cannot tell it
from a partner whose flits in L0 were all lost.

Example: the port and the partner train to L0, and from the partner's entry to L0 every payload and
NOP flit it sends fails on the wire, while RECOVERY_RUN is 0. The port never sees the partner, so a
posted write from the host waits in the transmit queues. The partner then restarts from detect.
Its LT1 reach the port in L0 and start a recovery, and its first polling TS1 carries from_detect, so
the port reports surprise link down. The containment that follows drops the write. With
RECOVERY_RUN at 8 the failed flits start the port's own recovery first, and the same TS1 is a
restart because those flits failed in L0.

The flits and lane test blocks still on their way when the link goes to detect quiet leave PIPE
first, in the same way as on the way to disabled. The packer finishes the flit it has begun and
sends no other. TX electrical idle rises in the cycle after ``transmit_idle`` is high, and
``phy_reset_n`` low and ``power_down`` off follow one cycle later, so ``data_valid`` is low at PIPE
for a cycle before ``phy_reset_n`` falls.

Surprise link down is uncorrectable by default, so the port is contained and the link goes on to
disabled. With the error masked or made non-fatal the link retrains from detect and keeps its
replay and sequence state, which the partner will not match, so that setting is for bring-up only.

Disabled
--------

Disabled is entered when ``contained`` or DISABLE_LINK is high. If the transmitter was active
(polling, config, L0 or recovery), the packer finishes the flit in progress and the port then
sends exactly 16 TS1 with the disable bit at the width in use. The packer reports each training
flit in the cycle after it has taken its first beat (``training_started``), and the state machine
lowers ``transmit_enable`` as soon as the 16th has begun, so no flit follows it. If the 16 have not
been sent after 64 flit times, the port stops there.

The flits still take several cycles to pass the packer, the flit encoder, the lane unit and the
lane steering. TX electrical idle and ``power_down`` therefore wait until the packer and the lane
unit report that nothing is left on its way to PIPE (``transmit_idle``). At PIPE the 16 disable
TS1 leave with electrical idle low and ``power_down`` at P0, electrical idle rises in the cycle
after the last cycle of the 16th with ``data_valid`` low, and ``power_down`` goes to off (3) one
cycle after that. At x8 a port in L0 thus shows the rest of any NOP or payload flit in
progress, then 16 disable TS1 back to back over 64 valid cycles, then electrical idle. From a lane test the port
sends no disable flits, but electrical idle and power-off wait in the same way for the flits and
lane test blocks still on their way. From detect the PHY is already idle and off, unless the
flits of a surprise link down are still leaving, and then the wait simply goes on in disabled.

LINK_STATE reads 5 from the cycle in which ``power_down`` is off at PIPE, and until then it reads
the state the link left (3 for a link leaving L0, for example). The lane steering sees the same
value, so a mode command (Bifurcation, section Port mode) cannot reset the core while disable flits
are still on their way. A surprise link down shows the same delay before LINK_STATE reads 0.

The link leaves disabled for detect quiet when both ``contained`` and DISABLE_LINK are low and
electrical idle has been raised. Containment ends with a port reset, which restarts the state
machine in detect anyway.

Leaving disabled by clearing DISABLE_LINK retrains from detect but keeps the replay and sequence
state, which the partner will not match, so the port must be reset (SOFT_RESET) while disabled
before DISABLE_LINK is cleared.

Timeouts
--------

.. list-table::
   :header-rows: 1

   * - Where
     - Limit
     - Then
   * - Detect quiet
     - at least 16 cycles of PHY reset
     - PHY ready step
   * - Detect PHY ready, power up
     - 16,384 cycles each
     - detect quiet
   * - Lane test from detect
     - 16,384 cycles
     - detect quiet
   * - Polling, config
     - 16,384 cycles each, polling with its returns to the lane test
     - detect quiet
   * - Lock step of polling or recovery without its run of 8
     - 2,048 cycles
     - lane test
   * - Recovery (both steps together, with any return from config to lock)
     - RECOVERY_TIMEOUT cycles (reset 8,000, 20 us), 4,096 more with a long lane test
     - surprise link down
   * - Every active lane idle or out of lock in L0 or recovery
     - 4 cycles
     - surprise link down
   * - Some active lanes idle or out of lock in L0 or recovery
     - 4 cycles
     - recovery or its lane test
   * - Sending disable flits
     - 16 flits or 64 flit times
     - disabled

Lanes and width
---------------

A port that loses lanes keeps its link at half or quarter width instead of going down, and
returns to full width once the lanes work again. Width is a property of the lanes only. The
flit format, the replay engine and the transaction layer do not change, and every flit still
carries its CRC and FEC as at full width. A lane unit between the flit layer and PIPE does the
work: it spreads each flit over the lanes of the active group, sends and checks the lane test
blocks, watches every lane and decides the width.

.. list-table::
   :header-rows: 1

   * - Width
     - Code
     - Lane groups
     - Cycles per flit
     - Beat to the flit layer
   * - x8
     - 3
     - group 0: lanes 0 to 7
     - 4
     - every cycle
   * - x4
     - 2
     - group 0: lanes 0 to 3, group 1: lanes 4 to 7
     - 8
     - every 2nd cycle
   * - x2
     - 1
     - groups 0 to 3: lanes 0-1, 2-3, 4-5, 6-7
     - 16
     - every 4th cycle

The code is the one in LANE_STATUS and LANE_CONTROL.MAX_WIDTH, and code 0 means no width. Port
TX lane k is wired to partner RX lane k and back. There is no lane reversal and no x1.

Lanes present
~~~~~~~~~~~~~

A link core has a mask of the lanes it has at all, the AND of its configuration's mask and the
mask the top drives. The x8 core of a bifurcated port has lanes 0 to 3 only, and so has the x4
core, whose lanes 0 to 3 the lane steering wires to PIPE lanes 4 to 7. The lane unit drops an
absent lane as it registers the checkers' results. Such a lane never counts good, so it is never
in a receive mask or a repair view, its failed blocks, lost lock and electrical idle are no lane
event, and it is never marked bad. The core drives zero on it. Lane numbers in the blocks and the
striping stay the core's own, so the x4 core numbers its lanes 0 to 3.

A core that lacks any of lanes 4 to 7 takes x4 as its cap while MAX_WIDTH is x8. The lane unit
uses this cap wherever MAX_WIDTH counts (the cap in LT0, LT1 and LT2, the frozen cap and the
repair watch), so the partner decides within it as well. The register keeps the value software
wrote. Such a link comes up at x4 on lanes 0 to 3, degrades to x2 on lanes 0-1 or 2-3 and repairs
to x4, as a link of eight lanes does within group 0. With every lane present the lane unit
behaves as without the mask.

Flit bytes on the lanes
~~~~~~~~~~~~~~~~~~~~~~~

At width w on group g, flit byte i travels on lane ``w*g + (i mod w)`` as byte
``(i div w) mod 8`` of that lane, in cycle ``i div (8w)`` of the flit. Cycle c of a flit
therefore carries flit bytes ``8wc`` to ``8wc + 8w - 1``, and a 64-byte beat takes one, two or
four cycles. At x8 this is the striping of Flit format and link layer encoding, section Beats and
lane striping. Two examples at x4 on group 1: flit byte 0 is byte 0 of lane 4 in cycle 0, and
flit byte 45 is byte 3 of lane 5 in cycle 1. At x2 on group 3, flit byte 200 is byte 4 of lane 6
in cycle 12.

PIPE rules at every width:

* ``start_flit`` is high in the first cycle of every flit and, during a lane test, in the first
  cycle of every lane test block.
* ``data_valid`` is high in every cycle that carries a flit cycle or a block cycle, and low in
  cycles that carry neither. Besides detect and disabled, the transmitter leaves a gap of a few
  cycles when it switches between lane test blocks and flits. The receiver skips every cycle with
  ``data_valid`` low and counts flit and block cycles in valid cycles only.
* A lane outside the active group carries LT0 blocks in every valid cycle in which the active
  group carries flits. Its blocks begin at every ``start_flit`` and every four valid cycles after
  it, which fits because a flit lasts a whole number of blocks. At x8 there is no such lane.
* During a lane test every lane carries lane test blocks and no flit is sent.
* A receiver that sees ``start_flit`` before the flit or block in progress is complete drops
  what it has of it.

Lane test blocks
~~~~~~~~~~~~~~~~

A lane test block is 32 bytes on one lane, bytes 0 to 7 in its first cycle and so on, byte 0 in
lane bits 7:0. Each lane carries its own block.

.. list-table::
   :header-rows: 1

   * - Byte
     - Field
     - Value sent
   * - 0
     - kind
     - 0xC0 LT0, 0xC1 LT1, 0xC2 LT2
   * - 1
     - lane
     - number of the lane that carries the block, 0 to 7
   * - 2
     - link number
     - PORT_IDENTITY.LINK_NUMBER
   * - 3
     - mask
     - LT1: the current receive mask. LT2: the frozen receive mask. LT0: the repair view (section
       Repair). Bit k stands for lane k.
   * - 4
     - width cap
     - lane count 8, 4 or 2. LT1 and LT0: MAX_WIDTH now. LT2: the frozen cap.
   * - 5
     - flags
     - bit 0 long lane test, bits 7:1 zero
   * - 6 to 27
     - zero
     -
   * - 28 to 31
     - CRC-32
     - over bytes 0 to 27, bits 31:24 in byte 28

The CRC-32 has the generator 0x04C11DB7 and initial value 0xFFFFFFFF, takes each byte most
significant bit first and is not inverted at the end (the parameters known as CRC-32/MPEG-2,
whose check value over the ASCII string "123456789" is 0x0376E6E7). An LT1 on lane 3 of link 0
with mask 0xFF, cap 8 and no flags has bytes 0 to 5 equal to C1 03 00 FF 08 00 and the CRC
0xA8942C1F. An LT0 on lane 5 of link 0 with mask 0x0F and cap 8 has the CRC 0xACACDB7B.

A block is good on lane L when ``valid[L]`` is high and ``elec_idle[L]`` low in all four of its
cycles, its CRC matches, its kind is LT0, LT1 or LT2 and its lane byte is L. The link number is
not checked. A block whose four cycles were interrupted by ``start_flit`` is not a block at all
and counts as failed. A lane that is not good in a cycle of its block, or a failed block, is a
lane event.

At x8 a lane test block fills the same four valid cycles as a flit, so the partner's blocks during
and just after a lane test would reach the flit receiver as failing flits. The receiver therefore
drops a flit whose last cycle ends a good block on any active lane. A real flit looks like a good
block on a lane about once in 2^32 flits, and replay resends it.

Lane test
~~~~~~~~~

Training from detect and every recovery begin with a lane test. The lane test from detect shows
as polling in LINK_STATUS.LINK_STATE and the lane test of a recovery as recovery, and
LANE_STATUS.LANE_TEST is high during either. Each side runs the same steps.

1. Entry. Every lane's good count is cleared, the receive mask is empty, nothing is frozen. Good
   counts from before the lane test, such as those of LT0 on unused lanes, count for nothing.
2. LT1. The side sends LT1 on every lane with its current receive mask, its MAX_WIDTH and its
   long flag. A lane's good count goes up by one on each good LT1 or LT2 and returns to 0 on a
   lane event. A good LT0 neither raises nor clears it, because the partner's LT0 keep arriving
   for a round trip after our entry and would otherwise let us freeze a mask before its LT1
   arrive. A lane is in the receive mask while its count is 8 or more. A lane marked bad (section
   Lane errors) is never in the mask. In a long lane test, a lane that has a lane event after its
   count reached 8 stays out of the mask until the lane test ends. Events before that do not drop
   it, because every lane fails blocks while the partner switches from flits to blocks.
3. Freeze. The side freezes its receive mask together with its cap (MAX_WIDTH) when the mask is
   not empty and either the mask has not changed for LANE_CONTROL.STABLE_BLOCKS blocks (a block is
   four valid cycles of the side's own transmitter) or a good LT2 arrives on any lane. After a
   return from step 4 only the first condition counts, because the partner may already have
   counted our old LT2 toward its end (case C1 of section Model checking). In a long
   lane test only the first condition counts, with 1,024 blocks. A side in LT1 that receives a
   good LT1 with the long flag makes its own lane test long from then on.
4. LT2. The side sends LT2 with the frozen mask and cap. Lane events on lanes outside the frozen
   mask no longer matter. A lane event on a frozen lane sends the side back to step 2, where it
   unfreezes and clears its LT2 counts.
5. End. The side keeps the partner's mask, cap and long flag from the good LT2 blocks it receives
   on frozen lanes. An LT2 with other values replaces them and clears every LT2 count. Each frozen
   lane counts consecutive good LT2 that carry the kept values, and any other block or lane event
   on that lane clears its count. The side also counts the LT2 it sends from the first good LT2 it
   received. Once every frozen lane has counted 8, this run stays reached, as the run of TS2 does
   in config, and lane events no longer send the side back to step 2, because the partner's flits
   can follow its last LT2 within one block time (case C2). The lane test ends when the run is
   reached and the side has sent 16.

At the end both sides decide the width from the same two frozen masks and caps (section Width
decision). The side finishes the LT2 block in progress, switches its transmit and receive
gearboxes to the new width and group, and goes on to polling (from detect) or to the lock step of
recovery, where TS1 and TS2 are exchanged at that width. The gearboxes take the new width a few
cycles after the last block has been sent, while the lanes still carry blocks, so no flit beat
is split by the switch. If no group is usable the lane test
fails: from detect the link goes back to detect quiet, and in recovery it is surprise link down.

A lane test from detect that has not ended within 16,384 cycles goes back to detect quiet. The
lane test of a recovery runs under the recovery timer.

The partner's LT2 tail keeps arriving for a round trip after it has left its lane test, and so
do its LT0. Only LT1 restarts a lane test. A good LT1 on an active lane in polling, config, L0 or
either step of recovery means that the partner has started a lane test, and the port goes to its
own (from L0 through a new recovery). LT2 and LT0 are ignored outside the lane test.

Example: P's receiver on lane 5 has lost lock at x8 in L0. P sees some active lanes lost and
enters recovery, which starts with a lane test. Its LT1 arrive on Q's active lanes and take Q to
its own lane test. Each side counts lanes 0 to 7 good after 8 blocks, except that P never counts
lane 5. After 16 blocks without a change P freezes 0xDF and sends LT2, Q freezes 0xFF on the
first LT2, and both end with the masks 0xDF and 0xFF. Lanes 0 to 3 form the widest usable group,
so both go on at x4 on group 0, and lanes 4 to 7 carry LT0 from then on.

Width decision
~~~~~~~~~~~~~~

A lane is usable when it is in both frozen masks, because lane k is the port's receive lane and,
through the partner's mask, its transmit lane. The cap is the smaller of the two frozen caps. The
width is the widest of x8, x4 and x2 that the cap allows and for which a group has every lane
usable, and the group is the lowest-numbered such group. No usable group is a failed lane test.
The function is the same on both sides, so two sides that froze the same two masks and caps always
agree.

.. list-table::
   :header-rows: 1

   * - Own mask
     - Partner mask
     - Caps
     - Width, group
   * - 0xFF
     - 0xFF
     - 8, 8
     - x8, 0
   * - 0xDF
     - 0xFF
     - 8, 8
     - x4, 0
   * - 0xFE
     - 0xEF
     - 8, 8
     - x2, 1
   * - 0xFF
     - 0xFF
     - 4, 8
     - x4, 0
   * - 0x55
     - 0xFF
     - 8, 8
     - none

Triggers
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Event
     - Where
     - Action
   * - Some, not all, active lanes lost (``valid`` low or ``elec_idle`` high) for 4 consecutive
       cycles
     - L0, recovery
     - recovery, or back to the lane test of the recovery in progress
   * - Every active lane lost for 4 consecutive cycles
     - L0, recovery
     - surprise link down
   * - Any active lane lost for 4 consecutive cycles
     - polling, config
     - back to the lane test
   * - Good LT1 on an active lane
     - polling, config, L0, recovery
     - lane test (from L0 a new recovery)
   * - A lane's corrected symbols exceed LANE_ERROR.LIMIT in a window (default build)
     - L0
     - the lane is marked bad, then recovery
   * - REPAIR_ENABLE and a wider group good in both views for REPAIR_TIME
     - L0
     - recovery
   * - RETRAIN written
     - L0
     - recovery
   * - RECOVERY_RUN consecutive uncorrectable flits
     - L0
     - recovery, counted toward the long lane test
   * - No run of 8 TS1 or TS2 within 2,048 cycles of entering the lock step
     - polling, recovery lock step
     - back to the lane test, the overall timer runs on

Active lanes are the lanes of the width and group in use. A recovery from L0 is reported once as
error 14, whatever its trigger. MAX_WIDTH takes effect at the next lane test, so a new cap is
applied by writing RETRAIN after it. RETRAIN outside L0 is ignored.

Width change
~~~~~~~~~~~~

When the link enters L0 at a width other than that of its previous L0 since the port reset, the
port reports error 16 (width change), correctable and unmasked by default, and
LANE_STATUS.OLD_WIDTH keeps the width of that previous L0. The first L0 after a port reset is not
a change. ERROR_COUNT16 counts the changes.

Lane errors
~~~~~~~~~~~

The default build counts FEC-corrected symbols per lane. The flit receiver passes the byte
position of every correction in a flit that passes its CRC to the lane unit, which maps position
i to lane ``w*g + (i mod w)`` at the width in use, adds it to LANE_CORRECTED of that lane
(16 bits, saturating, cleared by a port reset and by LANE_COMMAND.CLEAR_COUNTS) and to the lane's
count in the current window. Windows are LANE_ERROR.WINDOW_US microseconds long and follow each
other. A lane whose window count goes above LANE_ERROR.LIMIT (not 0) is marked bad, shown in
LANE_STATUS.BAD_LANES, and the link enters recovery. A lane marked bad stays out of every receive
mask until the mark ends (section Repair). The lite build has no FEC and neither the counters nor
this trigger, and reads its counters as 0.

Bursts of four or more bytes on one lane and a lane with a high bit error rate make uncorrectable
flits instead, in either build, because flit bytes L and L+24 travel on one lane at x8 and share
a codeword. Such a lane is found by the long lane test (section Long lane test).

Repair
~~~~~~

In L0 at a width below x8 each side checks the LT0 blocks on its unused receive lanes with the
good count of the lane test. Its repair view is the set of active lanes and of unused lanes that
are good (count 8 or more), not marked bad. It sends the view in the mask byte of every LT0, and
keeps the partner's view from the last good LT0 it received since entering L0, together with the
partner's cap from that block.

A lane marked bad has its mark end once it has been good on LT0 without a lane event for its
hold-off (a lane event starts the hold-off again, and LT1 and LT2 pause it), which is REPAIR_TIME for its first mark and doubles with each further mark of the same
lane, up to 16 times REPAIR_TIME. Marks are counted until the port is reset.

With REPAIR_ENABLE set, a repair is due when some group wider than the width in use, within both
the own MAX_WIDTH and the partner's cap, has every lane in both views, and this has held without a
break for REPAIR_TIME microseconds. The time is counted in ticks of the port's microsecond
timer, so a repair falls due up to one microsecond (400 cycles) after REPAIR_TIME has passed. The
port then enters recovery, whose lane test finds the wider group. Repair timing starts again at every entry to L0, so a repair that ends at the same
width waits another REPAIR_TIME, and a marginal lane never makes a recovery storm.

Long lane test
~~~~~~~~~~~~~~

A recovery started by the RECOVERY_RUN trigger is counted. The count returns to 0 at every width
change and at the end of every LANE_RECOVERY.WINDOW_US microseconds. When it reaches
LANE_RECOVERY.LIMIT (not 0), the lane test of that recovery is long and the count returns to 0.
A long lane test freezes only after 1,024 blocks with an unchanged mask, and one lane event after
a lane has counted good drops it for the rest of the test, so a lane that keeps lock but corrupts one block in a few hundred is left
out. The side sends the long flag in its LT1 and LT2, and a partner in LT1 that sees it runs long
too. LANE_STATUS.LONG_TEST is high during a long lane test, and the recovery timer allows it
4,096 more cycles.

Timers at each width
~~~~~~~~~~~~~~~~~~~~

Limits that stand for a number of flits but count cycles scale with the flit time, and limits
that count flits but stand for a time are restated as times.

.. list-table::
   :header-rows: 1

   * - Limit
     - Rule
     - x8
     - x4
     - x2
   * - Sending disable flits
     - 16 flits, or 64 flit times
     - 256
     - 512
     - 1,024
   * - TS2 tail in L0 (section Ending the handshake)
     - 16 flit times + 448 cycles
     - 512
     - 576
     - 704
   * - Resend wait of the automatic NAK timeout
     - hold depth x flit time
     - 128
     - 256
     - 512
   * - Automatic NAK timeout before the first sample
     - 800 + hold depth x (flit time - 4)
     - 800
     - 928
     - 1,184
   * - Automatic ack timeout before the first sample
     - the larger of 1,000 and R + N + 64
     - 1,264
     - 1,392
     - 1,648
   * - Automatic ack timeout at a 400-cycle round trip
     - the same
     - 1,056
     - 1,184
     - 1,440

R is ROUND_TRIP, or 400 before the first sample, and N the NAK timeout in effect (Replay, section
NAK timeout). The ack timeout must exceed the round trip plus the NAK timeout at every width, so
that a lost resend is recovered by the NAK timer and not by a second go-back. A fixed 1,000 cycles
falls short of R + N with the 1 us budget (992 cycles at x8 with a round trip of exactly 400, more
with the pipeline's share, and 1,376 at x2), so ACK_TIMEOUT of 0, its reset value, selects this
automatic value. A nonzero ACK_TIMEOUT is used as it is, and the ack timer cannot be turned off. The ack timer of a go-back-N only build
follows the same rule with its own hold depth. The round trip is measured again after each entry
to L0.

RECOVERY_TIMEOUT resets to 8,000 cycles. The longest recovery at x2 with the 1 us wire delay takes
about 1,600 cycles (a lane test of about 800, then 8 TS1 and 8 TS2 of 16 cycles each with the
round trips between them). One restart through the 2,048-cycle lock step limit adds about 3,700,
which gives 5,300, and the rest is margin. The training timeouts of polling and config stay at
16,384 cycles.

Latency and width change time
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The requirements allow an idle-link posted write at x8 at most 48 cycles from its AXI accept to
the first PIPE beat of its flit, and a partner write at most 40 cycles from the last PIPE beat of
its flit to AW valid (Test plan, section Measurements). These bounds apply once the partner has
been seen in L0 (section L0).
Below x8 the packer's slot lasts one flit time, so a write whose region is complete waits up to
one flit time less one cycle for the next slot start, where at x8 it waits up to 3 cycles. The
stages after the packer carry the cycles between strobes as idle, so they take the same number of
cycles at every width, and the transmit gearbox puts the first part of beat 0 on the lanes as soon
as the beat arrives. The transmit bound therefore grows by the flit time less 4. The receive path
starts when the last beat of the flit is in. From there the receive gearbox hands over the
completed beat as at x8 and the flit receiver, the hold buffer and the master run at one step a
cycle, so the receive bound does not change.

.. list-table::
   :header-rows: 1

   * - Width
     - Flit time
     - AXI accept to first PIPE beat
     - Last PIPE beat to AW
   * - x8
     - 4
     - 48
     - 40
   * - x4
     - 8
     - 52
     - 40
   * - x2
     - 16
     - 60
     - 40

A width change or a repair takes the link through one recovery. Its time runs from the lane event
to the later of two points, the first payload or NOP flit that the port puts on its lanes at the
new width and the partner's entry to L0 at that width. The lane event is the cycle in which a lane
goes idle or out of lock, the cycle in which a lane is marked bad, or the cycle in which a repair
becomes due. We call the side that sees the event A and the other side, which joins on A's LT1, B.
The bound adds up the steps of section Lane test and of the two recovery steps, with these terms.

.. list-table::
   :header-rows: 1

   * - Term
     - Meaning
   * - R
     - wire round trip in cycles, the two directions' latencies at four cycles a flit (32 at
       8 flits, 400 at 100 flits)
   * - S
     - LANE_CONTROL.STABLE_BLOCKS (reset 16)
   * - F0, F
     - flit time at the old and at the new width (4, 8 or 16 cycles)
   * - D
     - 4 for a lost lane, which must stay lost that long, and 0 for a mark or a repair
   * - P
     - 16 cycles for the two sides' pipelines on each crossing of the wire. A training flit takes
       about 10 cycles from its slot start to PIPE and 4 from its last beat to the link state
       machine.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - A sees the event, finishes the flit in progress and starts sending LT1
     - D + F0 + 8
   * - A's first LT1 reaches B, which enters its lane test on one good block
     - R/2 + P + 4
   * - B's LT1 reach A. A counts 8 good blocks on each lane, keeps the mask for S blocks and
       freezes. B has frozen no later on its own count, and its LT2 arrive by then.
     - R/2 + P + 32 + 4S
   * - A's first LT2 leaves after the block in progress and reaches B. B sends 16 LT2 from that
       one and ends after the block in progress.
     - R/2 + P + 72
   * - B's first TS1 at the new width leaves after the switch gap and up to one slot, and reaches
       A. A counts 8 and enters the config step.
     - R/2 + P + 4 + 9F
   * - A's first TS2 leaves up to one slot later and reaches B, which by then is in its config
       step. B receives 8 and sends 16 from the first, and enters L0.
     - R/2 + P + 17F
   * - The port's first payload or NOP flit reaches its lanes
     - P
   * - Sum
     - D + F0 + 2.5R + 4S + 26F + 216

A finishes each step before B does, so the sum also bounds the case where A is the port.
At the reset value of STABLE_BLOCKS the bounds are as follows.

.. list-table::
   :header-rows: 1

   * - Change
     - D
     - F0
     - F
     - 8-flit round trip
     - 100-flit round trip
   * - Lane lost at x8, to x4
     - 4
     - 4
     - 8
     - 576
     - 1,496
   * - Lane marked bad at x8, to x4
     - 0
     - 4
     - 8
     - 572
     - 1,492
   * - Lanes lost at x8, to x2
     - 4
     - 4
     - 16
     - 784
     - 1,704
   * - Lane lost at x4, to x2
     - 4
     - 8
     - 16
     - 788
     - 1,708
   * - Repair from x4 to x8
     - 0
     - 8
     - 4
     - 472
     - 1,392
   * - Repair from x2 to x8
     - 0
     - 16
     - 4
     - 480
     - 1,400
   * - Repair from x2 to x4
     - 0
     - 16
     - 8
     - 584
     - 1,504

Without the allowances P, the switch gaps and the slot and block alignments, the sum at x2 and the
100-flit round trip is 2.5R + 4S + 100 + 24F, or 1,548 cycles. This is the recovery of about 1,600
cycles from which RECOVERY_TIMEOUT is derived in section Timers at each width. With the allowances
it is 1,708, and a restart through the lock step limit still leaves it well inside 8,000.

A repair becomes due once the wider group has been in both repair views for REPAIR_TIME. A healed
lane enters its receiver's view 36 cycles after it regains lock (8 good LT0 and one block of
alignment), and the other side's view one LT0 and one crossing later (R/2 + P + 4). We also allow
one microsecond (400 cycles) for a timer that counts whole microseconds. From the cycle the lane
fault ends, a repair therefore reaches L0 at the new width within L + 56 + R/2 + REPAIR_TIME +
400 cycles plus the repair's bound above, where L is the PHY's lock time.

Model checking
~~~~~~~~~~~~~~

``model/lane_test.m`` is a Murphi model of the lane test on both sides, P and Q, checked with
rumur by ``make model``. Each side runs LT1, LT2 and the end of section Lane test with its good
counts, frozen mask and cap, the partner's mask, cap and long flag kept from LT2, its LT2 counts
and the count of LT2 it sent. Each lane and direction is a channel that holds the blocks on the
wire. The lock step and config are one step with TS1 and TS2 left out. That step completes when
the partner has the same width and group and every lane of it works both ways, and the side is
then in L0. It goes back to the lane test on a good LT1 on an active lane, on a lost active lane
and at the lock step time limit. A side past its lane test sends flits on its active lanes, which
reach a partner still in the lane test as lane events once its LT2 tail has arrived. We scaled
the design down as follows.

.. list-table::
   :header-rows: 1

   * - Chapter
     - Model
   * - 8 lanes, x8, x4 and x2
     - 4 lanes, x4, x2 (lanes 0-1 and 2-3) and x1 (each lane), with caps of 4, 2 and 1 lanes
   * - a lane is good after 8 good blocks
     - after 2
   * - 8 consecutive LT2 a lane and 16 sent
     - 2 and 4
   * - STABLE_BLOCKS, or 1,024 blocks in a long lane test
     - at least one LT1 sent since the mask last changed
   * - a round trip of up to 100 blocks
     - one block in flight a lane and direction, on all lanes in step
   * - timers
     - none. A side sends a block between two receives. A timeout, lock step limit or recovery may
       come at any time.

Every run has at most one fault, which can be any of these: a lane that fails in one direction
(and may heal at any time), a failed block, a lane event, a MAX_WIDTH write, a training timeout
(detect quiet or surprise link down, which the partner sees as every lane lost) or a recovery
from L0, short or long. The lock step time limit needs no fault. It may expire whenever the
partner is not sending LT1 and either sits in LT2 or trains at another width or group.

The model checks three invariants for two sides in L0. Both use one width and group, every lane of
it is in both frozen masks, and it is the width decision of the two frozen masks and caps. A
liveness property asks that from every reachable state both sides can still reach L0, and a state
without any enabled rule is a deadlock. The model has 270,616 states and took 28 s on one thread in
``make model``, on the shared 8-core machine at a load average near 30. Larger models ran past the
five-minute limit there: one block in flight with two faults, and two blocks in flight with one
fault (1,651,141 states, which passed in 219 s on two threads). Left out are the TS1 and TS2
themselves, LT0 and repair, lanes marked bad, the lane and link number bytes, the CRC and every
length of time.

The model found three problems with the first version of the rules, and section Lane test now
carries a fix for each. The first is shown by the cover ``lock steps at two widths``, which is
reached, and the other two failed the liveness property. The model runs with the fixes of the last
two (constants ``RUN_HOLDS`` and ``DROP_SEEN_ONLY``), and either constant set to 0 gives the old
rule and its counterexample.

1. Two sides can leave the lane test at different widths. Q freezes lanes 0 to 3 and sends LT2. A
   failed block on lane 0 sends Q back to LT1, and because lanes 1 to 3 still have their counts,
   the next LT2 from P freezes Q again at once on lanes 1 to 3, before Q has sent any LT1. P has
   meanwhile counted Q's earlier LT2 with lane 0 and ends with them. P decides x4 and Q x2 on
   group 1. The lane count of their TS1 keeps both out of L0, and only the 2,048-cycle lock step
   limit sends them back. The fix is that a side that leaves LT2 freezes again only after
   STABLE_BLOCKS, never on a received LT2. Its LT1 then clear P's LT2 counts, or take P back
   through the LT1 rule. The cover stays reachable with that rule, because the model has no time
   and may hold Q's LT1 back.
2. The side that froze first ends last, in the same block in which the other side's flits reach
   it. If P freezes on Q's first LT2, which takes one way of the round trip, P ends 16 blocks later
   and its flits arrive one way after that. Q counts its 16 LT2 from P's first LT2, which also
   arrives one way after P froze, so both times fall in the same block, and only the gap between
   blocks and flits decides. When Q loses, P's flits are failed blocks on Q's frozen lanes, so Q
   goes back to LT1 and takes P through a new lane test, with the same race again. In a long lane
   test Q drops every lane that the flits reach. The fix is that a run of 8 LT2 that every frozen
   lane has reached stays reached, as the run of 8 TS2 does in config, so that Q then only waits
   for its 16 sent LT2 and ignores blocks and lane events.
3. A long lane test never finds a lane. It starts from L0, and the partner's flits keep arriving
   for a round trip after the LT1 have left. Each one is a failed block, which drops the lane for
   the rest of the lane test, so at x8 every lane is out. The mask stays empty, and the recovery
   ends in surprise link down. The fix is that a lane event drops a lane only after the lane has
   been good in the lane test. The chapter asks for a count of 8 and the model for one good block,
   which is the weaker condition.

Signals to the flit packer
--------------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - High in
   * - ``transmit_enable``
     - polling, config, L0, recovery and while the disable flits are sent, the packer sends a flit
       in every slot
   * - ``training_enable``
     - the same states except L0, the flit is a training flit built from ``training_set_tx``
       instead of a payload or NOP flit
   * - ``training_sent``
     - (from the packer) one pulse per training flit sent, in the cycle after its last beat
   * - ``training_started``
     - (from the packer) one pulse per training flit begun, in the cycle after its first beat
   * - ``transmit_idle``
     - (from the packer and the lane unit) no flit slot in progress and no beat or lane test block
       between the packer and the lane unit's PIPE register, so the core's ``data_valid`` is low
       from the next cycle while nothing new begins
   * - ``beat_strobe``, ``strobe_first``
     - (from the lane unit) the packer moves to its next beat only in a strobe cycle, and
       ``strobe_first`` marks the strobe of beat 0 of a flit slot

With ``transmit_enable`` low the packer sends nothing and the TX lanes are in electrical idle
(during a lane test the lane unit sends its blocks instead). The packer switches between training
and other flits only at a flit boundary. The strobe comes every 1, 2 or 4 cycles at x8, x4 and x2,
and there is none during a lane test, so the packer and the stages after it carry the other cycles
as idle and nothing in the transmit pipeline stalls.
