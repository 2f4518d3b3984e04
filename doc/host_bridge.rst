Host AXI4 slave
===============

The host reaches both ports through one AXI4 slave with 512-bit data and 64-bit addresses. Each
port has two links, link A and link B, and each link is a target of its own. The slave bridge
decodes each request to a link's MMIO window, to one of two configuration windows or to nothing.
MMIO writes become posted MWr TLPs, MMIO reads become MRd TLPs, and configuration accesses become
CfgRd or CfgWr TLPs. Read data comes back from each link's tag tracker in issue order and is rotated
onto the AXI byte lanes. Several reads and writes are in flight per link at any time, and one W beat
is taken per cycle.

The four link targets are numbered ``2 * port + link`` (link A 0, link B 1), and every per-link
signal of the bridge is indexed that way. Link A of a port is its x8 core, which carries the whole
port while the port is unbifurcated. Link B is the x4 core and is a target only while its port is
bifurcated (``port_mode``). An unbifurcated port decodes and behaves exactly as in release 1.1,
because its link B has no window and link A keeps the port's limits.

Address decode
--------------

Every AW and AR is decoded on its start address, in the order of the table. The first match wins,
so every link A window comes before every link B window. A link B row matches only while its port
is bifurcated (``port_mode`` of the port is 1) and otherwise falls through to DECERR.

.. list-table::
   :header-rows: 1
   :widths: 28 44 28

   * - Window
     - Match
     - Target
   * - Configuration A
     - ``addr[63:29] == CONFIG_BASE[63:29]``
     - link A of port ``addr[28]``, CfgRd or CfgWr
   * - Port 0 link A MMIO
     - ``MMIO0_BASE <= addr <= MMIO0_LIMIT``
     - target 0, MRd or MWr
   * - Port 1 link A MMIO
     - ``MMIO1_BASE <= addr <= MMIO1_LIMIT``
     - target 2, MRd or MWr
   * - Configuration B
     - ``addr[63:29] == CONFIG_B_BASE[63:29]``, ENABLE set and port ``addr[28]`` bifurcated
     - link B of port ``addr[28]``, CfgRd or CfgWr
   * - Port 0 link B MMIO
     - ``MMIO0_B_BASE <= addr <= MMIO0_B_LIMIT`` and port 0 bifurcated
     - target 1, MRd or MWr
   * - Port 1 link B MMIO
     - ``MMIO1_B_BASE <= addr <= MMIO1_B_LIMIT`` and port 1 bifurcated
     - target 3, MRd or MWr
   * - None
     - anything else
     - DECERR

Inside either configuration window, ``addr[27:0]`` is the configuration offset of the interface
contract: bus ``addr[27:20]``, device ``addr[19:15]``, function ``addr[14:12]`` and register
``addr[11:2]``. The decode is evaluated when the request is admitted, so a window written while
requests are in flight affects only requests admitted afterwards. The mode of a port changes only
while both its links are disabled and the bridge is idle for them, so no request is outstanding at
a link whose window appears or disappears.

Burst forms
-----------

The byte range of a burst runs from ``addr`` to the end of its last beat, that is up to
``(addr & ~(2^SIZE - 1)) + (LEN + 1) * 2^SIZE - 1``. Narrow and unaligned INCR bursts are supported
in full. The bridge does not support exclusive access. LOCK is ignored and the response is OKAY,
which tells an exclusive master that its access failed. CACHE, PROT, QOS and REGION are ignored.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Form
     - Handling
   * - INCR, any SIZE up to 64 bytes
     - supported
   * - FIXED with LEN 0
     - handled as INCR
   * - FIXED with LEN above 0, WRAP, reserved BURST
     - SLVERR
   * - SIZE above 64 bytes
     - SLVERR
   * - MMIO burst whose last byte is above the window's limit, or that crosses a 4 KB boundary
     - SLVERR
   * - Configuration access with LEN above 0 or SIZE above 4 bytes
     - SLVERR

Responses
---------

.. list-table::
   :header-rows: 1
   :widths: 45 15 40

   * - Case
     - Response
     - TLPs sent
   * - No window matches, including a link B window or configuration window B of an unbifurcated
       port
     - DECERR
     - none
   * - Unsupported form (table above)
     - SLVERR
     - none
   * - Target link not available at the request's AW or AR handshake, or no longer available when
       it is admitted (contained, disabled, not enabled, in reset or not yet trained since its
       reset)
     - SLVERR
     - none
   * - Read completion with an error, completion timeout, or read ended by containment
     - SLVERR on the R beats whose data came from that MRd or CfgRd
     - as issued
   * - CfgWr completion with an error, timeout, or containment
     - SLVERR on B
     - as issued
   * - Posted write whose data reached its link while the link was contained or in reset
     - SLVERR on B
     - dropped by the link
   * - Read that waited the admission time for a read slot
     - SLVERR on every beat
     - none
   * - Link goes into reset with reads or CfgWr outstanding
     - SLVERR for each of them
     - their completions are lost
   * - Everything else
     - OKAY
     -

