Replay
======

Each port recovers lost flits at flit granularity. The transmitter keeps every
payload flit it has sent in the replay buffer until the partner acks it. The
receiver writes every good payload flit into the hold buffer at the slot given by
its sequence number, so a flit that fails CRC leaves a hole while later good
flits wait behind it. The receiver NAKs the hole by sequence number and the
transmitter resends only that flit. When selective replay cannot finish the job,
because the resend was lost as well or the hold buffer is full, both sides fall
back to go-back-N.

A flit that fails CRC is discarded whole, including its ack, NAK and credit
fields. Loss and corruption are therefore the same event for replay.

Sizes and fields
----------------

Sequence numbers are 8 bits and all sequence arithmetic is modulo 256.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Default build
     - Lite build
   * - Replay buffer
     - 128 flits, 1R1W, one flit per access
     - 128 flits
   * - Unacked flits at most
     - 128
     - 128
   * - Receive hold buffer
     - 32 flits, written at slot sequence mod 32
     - two-flit FIFO in flops
   * - Selective replay
     - yes
     - no, go-back-N only

The replay rules use these link control fields of every good flit. NOP flits
carry them as well as payload flits.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning for replay
   * - flit type
     - NOP, payload or training
   * - sequence
     - payload flit: its own sequence number. NOP flit: S, the next sequence number the sender will use
   * - ack
     - E - 1, the last sequence received in order
   * - NAK kind
     - none, selective, go-back-N or repeat (code 3)
   * - NAK offset
     - selective: NAKed sequence minus (ack + 1). Go-back-N and repeat: zero, the NAK is for E

A flit carries at most one NAK. Because the offset is taken from the ack of the
same flit, the NAKed sequence x is (ack + 1 + offset) mod 256, which always lies
in the receive window [E, E + 32).

Transmitter
-----------

The transmitter keeps A, the oldest unacked sequence, and S, the next new
sequence. The flits [A, S) are in the replay buffer. Per replay slot it also
keeps a NAKed flag and a resend request bit, both cleared when the slot is
acked.

.. list-table::
   :header-rows: 1

   * - Event
     - Rule
   * - Ack a received
     - Taken only if d = (a - (A - 1)) mod 256 lies in [1, S - A]. Then A moves forward by d and the NAKed flags and requests of the retired slots are cleared. With d = 0 the ack repeats the last one and is ignored. Any other value is stale and is ignored.
   * - NAK received
     - Processed after the ack of the same flit. Taken only if x lies in [A, S), otherwise ignored.
   * - Selective NAK of x, first
     - Set the NAKed flag and the resend request of x.
   * - Selective NAK of x whose NAKed flag is set, or go-back-N NAK of x
     - Go back from x. The resend pointer is set to x, and the NAKed flags and requests of x to S - 1 are cleared.
   * - Repeat NAK of x
     - If the NAKed flag of x is clear, as a first selective NAK. Otherwise ignored. A repeat never goes back.
   * - Ack timer expires
     - Go back from A, as above, also when a go-back NAK is taken in the same cycle.
   * - Ack moves A past the resend pointer
     - The pointer moves to A, or stops when A = S.
   * - Flit boundary
     - Send, in this order of priority: the oldest requested slot in [A, S), the flit at the resend pointer, a new flit if S - A < 128, a NOP carrying S.

The ack window must be checked exactly as written. A full window of 128 flits
gives an ack step of exactly 128, which this rule takes and a compare against
half the sequence space would reject.

Resend requests are a bit per replay slot, searched from A by a priority
encoder, rather than a FIFO of sequence numbers. A NAKed flit can be acked
before its resend leaves, and a FIFO entry for it then holds a place that a later
NAK needs (case M1 below). A bit is simply cleared with its slot.

Receiver
--------

The receiver keeps E, the next sequence expected in order, and U, the oldest
sequence the unpacker has not read. The receive window is [E, U + 32). A hold
slot is free only after the unpacker has read it. Per hold slot the receiver
keeps a valid bit and a NAK state of idle, pending or sent.

.. list-table::
   :header-rows: 1

   * - Good flit received
     - Rule
   * - Payload x, (x - E) mod 256 of 128 or more
     - Older than E. A duplicate, dropped.
   * - Payload x in the window, slot already valid
     - A duplicate of a held flit, dropped.
   * - Payload x in the window, slot free
     - Written at slot x mod 32, NAK state set to idle. Each free slot in [E, x) whose NAK state is idle becomes pending. E then moves past every valid slot.
   * - Payload x ahead of E but beyond the window, E itself included when the unpacker lags by 32 flits
     - Dropped without an ack. The receiver enters go-back-N.
   * - NOP with next sequence N
     - Every free slot in [E, N) that lies in the window and whose NAK state is idle becomes pending. (N - E) mod 256 lies in [0, 128], and 128 means a whole window was lost, so the value 128 counts as ahead.

