DMA AXI4 master
===============

Each port has its own AXI4 master with 512-bit data and 64-bit addresses. It carries out the
partner's posted writes (DMA data and MSIs) and memory reads, and turns the read data into
completions for the transmit side. Writes go out on one AXI write ID in the order they arrived on
the link, and every B response is counted, so that later reads and completions can wait for the
writes ahead of them (see "Ordering"). Reads go out on one AXI read ID, so R data returns in issue
order and completions are assembled one read at a time.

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

Writes are issued strictly in arrival order. A write's W beats start after its AW has been
accepted, and the next AW may be issued while earlier W beats are still going. At most
``Cfg.dma_writes`` (64) writes are outstanding between AW issue and B.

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
of a read are rotated and written into the completion payload buffer as they arrive. The headers
of a read are queued after its last R beat, at one per cycle, because only then is its status
known.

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

The master is reset by the port reset (``rst_n`` of the top level, the port's soft reset or the
containment release). While it is low the master drives every AXI valid and ready low and its
counts to zero. It must never be asserted while a transaction is outstanding on AXI. The quiesce
rule guarantees this for the release, but a soft reset of a busy port leaves the fabric with
transactions nobody answers. A request in the first cycle after reset is accepted normally.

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
     - 2

The header of every read's completions is queued only after the queues have taken that read's
last payload beat. An errored read hands over one header of kind CplD with status completer
abort and a length of 16 DW per reserved beat, so the queues can free exactly the reserved space.
The queues send it as a Cpl without data.