An answer without TLPs (DECERR and the SLVERR cases decided at admission) is returned by the
bridge itself. A write answered this way still takes all its W beats.

Availability is kept per link (``port_available``, indexed like every per-link signal), so a
contained, disabled or untrained link answers with SLVERR at once while its sibling carries on.
Link availability is sampled in the cycle of the AW or AR handshake and travels with the request
through decode. A request can sit in decode for many cycles while the bridge is back-pressured,
for example behind writes to another link when the write admission queue is full, so the
handshake is the only point the host can rely on. The link is checked again at admission, so a
link that goes down while the request waits also refuses it. A request accepted while its link
was unavailable therefore gets SLVERR even when the link is back in service by the time the
request is admitted.

A link stays available through link recovery, so requests during recovery are accepted and wait
in the link's queues, and a full queue back-pressures W or holds the read at AR.

Writes
------

W beats are taken in AW order, one per cycle, as AXI4 requires. Each beat's strobes are first
masked to the byte lanes of that beat (for a narrow or unaligned beat, the bytes from the beat's
address to the end of its ``2^SIZE`` container). Strobes outside those lanes are ignored.

MMIO writes
~~~~~~~~~~~

The bridge forms MWr TLPs only once the strobes they cover are known, and sends each header ahead
of its payload on ``host_p_hdr``. The payload goes out on ``host_p_beat`` packed from byte 0 of the
TLP's first DW. A TLP covers a run of DWs of one burst, and when it is longer than one DW its
enabled bytes are contiguous. Its middle DWs then have all four byte enables set, its first DW byte
enables are 1111, 1110, 1100 or 1000, and its last DW byte enables are 0001, 0011, 0111 or 1111.
A DW that fits neither end (0110, for example) goes out as an MWr of one DW. Every MWr therefore
meets the byte enable rules of the TLP headers chapter. A new MWr starts where one of the following
holds.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Condition
     - Effect
   * - A DW with no strobe set
     - ends the TLP before it. No TLP covers it, and a range of such DWs sends nothing.
   * - A DW with strobes set whose byte enables are not 1111, 1110, 1100 or 1000
     - becomes the TLP's last DW
   * - A DW with strobes set whose byte enables are not 0001, 0011, 0111 or 1111
     - ends the TLP before it and becomes the first DW of the next TLP
   * - An address that is a multiple of the maximum payload size
     - ends the TLP before it
   * - The end of a beat whose lanes end below byte 63 (narrow beats)
     - ends the TLP, so a TLP spans two beats only across a 64-byte boundary
   * - The end of the burst
     - ends the TLP

The maximum payload size is ``128 << MAX_PAYLOAD`` bytes, and values above 2 are taken as 2
(512 bytes). Because the size divides 4 KB, no MWr crosses a 4 KB boundary. For a one-DW TLP the
last DW byte enables are 0000. The header carries kind MemWrite, the DW-aligned start address,
length in DW, ``REQUESTER_ID`` of the link when the header is formed (so zero for a write whose
header is formed after a ``presetn``), tag 0, and RO, IDO and NS at zero.

Examples with MAX_PAYLOAD 2:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Write
     - MWr TLPs
   * - 512 bytes at 0x1000, all strobes
     - one, 128 DW at 0x1000
   * - 512 bytes at 0x1010, all strobes
     - 124 DW at 0x1010, then 4 DW at 0x1200
   * - one beat at 0x2000, strobes 0x0000_0000_0000_00F0
     - one, 1 DW at 0x2004, first DW byte enables 1111
   * - one beat at 0x2000, strobes of bytes 0 to 5 and 8 to 15
     - 2 DW at 0x2000 (byte enables 1111, 0011), then 2 DW at 0x2008
   * - one beat at 0x3000, strobes 0x0000_0000_0000_02F8 (bytes 3 to 7 and 9)
     - 2 DW at 0x3000 (byte enables 1000, 1111), then 1 DW at 0x3008 (0010)
   * - one beat at 0x4000, strobes 0x0000_0000_0000_0FF3 (bytes 0, 1 and 4 to 11)
     - 1 DW at 0x4000 (0011), then 2 DW at 0x4004 (1111, 1111)
   * - 16 beats of 4 bytes (SIZE 2) at 0x3000
     - 16 one-DW TLPs