The receiver applies these rules only in L0 and drops every payload and NOP flit
that arrives in training or recovery. After a port reset the partner goes on
sending its old stream until it sees the port's training flits, and those
sequence numbers belong to the state the reset cleared. Taken in polling, they
would start go-back-N or mark holes, and the first flits after L0 would NAK
sequences the partner never sent. A partner that reaches L0 first may send new
flits while the port is still in config. The port drops those as well, and they
are recovered as lost flits once a later flit or NOP reveals them in L0.

At each flit boundary of its own transmitter the receiver sends ack E - 1 and at
most one NAK, chosen from the NAK table as the oldest pending sequence in the
window. The chosen sequence turns from pending to sent. A pending NAK is sent
once. A sent NAK returns to idle only when its flit arrives, so one loss of a
flit gives one selective NAK, however many NOPs reveal the hole afterwards.

The NAK itself can be lost, and the receiver cannot tell that from a lost
resend. So when the NAK of E has been sent and E has not arrived within the NAK
repeat time, the receiver sends a repeat NAK of E (NAK kind 3, offset zero), once
for the current E. The receiver keeps two flags for it, repeat pending and
repeated, which belong to the current E only. Both are cleared when E moves, when
the receiver enters go-back-N and in recovery. E is the oldest hole, so a pending
repeat goes ahead of every pending selective NAK. In go-back-N the go-back-N NAK
is the only NAK that can be selected.

The transmitter takes a repeat of x as a first selective NAK when the NAKed flag
of x is clear, and ignores it when the flag is set, because the first NAK then
arrived and its resend is either on the way or lost. A repeat never makes the
transmitter go back. The go-back stays with the go-back-N NAK of the NAK timer or
of a full hold buffer, as the requirements ask, so a lost resend still costs a
go-back. A lost NAK now costs the repeat time and one resend instead.

A go-back that covers x also clears the NAKed flag of x (an ack timer expiry, or
the go-back from A after recovery). A repeat of x that arrives after such a
go-back is taken as a first NAK, and x then goes out once more from its request
beside the copy of the go-back. That costs one flit slot, and the receiver drops
the extra copy. It also recovers a go-back copy of x that was lost, so we keep it.

Example. Flit 40 is lost, flit 41 reveals the hole, and the NAK of 40 goes out
in the receiver's next flit, which is lost as well. The transmitter goes on
sending 42, 43 and so on, which wait in the hold buffer. After the repeat time
the receiver sends a repeat NAK of 40. The NAKed flag of 40 is clear, so the
transmitter resends 40 from its request, and E moves past the held flits when it
arrives. Had the first NAK arrived and only the resend been lost, the flag would
be set, the repeat would be ignored, and the hold buffer would fill and start
go-back-N as before.

The repeat time T must let the repeat and its resend arrive before the hold
buffer fills. Counted in flits from the time E was due, with R the round trip
from a NAK leaving the receiver to the resend arriving and k the unpacker's lag,
the NAK leaves by flit 2, the repeat by 3 + T, the resend arrives by 4 + T + R,
and flit E + 32 - k starts go-back-N at 32 - k. The repeat therefore helps only
while T <= 27 - R - k, that is NAK_REPEAT <= 4 x (27 - R - k) cycles. For the
second of two holes d flits apart whose first NAK arrived, E reaches it only when
the first resend arrives. The timer is therefore not restarted when E moves onto
a hole whose NAK is already sent, and counts about the age of the oldest
unanswered NAK. Were it restarted there, the repeat would need 2R + T + 6 < 33 + d,
which fails at R = 8 for T of 12 flits or more. A repeat
that goes out too early costs one NAK field when the first NAK has arrived, and
one flit slot after a go-back as above. NAK_REPEAT resets to 32 cycles (8
flits). That leaves 8 flits between the NAK and its repeat, so that one burst on
the reverse link rarely takes both, and it works up to a round trip of 19 flits.
The testbench's link partner sends and takes repeats with the same time, and
the replay unit testbench also runs the repeat between two replay engines
(``make test ONLY='^replay$'``). At the 100-flit round trip of the
specification's budget neither the repeat nor the resend of a first NAK arrives
before the 32-flit hold buffer fills, so every loss there ends in go-back-N
(design review, case 12).

