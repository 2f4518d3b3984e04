Flow control
============

A transmitter sends a TLP only when the receiver has room for it. Room is counted in credits,
separately for the three classes, posted (P), non-posted (NP) and completion (Cpl). A header
credit pays for one TLP of the class and a data credit pays for 16 bytes of payload, so a TLP
with a payload of b bytes takes one header credit and ceil(b / 16) data credits. Each port's
credit manager keeps both directions, the partner's credits for what we send and our own
advertised credits for what we receive.

Initial credits and limits
--------------------------

Both sides give their initial credits in the configuration training flits. An initial value of
zero in a field means that field is infinite, and the sender never checks it. After training,
credits are exchanged as cumulative limits, 8 bits wide for headers and 12 bits for data, which
wrap modulo 256 and 4096. A limit counts every credit the receiver has made available since
training, the initial credit included. The sender keeps a matching cumulative count of what it
has used, and the room left is the limit less the count, taken modulo 256 or 4096.

Transmit side
-------------

The first partner_credit_valid after a port reset gives the partner's initial credits. Each
finite field's limit starts at its initial value and its used count at zero. Later pulses, such
as the one at the end of a recovery, are ignored, because recovery keeps every TLP and credit in
flight.

The order queues see tx_credit_room and the infinite flags for each class. When the arbiter
hands a TLP to the flit packer it reports the class and data units on tx_consume, and the room
shown from the next cycle on includes that use. A TLP never takes more credit than the room
shown.

Received flits carry one credit update each. The credit manager takes an update only from a
good payload or NOP flit whose credit class is P, NP or Cpl. Each field of the update is taken
only if it moves the limit forward by no more than the initial credit of that field, that is,
when (new limit - current limit) mod 256 (or 4096) is at most the initial credit. A stale or
corrupted limit fails this test and is ignored, and a repeated limit is taken without effect.
With an initial credit of 255 headers every value passes the test, which is safe only because
limits arrive in flit order and a resent flit carries the limit current when it is resent.
Updates for an infinite field are ignored. The rule holds because the partner can never have
more room than its initial credit, so its true limit is never further ahead of ours than that.

Receive side
------------

The root complex advertises the credits below. Completion credits are infinite, which is safe
because every read reserves its completion space before it is sent.

========== ============ ============================ ===================================
Class      Headers      Data units                   Buffer
========== ============ ============================ ===================================
P          64           1856                         32 KB RX posted payload
NP         32           32                           one DW for each NP header
Cpl        0 (infinite) 0 (infinite)                 completion buffer, reserved per tag
========== ============ ============================ ===================================

The RX posted buffer stores each payload from the start of a 64-byte beat, so one TLP can waste
up to 48 bytes that its data credits do not pay for. The advertised data credit of a class is
therefore its buffer less 48 bytes per advertised header, in 16-byte units. For the posted class
this is (32768 - 64 x 48) / 16 = 1856. As an example, 30 writes of 512 bytes and 34 writes of 16
bytes take 64 headers and 994 units and occupy 17,536 bytes of the buffer, well inside it.

Our limit of each finite field starts at the initial credit and grows by what the receive queues
release (rx_release) as their entries leave toward AXI. A TLP that the receive checker drops
without queuing it gives its credits back when it leaves the checker.

Credit updates
--------------

Each flit we send carries one credit update in its link control. The classes take turns in the
order P, NP, Cpl, and the turn moves on when update_sent shows that a flit carrying the update
has left. The update carries our current limit of the class. The completion class, being
infinite, carries zero in both fields. A flit lost on the link only delays one class by three
flits, because the next update of that class carries the whole cumulative limit.

Overflow
--------

Every received TLP is reported on rx_consume with its class, data units and wire header in the
cycle after its header enters the receive checker from the unpacker. This is ahead of the
checker's routing stage and the receive queues, which stall while AXI holds the DMA master off,
so credits are counted as TLPs arrive and not as the queues take them. For a finite field the
credit manager compares the TLP with the last limit it sent for the class (the initial credit
before any update). A TLP that needs a header when the header room is zero, or more data units
than the data room, raises ErrCreditOverflow with that TLP's header. Its default severity is
uncorrectable, so the port goes into containment.

The unpacker and the hold buffer ahead of the checker stall only when the checker does. Of the
checker's outputs, only the posted and non-posted queues wait on the DMA master. Each of them,
with the checker's output register in front of it, holds more headers than its class's credits,
and the posted payload buffer holds every data unit advertised. So AXI can stall the checker
only after a TLP beyond the credits has entered it, and that TLP has been counted. For example,
with the DMA master held off and all 64 posted headers and 1856 data units in use, the next
posted write is counted as its header enters and the port is contained while AXI is still held
(``err_credit_overflow_stalled``).

Credit starvation
-----------------

A partner that stops returning credits, or stops acknowledging flits, would otherwise hold the
port's transmit queues, and through them the host's shared write channel, for ever. Each class
therefore has a starvation timer. It counts microsecond ticks while the link is in L0 and the class
has a TLP waiting that cannot leave (tx_class_waiting) or the replay window is full (window_full).
It starts again from zero whenever the class sends a TLP, the link leaves L0 or neither condition
holds, so time spent in recovery never counts. When it reaches control.starvation_timeout_us, the
credit manager raises ErrCreditStarvation, once for each time the timer runs out. Its default
severity is uncorrectable. A timeout of zero disables the timers.

A TLP waits either because the partner's credits do not cover it or because the partner has not
yet been seen in L0, since TLPs go only after its first good payload or NOP flit (Link training and
recovery, section L0). With a working partner the second wait lasts about one wire delay after each
training from detect, which is under 2 us in every listed test and far below the timeout. A partner
whose payload and NOP flits all fail is never seen, and its link ends in credit starvation like one
that withholds credits.

Conservation
------------

The specification states conservation as place invariants of a Petri net, in the sense of the
S-invariant in the thesis on Petri-net asynchronous pipeline synthesis (Chapter 2). Each quantity
below is a place holding tokens. Transitions (sending a TLP, receiving it, freeing its buffer,
advertising the freed space) move tokens between places but never create or destroy them, so
the sum of the tokens over the places listed is the same in every reachable state. Each
invariant is a concurrent assertion in RTL and a check in the testbench.

=================== ============================================================== ==========
Resource            Places                                                          Sum
=================== ============================================================== ==========
credits, per class  room at the sender, in flight, held in our RX queue,           initial
and field           freed but not yet advertised                                    credit
tags                free, outstanding, quarantined                                  256
replay slots        free, unacked flits                                             128
hold slots          free, held flits                                                32
=================== ============================================================== ==========

The credit manager sees the credit places through its own counters. The room at the sender and the
credits in flight together are the last limit sent less the credits consumed. The credits held are
those consumed less those released, that is, the TLPs in the receive checker's stages and the
receive queues. The credits freed but not yet advertised are our current limit less the last limit
sent. The assertions check that each of these lies between zero and the initial credit and that
their sum is the initial credit, modulo the field width. On the transmit side the room shown and
the credits the partner still holds for us sum to the partner's initial credit.