A posted write's B becomes ready when the last payload beat of its last MWr has been accepted by
the link (``host_p_beat_ready``), or at once after its last W beat if it sent no TLP. B responses
are then released in order, as the section "Response order" states. The MWr itself does not wait
for anything earlier than it in W order.

Configuration writes
~~~~~~~~~~~~~~~~~~~~

A write to the configuration window takes one W beat and becomes one CfgWr of one DW. Its first DW
byte enables are the strobes of the addressed DW (lanes ``4 * addr[5:2]`` up), even when they are
all zero, and its data is that DW on ``host_np_data``. The CfgWr takes a tag like a read (kind
WaitCfgWrite, length 0, byte count 4, lower address 0). B is answered when the tag's return beat
comes back, OKAY or SLVERR as the beat's error flag says. At most eight CfgWr are outstanding per
link.

W sharing between links
~~~~~~~~~~~~~~~~~~~~~~~

All links share the one W channel in the order the host issues its writes, because AXI4 gives the
slave no way to reorder W. The links with writes waiting therefore share W in the proportion of the
host's write mix, evenly for an even mix. A link whose posted queue is full holds W for every link
until it frees space. A partner that withholds posted credits is ended by the credit starvation
timer, which contains the link, and the queues then drop its writes, as they do for a link that
goes down or is reset. W carries 64 bytes per cycle, so two busy x8 ports get at most half of it
each and four busy x4 links about a quarter each, which is a known limit of the single slave. A
link that degrades or recovers drains slowly and holds the writes behind its own until it is back
at full width.

Reads
-----

An MMIO read becomes MRds of at most the maximum read request size ``128 << MAX_READ_REQUEST``
bytes on boundaries of that size. The register holds at most 2 (512 bytes, see "Registers"), so
an MRd asks for at most 128 DW. The bridge has its own limit of 4 (2,048 bytes), which the
register never reaches. The first MRd starts at ``addr & ~3`` and its first DW byte enables start
at ``addr[1:0]``. The last MRd ends with the DW holding the burst's last byte and its last DW byte
enables end at that byte. Each MRd asks the link's tag tracker for a tag with kind WaitMemRead, its
length in DW, its byte count (the bytes from its first to its last enabled byte) and the lower
seven bits of its first enabled byte's address. The MRd is queued on ``host_np`` with the granted
tag only after the grant. Its requester ID is ``REQUESTER_ID`` in the grant cycle, the value the
tag tracker records for the tag, so a presetn while the MRd waits for its grant cannot turn its
completion into an unexpected one. Attributes RO, IDO and NS are zero.

A configuration read becomes one CfgRd of one DW, with first DW byte enables covering the bytes
of the transfer and a tag request of kind WaitCfgRead, length 1, byte count 4, lower address 0.

While the link is contained or in reset the bridge requests no tag. The MRds of a read that were
not issued when containment started are not issued at all, and their R beats carry SLVERR.

Limits
~~~~~~

A bifurcated port splits its figures evenly between its links. An unbifurcated port gives them all
to link A, so its limits are those of release 1.1. Reads outstanding at all links together are
limited to ``host_reads`` (64).

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Limit
     - Configuration field
     - Unbifurcated port, link A
     - Each link of a bifurcated port
   * - Reads outstanding
     - ``host_reads_per_port``
     - 32
     - 16
   * - R beats (LEN + 1 summed) outstanding
     - ``host_beats_per_port``
     - 512
     - 256
   * - Writes outstanding, from the AW handshake to the B handshake
     - ``host_writes_per_port``
     - 64
     - 32
   * - CfgWr outstanding
     -
     - 8
     - 8
   * - Reads waiting as error entries after the admission timeout
     -
     - 4
     - 4

A read counts from its admission until its last R beat has been accepted. With 32 reads of an
unbifurcated port outstanding and more offered, the 33rd read is taken on AR and waits at
admission, and AR takes two more, which wait in decode, before it holds. For a link of a
bifurcated port the figures are 16 and the 17th.

A write counts from its AW handshake until its B handshake (BVALID and BREADY both high). With
BREADY held low, exactly 64 writes to an unbifurcated port are accepted on AW and the 65th waits
there until a B handshake of that port. For a link of a bifurcated port the figures are 32 and the
33rd. The bridge learns a write's link only when decode is done, so from the handshake until
admission a write counts toward every port and every link, and from admission only toward its own.
A write to a link's window that the bridge answers itself because the link is not available counts
toward that link and its port, while DECERR and unsupported forms count toward none once admitted.
AWREADY therefore stays low for writes to any link while one port has 64 writes counted or one
link of a bifurcated port has 32, in the same way as a write waiting at admission holds AW for
every link. Near the limit AW takes a write only every few cycles, because room freed at admission
shows one cycle later.