Timers
------

.. list-table::
   :header-rows: 1

   * - Timer
     - Runs while
     - On expiry
   * - Ack timer (transmitter)
     - S differs from A and A has not moved
     - go back from A
   * - NAK timer (receiver)
     - a NAK is in state sent, or a go-back-N NAK was sent, and E has not moved
     - in normal mode enter go-back-N. In go-back-N repeat the go-back-N NAK.
   * - NAK repeat timer (receiver)
     - in L0 and not in go-back-N, NAK_REPEAT is not 0, the NAK of E is in state sent, and the repeat of E is neither pending nor done. E moving onto a hole whose NAK is sent does not restart it.
     - the repeat of E becomes pending

Apart from the repeat, a sequence is NAKed a second time only by the go-back-N
NAK of the NAK timer or of a full hold buffer. The NAK timer must be longer than
the NAK round trip, or every selective NAK turns into go-back-N. All three
timers are correctness-neutral, since the models let them expire at any time
their condition holds.

NAK timeout
~~~~~~~~~~~

A nonzero NAK_TIMEOUT is the NAK timeout in cycles. At 0, its reset value, the
receiver takes an automatic timeout from the round trip that the transmit half
of the same port measures. We made the
timeout follow the link because a fixed value has to cover the 1 us budget, and
on a short link it then waits far longer than a NAK and its resend can take.

The transmit half times one new payload flit at a time. While no sample runs, a
new flit (never a resend) with sequence s starts one in the cycle it is counted,
and the sample ends when an ack that covers s is taken. The cycles in between
are the sample. A sample is dropped when a NAK or an ack timer go-back is taken
while it runs, or when the link leaves L0, because the ack of s may then wait
for a resend. ROUND_TRIP holds the largest sample since the link last entered
L0, from training or from recovery, reads 0 until the first one and saturates at
0xFFFF. The value therefore only grows while the link stays in L0, and it never
falls below the true round trip of flit out, receipt by the partner and ack
back. A lost ack makes a sample a flit longer, which only lengthens the timeout.

The automatic timeout is ROUND_TRIP + ResendWait + 64 cycles. ResendWait is the
longest a resend can wait at the sender behind the other resends of one burst,
the hold depth at the cycles of a flit at the width in use (128 cycles at x8 in
the default build, 8 in the lite build, twice and four times that at x4 and x2). The 64 cycles cover the stages by which the NAK path is longer than
the ack path, such as the NAK check two cycles after capture, the resend pick
and the wait for the partner's next flit slot. Until the first sample after an
entry to L0 the automatic timeout is 800 cycles at x8, which covers the 1 us
budget, and 800 + hold depth x (flit cycles - 4) at lower widths. A
receiver whose own transmitter has sent no payload flit since then keeps that
value. The sum saturates at 0xFFFF and is registered for timing, so a larger
round trip takes effect one cycle after ROUND_TRIP grows.

.. list-table:: Automatic NAK timeout, default build
   :header-rows: 1

   * - Link
     - ROUND_TRIP
     - Timeout
   * - replay unit testbench, channel delay of 4 flit slots each way
     - 37
     - 229
   * - replay unit testbench, channel delay of 8 flit slots each way
     - 69
     - 261
   * - 1 us budget
     - 400
     - 592

An early expiry costs only throughput. The receiver falls back to go-back-N and
NAKs E, the sender resends from E, and every flit that then arrives twice is
dropped by its sequence number, either as older than E or as a copy of a held
flit. This is why the timeout may be short while the round trip is still being
learned, and why a lost ack that stretches a sample does no harm. The models
already let the NAK timer expire in any cycle in which it runs.

Go-back-N fall-back
-------------------

The receiver enters go-back-N when the NAK timer expires or a payload flit
arrives beyond the window. It clears the valid bits of every held slot in
[E, U + 32), keeps the flits in [U, E) for the unpacker, sets a go-back-N NAK
for E pending and keeps its NAK table. While in go-back-N it sends no selective
NAK, ignores NOP reveals and accepts only flit E. Flit E arriving without a free
slot sets the go-back-N NAK pending again. Flit E arriving with a free slot is
accepted and ends go-back-N.

Keeping the NAK table across the fall-back is a decision the message model
forced (case M2). A NOP that was sent before the transmitter went back reveals
the same holes again after E arrives, and without the table it would NAK them a
second time.

