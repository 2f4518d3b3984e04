Ordering
========

Each port keeps the producer-consumer ordering of posted, non-posted and completion traffic in
both directions. On the transmit side the ordering queues hold the three classes apart and an
arbiter picks the next TLP for the flit packer. On the receive side the receive checker stamps
every request and completion with the number of posted writes that arrived before it, and the
DMA AXI4 master counts the B responses of those writes. A TLP that must not pass earlier writes
waits until its stamp is covered.

Rules
-----

In the table the row is the later TLP and the column the earlier one. The entry says whether the
later TLP may pass. "Must be able to" means that the design never lets the later TLP wait for the
earlier one, in either direction.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Later \\ Earlier
     - Posted
     - Non-posted
     - Completion
   * - Posted
     - no
     - yes, and must be able to
     - yes, and must be able to
   * - Non-posted
     - no, unless IDO is set and the IDs differ
     - free
     - free
   * - Completion
     - no, unless RO is set, or IDO is set and the IDs differ
     - yes, and must be able to
     - free, except that completions of one request stay in address order

The ID of a request is its requester ID and the ID of a completion is its completer ID. The RO
and IDO bits are those of the later TLP. RO does not let a request pass a posted write.

IDs are compared through buckets. The bucket of a TLP is bits 2:0 of its ID, so there are eight
buckets. A TLP with IDO waits for every earlier posted write of its own bucket, which includes
every earlier write with the same ID and possibly some with a different ID. Waiting where the
table says "no, unless" is always allowed, so the bucket is a safe simplification.

Where an entry says "free" the design keeps arrival order, because each class is one queue.

Stamps
------

A stamp (``ikr_stamp_t``) holds two 16-bit counts and a bucket number. ``total`` is the number of
posted writes counted before the TLP, and ``bucket_count`` the number of those in the TLP's own
bucket. Counts are modulo 2^16, and a stamp is covered when ``count - stamp``, taken as a 16-bit
signed value, is zero or positive. At most a few hundred posted writes are ever in flight, far
less than 2^15, so the compare cannot wrap.

A TLP may go on when:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Later TLP
     - Condition
   * - Non-posted, no IDO
     - ``total`` is covered
   * - Non-posted, IDO
     - ``bucket_count`` is covered by the count of its own bucket
   * - Completion, RO
     - always
   * - Completion, IDO and no RO
     - ``bucket_count`` is covered by the count of its own bucket
   * - Completion, neither
     - ``total`` is covered

Once a stamp is covered the waiting entry remembers it, so a count that later runs far ahead
cannot make the compare fail again.

Transmit side
-------------

The ordering queues hold three classes for the flit packer.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Class
     - Headers
     - Payload
     - Fed by
   * - Posted
     - ``Cfg.tx_p_headers`` (32)
     - ``Cfg.tx_p_payload_bytes`` (8 KB)
     - host slave bridge (MWr)
   * - Non-posted
     - ``Cfg.tx_np_headers`` (32)
     - one DW in the header entry
     - host slave bridge (MRd, CfgRd, CfgWr)
   * - Completion
     - ``Cfg.tx_cpl_headers`` (64)
     - ``Cfg.tx_cpl_payload_bytes`` (32 KB)
     - DMA AXI4 master (CplD) and the UR responder (Cpl)

Payload is stored in 64-byte slots, and every TLP starts at a new slot. The posted payload is
accepted beat by beat while a slot is free. Completion payload space is reserved by the DMA AXI4
master before it issues the AXI read, so writing it never stalls for space.

The queues count posted headers as they enter, in total and per bucket of the requester ID. A
non-posted or completion header takes these counts as its stamp when it enters. The arbiter counts
posted TLPs as they leave, in the same way, and a later TLP waits until the leaving counts cover
its stamp. A posted TLP has left when the arbiter has taken it from its queue, because from there
on the packer receives TLPs in the order the arbiter took them.

On the transmit side every request carries the root complex's own requester ID and every
completion the same ID as completer ID, so IDO never finds a different ID there. The arbiter still
applies the full rule.

