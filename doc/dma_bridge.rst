DMA AXI4 master
===============

Each port has its own AXI4 master with 512-bit data and 64-bit addresses. It carries out the
partner's posted writes (DMA data and MSIs) and memory reads, and turns the read data into
completions for the transmit side. Writes go out on one AXI write ID in the order they arrived on
the link, and every B response is counted, so that later reads and completions can wait for the
writes ahead of them (see "Ordering"). Reads go out on one AXI read ID, so R data returns in issue
order and completions are assembled one read at a time.

Each link core has its own master. The port's one AXI4 master is the DMA master merge, which joins
the masters of the port's two cores (section DMA master merge). While the port is unbifurcated the
x4 core is held in reset, and the merge carries the x8 core's master alone.

The master sees only requests that the receive checker has accepted. The checker answers a request
outside the DMA window (``control.dma_base`` to ``control.dma_limit``, both inclusive) with an
unsupported-request completion, or drops it if it is posted, so every address here lies inside the
window. The checker also accepts only memory requests of at most 128 DW that do not cross a 4 KB
boundary, so each TLP maps to exactly one AXI burst.

AXI fields
----------

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Field
     - Write (AW)
     - Read (AR)
   * - ID
     - 0
     - 0
   * - ADDR
     - TLP address (DW aligned)
     - TLP address (DW aligned)
   * - LEN
     - ``((addr[5:0] + 4 * length - 1) >> 6)``, at most 8
     - same as write
   * - SIZE, BURST
     - 64 bytes, INCR
     - 64 bytes, INCR
   * - CACHE
     - 0b0010, normal non-cacheable, non-bufferable
     - 0b0010
   * - PROT
     - 0b010, unprivileged, non-secure, data
     - 0b010
   * - LOCK, QOS, REGION
     - 0
     - 0

CACHE is non-bufferable so that a B response comes from the final destination, which the B
counts rely on. Every DMA request comes from a device outside the SoC, so PROT marks it
non-secure and unprivileged, and a TrustZone filter can refuse it. The TLP's NS (no snoop) bit is
a different attribute and has no effect on the AXI request.

Writes
------

An inbound MWr becomes one AW and ``LEN + 1`` W beats. The payload, stored from byte 0, is rotated
to the byte lanes of its address. Strobes follow the byte enables: the first DW carries the first
DW byte enables, the last DW the last DW byte enables (for a one-DW write only the first), and the
DWs between carry all four. Lanes outside the payload have their strobe low.

Writes are issued strictly in arrival order. The W beats of a write are formatted into a two-beat
W buffer as soon as its payload arrives, ahead of its AW, and the AW is presented no earlier than
the cycle in which the write's first beat enters that buffer. From then on the whole burst follows at one beat per
cycle whenever W is ready, because the RX posted queue offers a header only when its payload is
stored, and once it has sent the first beat of a payload it sends the rest without a gap. The
master checks this with an assertion. So a write never holds W idle while it waits for its own
data, which matters once two masters share W at the merge. W is not presented ahead of its AW, and
the next AW may be issued while earlier W beats are still going. At most ``Cfg.dma_writes`` (64)
writes are outstanding between AW issue and B.

The master accepts every B at once. Each B increments ``b_count_total`` and the bucket count of
the write's requester ID bits 2:0, ``b_count_bucket``. A BRESP of SLVERR or DECERR is counted like
OKAY, because a posted write has no completion to carry the error.

A write into the MSI window (``control.msi_base`` to ``control.msi_limit``, inclusive) is held
before AW until every earlier write has its B. With ``control.write_fence`` set, every write without
RO is held the same way. Later writes wait behind a held write. Software places the MSI window
inside the DMA window, because the checker forwards only requests inside the DMA window.

Reads
-----

An inbound MRd waits in the master until the B counts cover its stamp (see "Ordering"). It then
reserves space in the transmit completion payload buffer and is issued on AR. At most
``Cfg.dma_reads`` (128) reads are outstanding between reservation and their last completion
header.

The reservation is counted in 64-byte beats, because every completion starts at a new beat of the
buffer. With ``a`` the DW address bits 5:2, ``L`` the length in DW and ``M`` the maximum payload in
DW, the first completion carries ``F = min(L, M - a)`` DW, and the reservation is
``ceil(F / 16) + ceil((L - F) / 16)`` beats, at most 9.