A lost resend is found only when a flit arrives beyond the full hold buffer or
the NAK timer expires (or by a repeat after a go-back, as above). In the default
build the automatic NAK timeout exceeds the round trip by 192 cycles (48 flits), so under back-to-back traffic the hold buffer fills first. The
go-back then resends the 32 flits of the window and every flit sent while the
go-back NAK was on its way, so at a round trip of 8 flits a lost resend costs
about 45 flit slots, where a lost flit whose resend arrives costs one. Without
the repeat NAK a lost NAK costs the same go-back.

A held flit that was dropped by the fall-back and whose resend is then lost is a
new loss, and it is NAKed selectively once more. The transmitter may still hold
the NAKed flag of that flit from the first loss, in which case the NAK counts as
a second NAK and the transmitter goes back from that flit (case M3). This costs
throughput only and is accepted.

Recovery and the lite build
---------------------------

Recovery keeps A, S, E, U, the replay buffer and the hold buffer contents in
[U, E). It clears the held flits, the NAK table, the three timers, the repeat
flags and the go-back-N state, since the link may have lost anything in flight. A payload flit that
arrives during recovery is dropped, and the partner sends it again when it goes
back from A after its own recovery. After recovery the transmitter goes back
from A. To the replay rules a recovery is a loss of every
flit in flight, which the models cover.

The lite build has no hold buffer and never sends a selective NAK. Its two-flit
FIFO in front of the unpacker follows the free-slot rule, so the receive window
is [E, U + 2). Any payload flit other than E that is ahead of E, and flit E when
the FIFO is full, put the receiver into go-back-N.

Receive pipeline
----------------

The replay engine sees a checked flit as a two-cycle burst of 1024-bit beats.
Every register below is read at the start of a cycle and written at its end.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Reads
     - Writes
   * - C0
     - sequence check, first beat
     - E, U, go-back state, valid bits, NAK table
     - valid bit and NAK state of the slot, first half of the slot, E, pending NAKs, go-back state
   * - C1
     - second beat
     - nothing
     - second half of the slot
   * - any
     - unpacker
     - E, U
     - reads the first half when U differs from E, the second half one cycle later, then clears the valid bit and increments U
   * - boundary - 1
     - NAK select
     - E, U, NAK table, repeat state
     - the selected sequence register and a repeat flag, E itself when a repeat is pending
   * - boundary
     - NAK sample
     - E, U, NAK table, repeat state, selected sequence
     - ack E - 1 and the NAK into the outgoing link control, NAK state or repeat state to sent

There is no stall and no bypass. E and U are registered, so the check stage uses
the U of the previous cycle and may see a window one slot short, which is safe.
The hold buffer's write address is chosen by the second-beat register, between
the slot of the arriving flit and the slot held from the cycle before. The window
check therefore reaches only the write enable, and not the address pins of every
RAM tile.
A variant of the pipeline model that bypasses the increment of U into the window
also passes. It is not used.

The model forced two rules on the NAK sample. At the boundary the packer drops
the selected NAK when the selected sequence is no longer in [E, U + 32) or no
longer pending (case P2). It also drops it when the check stage writes that
sequence in the same cycle, and the write of the NAK state to idle wins (case
P1). The repeat has the same hazard (case P3): sampled in the cycle in which E
arrives, it would name E, the flit that has just arrived, and a transmitter that
never saw the first NAK would resend it for nothing. It is offered only outside
go-back-N and recovery, while its repeat is pending, the NAK of E is in state
sent and the slot of E is not written in the boundary cycle, because a repeat
sampled with the new ack would NAK the flit after the one that just arrived. The
packer reports ``nak_sent`` a cycle after it samples, and the receiver marks as
sent whatever it offers in the cycle of the report. So the offer changes between
a repeat and a selective NAK only through a cycle with neither, and a report in
the sampling cycle or the next one always marks the kind that went out. A
pending repeat withdraws the selective NAK on offer, so the repeat keeps its
priority. A repeat that falls due in the cycle after a selective NAK was sampled
withdraws it only after the report of that cycle has marked it sent. Withdrawn
earlier, the NAK would stay pending and go out a second time, and the
transmitter would go back.

A fall-back in the cycle between the two beats of a held flit clears its valid
bit. The second beat is then written into a free slot, which is harmless because
the next owner of the slot writes both halves before the unpacker can read it.

Transmit pipeline
-----------------