A write whose B is held in per-ID order keeps its count. This covers a write that waits at
admission for its ID to finish at another target (it was accepted on AW, so it counts toward every
port until admitted), and a B that is ready but waits for an earlier write of its ID. For example,
with BREADY low and both ports unbifurcated, one port 0 write on ID 7, 63 port 1 writes on ID 1 and
then a port 1 write on ID 7, the last of these is the 64th write of port 1 and the next port 1
write waits on AW. The other write limits, the CfgWr of a link (section Configuration writes) and
eight writes answered by the bridge, are counted from admission. A write beyond them waits at
admission and holds AW behind it.

An admitted read waits for its tags and for room in its link's non-posted queue in a read queue
of its own link. That queue holds every read slot and error entry of the link, so a read never
waits at the head of AR for the MRds of a read ahead of it. A read to one link therefore never
holds a read to another link. A read to a link waits at admission only for the limits above, the
admission timeout below and an ID outstanding at another target.

Admission timeout
~~~~~~~~~~~~~~~~~

A read for an available link that finds no free read slot waits at admission. Every cycle it waits
is counted. When the count reaches ``ADMISSION_TIMEOUT`` the bridge pulses
``host_admission_timeout`` for the link and takes the read off AR as an error entry in the link's
read order, behind the reads the link already holds. The error unit contains the link by default,
the tag tracker flushes the link's reads, and the waiting read is answered with SLVERR on every
beat right after them. Later requests to the contained link get SLVERR at once, so AR stays free
for the other links. A slot freed in the same cycle as the timeout admits the read normally. Up to
four such error entries per link can wait, and a fifth waits at AR. A value of 0 turns the timeout
off.

The default of 3,200 cycles (8 us) exceeds the longest wait for a slot at a healthy link (partner
latency up to 4 us plus the round trip and the R time of the reads ahead), so normal traffic never
times out. The other links lose AR for at most one admission time per containment and then share
R with at most 512 SLVERR beats of the flush, about 3,700 cycles in all. That is under 5% of any
measurement window of 74,000 cycles (185 us) or more. A shorter timeout gives a smaller loss but
risks timing out healthy reads.

Read data
~~~~~~~~~

Return beats arrive in tag grant order, packed from byte 0 of each MRd's first DW. The bridge
rotates them back to 64-byte address chunks. Every MRd after the first starts at a boundary of at
least 128 bytes, so only the first MRd of a read needs rotating, and every chunk comes from exactly
one MRd. Each R beat carries the whole 64-byte chunk that holds its address, so narrow beats that
fall in one chunk repeat the chunk and the master takes its own lanes. Lanes outside the requested
bytes carry undefined data.

An R beat is SLVERR when the return beats of its chunk carry the error flag. A read that reached
its link before an error can therefore carry OKAY and SLVERR beats in one burst.