A class head is eligible when all of the following hold:

* its payload is fully stored (the last beat of a posted write, or every beat of a completion),
* its stamp is covered, as in the table above,
* the partner's credits cover it (header credit and ``ceil(bytes / 16)`` data units, or the
  class's infinite flag), after subtracting what the output queue holds and what left it in the
  previous cycle,
* TLPs are enabled (``tlp_enable``, high in L0 once the partner has been seen there, see Link
  training and recovery, section L0), and the port is not contained.

The arbiter rotates among eligible classes, starting after the class it picked last. A class that
waits for credit is simply not eligible, so it never blocks another class, and a posted write never
waits for a non-posted request or a completion. Credits are consumed (``tx_consume``) when the
packer takes the header. The arbiter counts a TLP's credits itself from its pick until the cycle
after the packer takes it, so ``tx_credit_room`` must show a consumption no later than the second
cycle after it.

The rotation also sets the pace of non-posted requests beside a stream of posted writes. Each
pick of a posted write is followed by at most one non-posted request, so beside 512-byte writes
that leave at one beat a cycle, MRd leave at one per write, about one every 9 cycles at best. A
port that streams host writes therefore fills its 256 tags far more slowly than an idle one.

Each class is one queue, so only its head is looked at. A completion with RO therefore passes
waiting posted writes only when no completion without RO is ahead of it in the completion queue.
The same holds for a non-posted request with IDO. ``tx_class_waiting`` is set for a class whose
head is stored and allowed by ordering but cannot leave, because credits do not cover it or TLPs
are not yet enabled. It feeds the starvation timers and is held low while the link is out of L0
(``link_up`` low) or the port is contained.

Chosen TLPs wait in a two-entry output queue, and the payload order of each goes to the payload
streamer when it is picked. The header at the head of the queue is offered to the packer only when
its first payload beat is already read from the buffer, and the remaining beats follow one per
cycle, so the packer sees no gap once it has taken the header. On an idle port the header of a
posted write is offered 4 cycles after its last beat is stored, and its first beat one cycle after
the packer takes the header.

The second entry is there for short TLPs. A write that the host bridge splits (a 448-byte and a
64-byte part, say) leaves a TLP whose beats all fit in the streamer's FIFO. With a single output
register the next TLP could only be picked after that short TLP's header was taken, and the
streamer then sat idle for the pick and the buffer read, which starved the packer of a full region
and cost a NOP flit. With two entries the TLP after the short one is picked while the short one
waits, and its beats are read behind it. A full queue picks again in the cycle after a hand-over,
because the pick looks only at the registered count of entries. A queue of posted writes of two
beats or more therefore leaves at one beat a cycle, and writes of one beat leave every second
cycle (``back_to_back`` and ``short_back_to_back`` in the arbiter unit test, ``make test
ONLY='^arbiter$'``).

While a TLP is in transfer, the next header is offered together with its final beat, as soon as
the first beat of the next TLP waits behind that final beat in the payload streamer's four-beat
FIFO. The packer takes a header only on its own or in the same cycle as the final beat of the TLP
before it (Flit chapter, section Transmitter), so the hand-over and the final beat always go
together, and a queue of 512-byte writes leaves at one beat a cycle without an idle cycle between
TLPs. A header without payload can go with the final beat in the same way. If the packer takes
neither, both stay on offer. If the link goes down or containment starts, the header is withdrawn
and only the final beat stays on offer.

Example. Three 512-byte writes A, B and C are queued, and A and B wait in the output queue. The
packer takes A's header in cycle 0 and its eight beats in cycles 1 to 8. C is picked in cycle 1,
and B's first beat enters the FIFO while A's last beats drain. In cycle 8 A's final beat and B's
header are taken together, B's beats follow in cycles 9 to 16, and the next write is picked in
cycle 9.

A completion header from the DMA AXI4 master with kind CplD and a status other than successful
completion owns ``ceil(length / 16)`` beats of the completion buffer, like any CplD. The arbiter
sends it as a Cpl without data and the payload streamer skips those beats.