The transmit half reads A, S and its per-slot tables in one cycle and writes
them back a cycle or two later. A good flit's ack and NAK are captured in the
cycle its first beat reaches the engine (C0). The partner's flits come as
two-cycle bursts, so at most one control flit is captured every two cycles. Every
register below is read at the start of a cycle and written at its end.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Reads
     - Writes
   * - C0
     - capture
     - ack, NAK kind and offset of the flit
     - control register
   * - C1
     - ack check
     - control register, A, S
     - A, NAK register with x = ack + 1 + offset
   * - C2
     - NAK check
     - NAK register, A, S, NAKed flags
     - first NAK: NAKed flag and request of x. Go-back: resend pointer and the clear register
   * - C3
     - go-back clear
     - clear register, S
     - NAKed flags and requests of the clear register's sequence to S - 1
   * - any
     - resend pick
     - requests, A, S
     - pick register, the oldest requested sequence in [A, S)
   * - any
     - resend start
     - pick register, requests, A, S, clear register, resend pointer
     - reader, the picked request cleared or the pointer stepped
   * - resend
     - reader
     - replay buffer row 0 at the start, row 1 once the packer has taken two beats
     - nothing
   * - slot start + 1 to + 4
     - new flit
     - S at the slot start
     - S at + 1, row 0 at + 2, row 1 at + 4

The ack timer expires in a cycle in which no ack is taken and restarts from A,
also when a go-back NAK is checked in the same cycle. There is no stall and no
bypass. The NAK check sees the A that its own ack left, because the ack was
checked a cycle earlier and the next control flit is captured two cycles later
at the soonest.

The resend pick is found a cycle ahead, so it may be out of date when it is used.
The model forced two checks at the resend start (cases T1 and T2). The pick is
used only if its request is still set and it still lies in [A, S), and never in
the cycle in which a go-back clear lands. Otherwise the reader takes the flit at
the resend pointer. An ack that passes the pointer moves it to A in the same
cycle.

A resend that has started is sent whole, even when its flit is acked while it
waits for the slot start or is being sent. Its replay slot cannot be rewritten
before the resend ends, because a resend offered at a slot start goes ahead of a
new flit, and the reader only starts a flit in [A, S), whose slot differs from
that of the new flit being written.

Model checking
--------------

Three Murphi models are checked with rumur by ``make model``. All use 3-bit
sequence numbers. A full transmit window of 4 keeps the ratio of the real design,
half the sequence space, so the ack step of exactly half the space is reached.
The message model holds 2 flits, the smallest receive window that can hold a flit
behind a hole, and 4 + 2 stays within the 8 sequence numbers as 128 + 32 stays
within 256. The receive pipeline model holds 4 flits, so that several holes, NAKs
and writes meet in one cycle. The transmit pipeline model has a replay buffer of
4 flits, one per slot of the window, and its partner receiver holds 2.

.. list-table::
   :header-rows: 1

   * - Model
     - Contents
     - States
     - Run time, one thread
   * - replay_message.m
     - transmitter, receiver with unpacker, two channels of two flits each that deliver in order or lose any flit, all three timers free to expire, the repeat NAK of E
     - 1,511,719
     - 143 s
   * - replay_pipeline.m
     - receive pipeline cycle by cycle with hold valid bits and halves, NAK table, go-back-N, unpacker and the packer's NAK select and sample. The partner may start a payload flit 2 behind to 3 ahead of E or a NOP 0 to 4 ahead in any cycle after a burst ends.
     - 3,105, with the NAK repeat timer free to expire
     - 1 s
   * - replay_transmit.m
     - transmit pipeline cycle by cycle with A, S, NAKed flags, requests, the replay buffer's two rows per slot, the capture, NAK, clear and pick registers, the resend pointer and reader and the packer's four-cycle slots. The partner is a receiver at message level. In any cycle after a burst it may send an ack, a go-back-N NAK or a repeat NAK of E once a hole is known, or a selective NAK of any missing flit it knows of, and every flit may be lost. The ack timer may expire in any cycle with flits unacked.
     - 204,746
     - 107 s

The run times are those of one run of ``make model`` on this revision, with the
verifier built for one thread (``THREADS`` in the model Makefile), on an 8-core
machine whose one-minute load average fell from 23 to 9 during the run (270 s of
wall time and 249 s of processor time for all three). Each model is within the
five-minute limit there. A later run of ``make model`` that includes the lane
test model of the Link training and recovery chapter (section Model checking)
took 329 s of wall time and 261 s of processor time on one thread at a load
average near 30, of which the replay message model took 173 s and the lane test
model 28 s. Without the repeat the three models had 833,445, 2,171 and 162,987
states. The in-flight variant of the transmit model was not rerun with the
repeat.