R and B acceptance
------------------

The master takes every R and B beat in the cycle it arrives: ``r_ready`` and ``b_ready`` are high
whenever the master is out of reset, and assertions say so. Nothing behind R can refuse a beat,
because a read reserves at AR issue everything its completions will need:

* its payload beats in the transmit completion payload buffer, which therefore takes every payload
  beat at once, and
* its completion headers, one plus one per further completion at the maximum payload. They are
  held as one record per read in the completion assembler's record queue, which has an entry for
  each of the ``Cfg.dma_reads`` reads that may be outstanding, so the limit on outstanding reads
  is the header reservation.

A record leaves the queue once all of its headers have been handed to the transmit completion
header queue. When that queue is full, for example because the partner returns completion header
credits slowly, records wait, new reads stop at the limit or at the payload reservation, and R
keeps flowing. Unsupported-request completions from the receive checker enter the transmit header
queue directly and take no record, so they have entries of their own and never hold up R.

This keeps one core's completion back-pressure off the R channel that the two cores of a
bifurcated port share. The reservation lowers no figure: the master still holds 128 outstanding
reads, and the record queue grows from 4 entries to 128 (a RAM of 128 words of 77 bits behind the
RAM wrapper).

Completions
-----------

Completions are split at the maximum payload (``128 << control.max_payload`` bytes, values above 2
taken as 512) and only at 64-byte read completion boundaries. The first completion ends at the
last 64-byte boundary that keeps it within the maximum payload, and every later completion starts
on a 64-byte boundary and carries the maximum payload, except the last, which carries the rest.
The maximum payload is sampled when the read reserves its space.

.. list-table:: Example: 400 bytes (100 DW) read from 0x1038, maximum payload 128 bytes
   :header-rows: 1

   * - Completion
     - Address
     - Length (DW)
     - Byte count
     - Lower address
   * - 1
     - 0x1038
     - 18
     - 400
     - 0x38
   * - 2
     - 0x1080
     - 32
     - 328
     - 0x00
   * - 3
     - 0x1100
     - 32
     - 200
     - 0x00
   * - 4
     - 0x1180
     - 18
     - 72
     - 0x00

The fields of every completion are:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - Completer ID
     - ``control.requester_id``
   * - Requester ID, tag
     - from the MRd
   * - RO, IDO, NS
     - from the MRd
   * - Byte count
     - bytes still to be returned, including this completion, from the first enabled byte to the
       last enabled byte of the request. A zero-length read (one DW, no byte enabled) has byte
       count 1
   * - Lower address
     - address bits 6:0 of the first enabled byte for the first completion, address bits 6:0 of
       its start (0x00 or 0x40) for the others
   * - Status
     - successful completion, or completer abort (see below)

Completions of one read are sent in address order, and reads complete in issue order. The R beats
of a read are rotated and written into the completion payload buffer as they arrive. After its last
R beat the read's record enters the record queue, and its headers follow at one per cycle, because
only then is its status known.

RRESP of OKAY or EXOKAY on every beat gives completions with successful status. SLVERR or DECERR on
any beat of a read turns the whole read into one completion without data, with status completer
abort, the byte count and lower address of the first completion, and no further completions for
that request. Its payload beats are discarded by the queues and the reservation is freed.

Containment and reset
---------------------

While ``contained`` is high the master issues no new AXI transaction. Every AW and AR already
presented on AXI, and every write whose header the master has taken from the queue, is carried out
to the end, and every B and R is accepted. A read that has not reserved its space is discarded.
The completions of reads still outstanding are handed to the queues, which discard them while
contained, so no result of a contained port reaches the link.

``idle`` is high when no write is between header and B, no read is between the queue and its last
completion header, and no completion beat or header waits in the master. The error unit uses it
for QUIESCED, and the release reset of the port comes only after it.

The master is reset by its core's port reset (``rst_n`` of the top level, the link's soft reset,
the containment release or a mode change). While it is low the master drives every AXI valid and
ready low and its counts to zero. The merge, which runs on ``rst_n`` only, finishes whatever the
master left outstanding and holds the core's reset until it has (section DMA master merge), so a
soft reset of a busy link leaves nothing unanswered on the port's AXI master. A request in the
first cycle after reset is accepted normally.