Response order
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Channel
     - Rule
   * - R within one link
     - In admission order, whatever the IDs. One burst at a time per link.
   * - R between sources
     - Beats are merged one at a time in turn between port 0, port 1 and the bridge's unowned
       answers (DECERR and unsupported forms), so bursts of different IDs interleave. The host must
       accept read data interleaving. Within a port's turn, its link A, its link B and the SLVERR
       answers the bridge gives for requests to its links (not available, contained, in reset)
       take turns beat by beat, and a member's turn passes only when another member of the port
       has a beat. A contained link's flush and its new SLVERR answers together therefore never
       take more than its port's share. The other port gets at least half of R, or a third while
       unowned answers are waiting too. Turns are per port and not per link, because five turns
       would stretch a flush of 512 beats past 2,000 cycles.
   * - B per ID
     - Per ID in AW order. Posted writes of one link release B in AW order among themselves, and
       CfgWr of one link likewise. A B also waits for every earlier write of its ID.
   * - B between sources
     - B responses that are free to leave are merged one at a time in turn between port 0, port 1
       and the bridge's unowned answers (DECERR and unsupported forms), as on R. Within a port's
       turn the posted writes and the CfgWr of each of its links and the SLVERR answers the bridge
       gives for writes to its links (not available, contained, in reset) take turns. A contained
       link's SLVERR writes therefore never take more than its port's share. A source with a B
       free to leave waits for at most one turn of each other source, and a B already on the
       channel while BREADY is low counts as its source's turn. When both ports have a B free to
       leave, the other port therefore gets at least half of B, or a third while unowned answers
       are waiting too.
   * - Same ID at another target
     - An AW or AR whose ID has writes (or reads) outstanding at another target (one of the four
       links or the bridge's error responder) is accepted on AW or AR and waits at admission until
       every response of that ID from the other target has been returned.

The hold keeps one ID at one target at a time, so no response depends on another link, the
sibling link of the same port included. A host that gives each link its own IDs never sees the
hold.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Same ID at two links, of one port or of both
     - The later request waits at AW or AR until every response of that ID from the first link has
       been accepted, then goes to the second link.
   * - Same ID, CfgWr then MWr to one link
     - The MWr is queued at once and can reach the partner before the CfgWr completes. Its B
       follows the CfgWr's B.
   * - Same ID, a request to a contained link after requests to it that are still outstanding
     - The SLVERR answer follows the flushed responses of that ID.
   * - Two writes to one address, one link
     - The MWrs leave in AW order, so the later write's data is what the partner keeps.
   * - MMIO write and read of one address, one link
     - A read issued after the write's B sees the written data, because the MWr is queued before
       B and the MRd cannot pass it. Without waiting for B the order is free.
   * - Host write to an address that the partner's DMA reads
     - The order is free. The two travel on different links and AXI ports.
   * - A completion and its timeout
     - Exactly one of the two reaches the bridge, as OKAY data or as SLVERR.
   * - Containment in the cycle a tag would be granted
     - No tag is requested while the link is contained, so the MRd is not issued and its beats
       carry SLVERR.
   * - Admission timeout in the cycle a slot frees
     - The read is admitted and no timeout is pulsed.
   * - Link reset while reads or CfgWr are outstanding
     - Each is answered with SLVERR without waiting for the link.
   * - Release before quiesce
     - The error unit holds the release until ``host_idle`` and the link's own idle signals are
       high, so no tag the bridge waits for is lost.

Containment
-----------

Containment is per link. When a link is contained, the bridge answers every request admitted
afterwards for that link with SLVERR at once, issues no further MRd or CfgWr to it and stops
requesting its tags. The tag tracker returns the link's outstanding reads and CfgWr with the error
flag at one beat per cycle. The sibling link of a bifurcated port is not affected. With the host
keeping RREADY and BREADY high, every outstanding response is returned within 1,100 cycles of the
flush start, inside the 2,000-cycle bound. An unbifurcated port's link A holds at most 512 R beats
and gets at least half of R beside a busy other port. A link of a bifurcated port holds at most
256 and gets at least a quarter of R beside its busy sibling and a busy other port. Unowned answers
waiting at the same time take a third of R, which stretches the flush to about 1,600 cycles, and
new requests to the contained link share its turn with their SLVERR answers.

``host_idle`` is high for a link when the bridge has no read, CfgWr or MWr for it that has not
finished at the link: no tag request pending, no tag whose return is still expected, no TLP
waiting for the link's queues, and no admitted write whose data the link has not yet taken.
Responses already answered but not yet accepted on R or B do not keep it low. A mode command for a
port is taken only while ``host_idle`` is high for both its links.

Reset
-----

``rst_n`` resets the whole bridge. AWREADY, WREADY and ARREADY and BVALID and RVALID are low while
it is asserted and rise in the first cycle after release. Requests outstanding at the reset are
lost.

A link in reset (soft reset, containment release or a mode change) is not available, so new
requests for it get SLVERR. Its outstanding reads and CfgWr, whose tags the reset forgets, are
answered with SLVERR by the bridge, and posted data not yet taken by the link is dropped with
SLVERR on B. Nothing is sent to the link, and no tag is requested, while it is in reset. Link B of
an unbifurcated port is held in reset and has no window, so its requests never get past decode.

The link stays unavailable after its reset ends until it has trained again. A request for it whose
AW or AR handshake falls in the first cycle after the release, or in any later cycle before
training completes, gets SLVERR and sends no TLP, even when back-pressure holds it in decode until
the link has trained.

Latency
-------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Path
     - Cycles
   * - AW accept to AW admitted (decode two stages, admission)
     - 3
   * - Last W beat of a TLP accepted to its header on ``host_p_hdr``
     - 2
   * - Header accepted to first payload beat on ``host_p_beat``
     - 4
   * - AW and W accepted together to first payload beat, one-beat write
     - 10
   * - AW and W accepted together to first payload beat, 512-byte write
     - 17
   * - AR accept to first tag request
     - 6
   * - Return beat to R beat (link source, no contention)
     - 3