All models check that nothing is lost, duplicated or delivered out of order.
For that check each flit carries its number modulo 16, which the receiver
compares with its own count. The receive side models also check that every hold
slot and half has one owner and is never written while unread, that a missing
flit is NAKed at most once per loss, and that a valid slot has no NAK state. The
message model and the transmit model treat an ack other than a repeat or a
forward step, a NAK outside [A, S), a NOP more than a window ahead and a payload
flit whose number aliases as errors.

The transmit model also checks the replay buffer and the tables. A new flit is
written only into a slot whose flit has been acked, no slot is rewritten while a
resend reads it, and a resend reads both rows of its own flit. The NAKed flags
and requests are set only on unacked slots, and a request implies its NAKed
flag. Beside the pipeline's requests the model keeps them as the message rules
do, with the go-back clear in the cycle of the restart, and a resend taken from a
request must also be owed by those rules. The two sets must agree whenever no
clear is pending.

Deadlock and livelock are checked with a liveness property. From every reachable
state of the message model a state must be reachable in which everything sent
has been acked and read. From every reachable state of the receive pipeline
model a state must be reachable in which the pipeline has drained and go-back-N
has ended, and of the transmit model one in which every flit sent has been
received and acked, no resend is under way and neither side is in go-back-N.
Each model rotates all numbers after every step so that A or U is zero, which
divides the states by 16.

The models leave out the following. Data flows in one direction and the reverse
channel carries only acks and NAKs. Credits, training flits and retraining are
not modeled. The channels of the message model hold two flits each, so a round
trip is short. The receive pipeline model does not contain the transmit side,
and lets flits arrive back to back, which is faster than the link rate. The
transmit pipeline model delivers a flit to its partner in the cycle its last
beat leaves and lets the partner's control flit reach the capture register in
the cycle it is made, so no flit is in flight on either channel. Its partner
keeps no NAK table and may send a selective NAK of a known hole again, which
covers the NAKs of a real receiver and more. A variant that holds the partner's
control flit in a one-flit channel for any number of cycles, so that acks and
NAKs arrive late and out of step with the resends, passed every check with
1,340,344 states in 689 s on one thread. It is kept out of ``make model`` because
it runs past five minutes. Recovery, the ack timer's counter
and the packer's choice between TLP regions are not modeled. No timer length is
modeled either. The message and receive pipeline models let the NAK timer
expire in any state in which it runs, and the transmit model's partner may send
a go-back-N NAK once a hole is known, so the round-trip measurement and the
automatic NAK timeout needed no change to the models, and they were not rerun
for it. The lite build is
not modeled.

Counterexamples
---------------

Each case was found by a run of one of the models, either of the rules as first
written or of a variant with the faulty rule put back. Variants of the transmit
model without the window check of the pick, without the pointer move on an ack,
without the go-back clear, or with a new flit ahead of a waiting resend were run
as well. The last three fail (pointer outside [A, S), requests that differ from
the message rules, a new flit written into the slot whose acked flit is still
being resent), which shows that the checks reach those rules. Without the window check the model still passes,
because a request is cleared with its ack, so an out-of-date pick is already
caught by the request check. A variant that clears the NAKed flags and requests
of a slot when it takes its next flit, instead of when it is acked, passes too
(485,350 states). So does one in which a go-back NAK wins over an ack timer
expiry in the same cycle, because the liveness property only asks that the timer
can expire again. That rule comes from the progress proof of the transmitter
instead.