Latency
-------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Path (idle port)
     - Cycles
   * - Last payload beat stored in the RX posted queue to AW valid
     - 3
   * - AW accepted to first W valid
     - 1

The header of every read's completions is queued only after the queues have taken that read's
last payload beat. An errored read hands over one header of kind CplD with status completer
abort and a length of 16 DW per reserved beat, so the queues can free exactly the reserved space.
The queues send it as a Cpl without data.

DMA master merge
----------------

Each port has one merge, on ``rst_n`` only, between the masters of its two link cores (core 0, the
x8 core of link A, and core 1, the x4 core of link B) and the port's AXI4 master. The port's IDs
are one bit wider than a core's: ID bit 8 names the core and bits 7:0 carry the core's ID.

AR and AW each take turns between the cores. A core that has just won goes last, so with both
waiting the two alternate. Every AW taken also enters a burst queue of four entries with its core
and LEN. The burst at the head of that queue owns W: only its core's W beats go to the port, and
the merge sets WLAST itself on beat ``LEN + 1``. The next burst's first beat may follow in the
cycle after the last beat of the one before, so W carries bursts in AW order without a gap. R and B
return to the core named by ID bit 8.

Every output toward the port and every R and B from it passes a two-entry register slice, so the
port side sees only registers and the latency is one cycle in each direction.

.. list-table:: Latency of the merge
   :header-rows: 1
   :widths: 60 40

   * - Path
     - Cycles
   * - AR, AW or W beat taken from a core to valid on the port
     - 1
   * - R or B beat taken on the port to valid at the core
     - 1
   * - Last W beat of a burst to the first of the next on the port, the next AW taken and its
       first beat waiting
     - 1

A core in reset
~~~~~~~~~~~~~~~

The merge counts for each core the W beats it still owes (``LEN + 1`` for each AW taken, less the
beats sent), the writes outstanding (an AW taken until its B leaves the merge) and the reads
outstanding (an AR taken until its RLAST leaves the merge). ``core_outstanding`` is high while any
of these counts is not zero.

While ``core_in_reset`` is high, the merge takes nothing from the core and ignores its valids. It
finishes the core's owed bursts in their turn with beats of zero data and zero strobes, WLAST on
the last owed beat, and it sinks the core's R and B beats without presenting them.
``drain_hold`` is high while the core is in reset and ``core_outstanding`` is high, and the link
core keeps its port reset asserted while it is, so the core leaves reset with nothing of its own
left on the port. A soft reset, containment release or mode change of one link thus never leaves
a burst half sent or a response from before its reset, and the sibling's traffic continues. An
unbifurcated port's x4 core stays in reset with all counts at zero.

The merge relies on each core's master taking every R and B at once (section R and B acceptance).
A beat for a core that is not ready would stop the other core's beats behind it.

.. list-table:: Ports of ``ikr_dma_merge``
   :header-rows: 1
   :widths: 25 10 25 40

   * - Port
     - Dir
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - in
     - logic
     - clock and the top level's reset
   * - ``core_req[LinkCount]``
     - in
     - ``core_req_t`` (``ikr_axi_req_t``)
     - master request of core 0 (x8 core) and core 1 (x4 core)
   * - ``core_resp[LinkCount]``
     - out
     - ``core_resp_t`` (``ikr_axi_resp_t``)
     - master response of each core
   * - ``core_in_reset[LinkCount]``
     - in
     - logic
     - the core's port reset is asserted
   * - ``drain_hold[LinkCount]``
     - out
     - logic
     - keep the core in reset, it is being drained
   * - ``core_outstanding[LinkCount]``
     - out
     - logic
     - the core has an owed W beat or an outstanding AR or AW
   * - ``port_req``
     - out
     - ``port_req_t`` (``ikr_dma_req_t``)
     - the port's AXI4 master request, 9-bit IDs
   * - ``port_resp``
     - in
     - ``port_resp_t`` (``ikr_dma_resp_t``)
     - the port's AXI4 master response

Assertions in the merge check that W beats come only from the burst at the head of the queue and
from one core at a time, that a core's own WLAST agrees with the LEN of its AW, that no count
underflows, that no R or B is presented to a core in reset, and that a core leaves reset only with
its counts at zero.