Example. The host writes A (posted), then reads B (non-posted), then writes C (posted). The read
enters with stamp total 1. If the partner has no posted credit, A and C wait, and the read waits
for A because its stamp is not covered. When credit arrives, A leaves, the leaving count becomes 1,
and from then on the read and C compete in rotation. C may go before the read, but the read never
goes before A.

Receive side
------------

The receive checker counts the posted writes it forwards, in total and per bucket of the requester
ID, and stamps every non-posted request (bucket of its requester ID) and every completion (bucket
of its completer ID) with those counts.

The RX posted queue keeps arrival order, and the DMA AXI4 master issues every posted write on one
AXI write ID in that order. The master counts B responses, in total (``b_count_total``) and per
bucket of the write's requester ID (``b_count_bucket``). Because every forwarded write becomes
exactly one AXI write with exactly one B, these counts are the receive-side equivalent of the
leaving counts on the transmit side. A B response means the write is visible to any later access,
so a later TLP may go on when the B counts cover its stamp:

* an inbound MRd is issued on AR only when its stamp is covered (non-posted rules),
* a completed host read is released to the host's R channel by the tag tracker only when the
  stamp of its completions is covered (completion rules).

Posted writes on the receive side wait for nothing but earlier posted writes and the fences below.

MSI and write fences
--------------------

A write into the MSI window (``control.msi_base`` to ``control.msi_limit``, both inclusive) waits
until every earlier write on the port has its B response before its AW is issued. The interrupt
then cannot overtake the data it announces, whatever the fabric does with writes to different
targets. Later writes wait behind the MSI write in arrival order.

With ``control.write_fence`` set, every write without RO waits in the same way for all earlier B
responses. Writes with RO are issued without waiting. The mode costs one memory round trip per
write and is meant for fabrics that do not meet the requirement below.

Requirement on the DMA fabric
-----------------------------

Before the first response, AXI4 does not order the visibility of writes with the same ID to
different addresses. Ikaite-RC issues the partner's posted writes on one write ID in arrival
order and relies on the fabric to make them visible in that order. A fabric that does not, for
example one that routes different address ranges to different memories, must be used with
``control.write_fence`` set, or a consumer can see a flag before the data it guards.

Containment
-----------

While ``contained`` is high the queues act as follows.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Queue
     - Action
   * - TX posted
     - Every queued and every newly arriving write is dropped once its last beat is stored, and
       counted in ``posted_dropped``. A write already offered to the packer but not taken is
       dropped and counted too.
   * - TX non-posted and completion
     - Flushed and not counted. New entries are accepted and dropped. Completion payload space is
       freed as the entries are dropped.
   * - RX posted
     - Headers not yet taken by the DMA AXI4 master are dropped once stored and counted in
       ``posted_dropped``. Their credits are released.
   * - RX non-posted
     - Flushed and their credits released.
   * - Any TLP in transfer
     - A TLP whose header the packer or the master has already taken gets all its beats.
   * - TX payload buffers
     - Not written. A dropped TLP frees its slots at once, without waiting for the payload
       streamer.

A header offered with the final beat of the TLP in transfer is dropped like any other TLP not yet
taken. Its beats, already in the streamer's FIFO behind that final beat, are read and thrown away
once the final beat has gone. No header is offered while contained, and the port reset at the
release clears the streamer.

``posted_dropped`` counts both directions and is cleared only by the port reset. Every posted
write that entered a queue is therefore either sent on or counted.

The packer may never take the rest of a TLP in transfer, because the replay window can be full or
the link on its way to disabled, and only the port reset at the release clears it. The payload
streamer then waits behind that TLP with its orders for at most three more, so drops must not
depend on it. Freeing the slots of a dropped TLP at once frees them out of order, which is safe
only because nothing is written to the buffers while contained. The beats still offered for the
TLP in transfer were all stored before containment, so they cannot be overwritten.