.. list-table::
   :header-rows: 1

   * - Case
     - Model
     - Failing sequence
     - Resolution
   * - M1
     - message
     - Flit 0 is revealed missing and NAKed, but its resend was already under way and it arrives. The NAK of 0 reaches a resend FIFO of hold depth, the ack passes 0 before the entry leaves, and two more NAKs overflow the FIFO.
     - resend requests are a bit per replay slot
   * - M2
     - message
     - Flit 1 is lost and NAKed. The NAK timer expires before the resend leaves, the receiver falls back and clears its NAK table, E arrives, and a NOP sent earlier reveals 1 again. The receiver NAKs 1 a second time and the transmitter goes back.
     - the NAK table survives the fall-back
   * - M3
     - message
     - Flit 1 is NAKed and then arrives and is held. The NAK timer drops it, its resend is lost and it is NAKed again. This is a correct second NAK, so an assertion that the transmitter never sees one was removed.
     - accepted, the transmitter goes back from 1
   * - M4
     - message
     - Review finding on the ack step. With the ack window as a half-range compare, an ack of a full window of 4 is reported as an unexpected ack.
     - the [1, S - A] rule
   * - M5
     - message
     - Review finding on NOPs. With a NOP reveal that also marks sent NAKs, a lost flit before idle is NAKed again by the next NOP.
     - reveal marks only idle slots
   * - P1
     - pipeline
     - A NOP reveals 1 to 3 missing. The packer selects 1, and in the boundary cycle flit 1 arrives. Flit 1 is held with its NAK state set to sent, so its slot would later start with a NAK that was never needed.
     - arrival wins, the NAK is dropped
   * - P2
     - pipeline
     - The packer selects x, then E passes x before the boundary. The NAK offset x - E is negative.
     - recheck at the boundary
   * - P3
     - pipeline
     - Flit 0 is lost and NAKed, and the repeat of E = 0 is selected. In the boundary cycle flit 0 arrives and is written, and E moves to 4 past the held flits at the end of the cycle. Sampled then, the repeat would name flit 0, which has just arrived (a variant without the recheck fails with a repeat of a held flit).
     - arrival wins, the repeat is dropped
   * - T1
     - transmit
     - Flit 0 is lost and the ack timer goes back from 0, whose resend starts. A selective NAK of 0, sent before the resend arrived, is then checked and sets the request of 0, and in the same cycle the ack timer goes back from 0 again. The clear lands a cycle later, after the pick register has found the request. In the next cycle the pick resends 0 although the go-back has cleared its request, and the pointer sends 0 as well.
     - the pick is used only if its request is still set
   * - T2
     - transmit
     - Flit 0 is lost and NAKed, and the NAK check sets its request. In the next cycle the ack timer goes back from 0 while the pick register finds the request. The pick is used in the cycle in which the clear lands and resends 0, and the pointer sends 0 again.
     - no pick is used while a go-back clear is pending

Directed tests
--------------

These top-level tests come from the cases above and from the review findings.
Each runs under the scoreboard, which must see every TLP exactly once and in an
allowed order.

.. list-table::
   :header-rows: 1

   * - Name
     - Stimulus
     - Expected
   * - replay_lost_tail
     - lose the last payload flit before the link goes idle, then send NOPs for twice the NAK timeout minus one round trip
     - exactly one selective NAK, one resend, no go-back-N
   * - replay_ack_half_space
     - fill 128 unacked flits, lose every ack across a forced recovery, then deliver an ack of A + 127
     - A moves by 128, no resend after the ack
   * - replay_nop_full_window
     - lose 128 flits in flight, then deliver NOPs carrying S = E + 128
     - the revealed holes in the window are NAKed once each, no flit is taken as old
   * - replay_nak_after_resend
     - NAK flit x while its resend is already under way, deliver the ack past x, then NAK two later flits
     - x is not resent again, both later flits are resent once, no go-back-N
   * - replay_nak_timer_race
     - lose flit x, hold the partner's resend, let the NAK timer expire, then deliver E and a NOP sent before the go-back
     - one go-back-N NAK, no second selective NAK of x
   * - replay_held_relost
     - hold flit y behind a hole, force the fall-back, lose the resend of y
     - y is NAKed once more, the transmitter goes back from y, every TLP arrives once
   * - replay_nak_sample_collision
     - deliver flit x in the cycle in which the packer samples the NAK of x
     - no NAK of x on the wire, the slot of x is free of NAK state when reused
   * - replay_nak_select_stale
     - advance E past x between the NAK select and the flit boundary
     - the NAK is dropped, every NAK offset on the wire lies in [0, 32)
   * - replay_fallback_between_beats
     - expire the NAK timer in the cycle between the two beats of a held flit
     - the slot is freed, the next owner of the slot is delivered intact
   * - replay_beyond_window
     - stall the unpacker for 32 flits, then deliver flit E
     - E is dropped without an ack, one go-back-N NAK, E is accepted after the unpacker resumes
   * - replay_stale_ack_nak
     - deliver a repeat of the last ack and a NAK of a sequence below A
     - both are ignored, no resend
   * - replay_lite_gap
     - lite build, lose one payload flit in back-to-back traffic
     - a go-back-N NAK for E, the two-flit FIFO is never written while unread

The repeat NAK is tested in the replay unit testbench, between two replay engines.
``repeat_lost_nak_32`` loses flit 40 and the flit that carries its selective
NAK, and expects one repeat, one resend of 40 and no go-back-N.
``repeat_lost_nak_32_burst`` loses 40 and 41 together and only the NAK of 41, at
a round trip of about 8 flits, and expects one resend of each, no go-back-N, and
a repeat of 41 (with perhaps an early repeat of 40, which is dropped).
``repeat_lost_nak_0`` does the same as the first with the repeat off and expects
go-back-N. The directed tests of a lost resend with the repeat on, a lost repeat,
case P3, a repeat after an ack timer go-back (design review, case N1) and a repeat
across recovery (case N2) are described in the test plan, section Repeat NAK tests.
Three noisy runs set NAK_REPEAT to 32 or 4 cycles, and the testbench's own copy
of the transmitter rules takes the repeat as section Transmitter gives it.

The round trip and the automatic NAK timeout are tested in the replay unit
testbench, in both builds, with NAK_TIMEOUT at 0 on both engines. Beside the RTL
the testbench keeps the measurement rule of section NAK timeout, with the ack taken
one cycle and the NAK two cycles after capture, and the engine's ROUND_TRIP must
equal it in every cycle. In the testbench a flit leaves in cycle 4k, reaches the
partner d flit slots later, and its ack leaves in the partner's next slot and is
taken one cycle after it arrives, so a clean round trip is 4 (2d + 1) + 1 cycles.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Expected
   * - ``round_trip_clean_delay_4``, ``_8``
     - clean traffic both ways, d = 4 or 8
     - ROUND_TRIP of 37 or 69, the automatic timeout by the rule
   * - ``round_trip_noisy_delay_4``, ``_8``
     - 1,500 flits each way, 2% corrupt flits and bursts
     - ROUND_TRIP follows the rule, is not below the clean value, and some samples are dropped
   * - ``round_trip_nak_timer_delay_4``, ``_8``
     - flit 50 and its first resend lost
     - the go-back-N NAK of side 1 goes out between the automatic timeout and two flit slots
       after it, counted from its first NAK of 50
   * - ``round_trip_entry``
     - the link leaves L0 for 20 cycles and returns
     - ROUND_TRIP is kept outside L0, reads 0 and the timeout 800 after the entry, then the
       clean value

With the NAK left out of the drop rule, both noisy runs fail on the per-cycle
comparison.

Cases T1 and T2 are directed tests of the replay unit testbench instead, in both builds, because
they need the ack timer to expire in a chosen cycle. Side 0 sends flits up to x = 126 and drains
them, then sends x, x + 1 and x + 2, and the channel loses x once. Side 1 NAKs x when x + 1
arrives (go-back-N in the lite build) and acks x - 1 until x comes back. We call N the cycle in
which side 0 checks that NAK.

.. list-table::
   :header-rows: 1

   * - Tests
     - Stimulus
   * - ``transmit_t2_expiry_m2`` to ``transmit_t2_expiry_p4``
     - one run per ack timeout, so that the only expiry falls on each cycle from N - 2 to N + 4
   * - ``transmit_t1_expiry_m2`` to ``transmit_t1_expiry_p4``
     - a first expiry at N - 6 goes back from x, and the resend of x is on the wire at N. The
       timeout written after that expiry places the second one on each cycle from N - 2 to N + 4.

The default timeout is written back after the swept expiry, so no later expiry adds resends. Aim
runs (``transmit_t1_aim``, ``transmit_t2_aim``) find the timeouts, and every run fails if its
expiry did not land where it was aimed. Each run expects the following.

* Once the last go-back from x is checked, x is resent from the resend pointer exactly once, and
  x + 1 and x + 2 at most once each.
* After that go-back a flit in [x, S) is resent from a request only for a selective NAK checked
  later. With the expiry at N - 2 or N - 1 the go-back has already cleared the NAKed flag of x, so
  the NAK is a first NAK (section Transmitter) and x is resent once more from its request.
* Every flit reaches the unpacker of side 1 exactly once and in order.

The sweeps must also reach the hazard: at least one pick refused only because a clear lands in
the T2 runs, and one refused only because its request is gone in the T1 runs (default build).
Beside the RTL, the testbench keeps the transmitter's NAKed flags and requests by the rules of
section Transmitter, with the ack taken one cycle and the NAK two cycles after capture, and every
unit test fails on a resend from a request that these rules do not owe.

With the request check removed (mutant M31), ``transmit_t1_expiry_p3`` fails, and with the clear
check removed (M32), ``transmit_t2_expiry_p1`` and ``transmit_t1_expiry_p4`` fail. The T2 runs do
not need the request check. The reader is idle there, so the resend pointer takes it in the cycle
after the go-back or the cycle after that, and a pick whose request has been cleared only comes
while the reader is busy. The transmitter's assertion ``pick_current`` checks both rules in every
test.
