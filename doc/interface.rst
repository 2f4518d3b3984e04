Interface
=========

Ikaite-RC connects a controller's AXI fabric to two flit-mode ports of eight lanes. Each port turns
host MMIO and configuration requests into TLPs, packs them into 256-byte flits with CRC-64 and FEC,
and recovers lost flits by replay. In the other direction each port issues the partner's DMA
writes, reads and MSIs on its own AXI4 master. The two ports share the host AXI4 slave, the APB4
register port and one 400 MHz clock. Software can bifurcate either port into two x4 links, each of
which then acts as a port of its own (see "Bifurcation").

This chapter lists every port and the rules that hold across units. The behaviour behind each
interface is specified in its own chapter: "Host AXI4 slave", "DMA AXI4 master", "Ordering", "TLP
headers", "Tags and completions", "Flow control", "Flit format and link layer encoding", "Replay",
"Link training and recovery", "Bifurcation", "Errors and containment" and "Registers".

Ports
-----

All signals are synchronous to ``clk``. AXI channels travel as request and response structs, which
the top level takes as type parameters (``host_req_t``, ``host_resp_t``, ``dma_req_t``,
``dma_resp_t``). The host defaults are ``ikr_axi_req_t`` and ``ikr_axi_resp_t`` from the package,
with 8-bit IDs, 64-bit addresses and 512-bit data. The DMA defaults are ``ikr_dma_req_t`` and
``ikr_dma_resp_t``, the same with 9-bit IDs.

.. list-table::
   :header-rows: 1
   :widths: 18 8 14 60

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Core clock, 400 MHz.
   * - ``rst_n``
     - in
     - 1
     - Asynchronous active-low reset of both ports and the host bridge, asserted at any time, and
       released synchronously to ``clk`` within the input delay of the constraints.
   * - ``presetn``
     - in
     - 1
     - Asynchronous active-low reset of the APB interface and the register file. It can fall and
       rise at any point of the clock period. It must stay low for at least two cycles, or the
       register file's synchronizer can miss it.
   * - ``psel``, ``penable``, ``pwrite``, ``paddr``, ``pwdata``, ``pstrb``, ``pprot``
     - in
     - 1, 1, 1, 16, 32, 4, 3
     - APB4 requester signals.
   * - ``prdata``, ``pready``, ``pslverr``
     - out
     - 32, 1, 1
     - APB4 completer signals.
   * - ``host_req``
     - in
     - struct
     - Host AXI4 slave: AW, W, AR and the B and R ready signals.
   * - ``host_resp``
     - out
     - struct
     - Host AXI4 slave: AW, W and AR ready, B and R.
   * - ``dma_req[1:0]``
     - out
     - struct
     - DMA AXI4 master of each port. ID bit 8 names the link (0 link A, 1 link B).
   * - ``dma_resp[1:0]``
     - in
     - struct
     - DMA AXI4 master responses of each port, returned to the link that ID bit 8 names.
   * - ``pipe_tx[1:0]``
     - out
     - ``ikr_pipe_tx_t``
     - PIPE transmit side of each port (section PIPE).
   * - ``pipe_rx[1:0]``
     - in
     - ``ikr_pipe_rx_t``
     - PIPE receive side of each port (section PIPE).
   * - ``irq[3:0]``
     - out
     - 1
     - Level error interrupt of each link, ``irq[2p + l]`` for port p and link l (0 link A,
       1 link B).

The lite build has the same ports under the top ``ikr_top_lite``.

Links
-----

Each port carries one link, or two while it is bifurcated. A link is named at top level by its
target index ``t = 2p + l``, where p is the port and l is 0 for link A and 1 for link B. Link A is
the port's link of release 1.1. Link B exists only while its port is bifurcated. Until then its
windows decode to nothing, its core is held in reset and PORT_MODE.PRESENT of its register block
reads 0.

.. list-table::
   :header-rows: 1
   :widths: 8 16 14 12 24 26

   * - t
     - Link
     - PIPE lanes
     - Register block
     - MMIO window
     - Configuration window
   * - 0
     - port 0, link A
     - 0 to 7, or 0 to 3
     - 0x100
     - MMIO0, 0x010 to 0x01C
     - CONFIG_BASE (0x030), bit 28 = 0
   * - 1
     - port 0, link B
     - 4 to 7
     - 0x300
     - MMIO_B of port 0, 0x040 to 0x04C
     - CONFIG_B_BASE (0x060), bit 28 = 0
   * - 2
     - port 1, link A
     - 0 to 7, or 0 to 3
     - 0x200
     - MMIO1, 0x020 to 0x02C
     - CONFIG_BASE, bit 28 = 1
   * - 3
     - port 1, link B
     - 4 to 7
     - 0x400
     - MMIO_B of port 1, 0x050 to 0x05C
     - CONFIG_B_BASE, bit 28 = 1

The mode of port p is set by a mode command in PORT_MODE of its link A block (0x1F0 for port 0,
0x2F0 for port 1). The command is taken only while both links of the port are disabled and have
nothing outstanding at AXI, and is refused and flagged in PORT_MODE.REFUSED otherwise
("Bifurcation", section Port mode). The Registers chapter lists every field.

PIPE
----

The PIPE of a port has 64 bits per lane per cycle on eight lanes, 512 bits in all. Framing and PHY
controls come once per four-lane group, group g being lanes 4g to 4g + 3, because the two links of
a bifurcated port frame, train and reset their lanes independently. Lane L occupies data bits
``64L+63:64L`` (Flit format and link layer encoding, section Beats and lane striping).

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Field
     - Dir
     - Width
     - Function
   * - ``pipe_tx.data``
     - out
     - 512
     - Transmit data of the eight lanes
   * - ``pipe_tx.data_valid[g]``
     - out
     - 2
     - Group g carries a flit cycle or a lane test block cycle
   * - ``pipe_tx.start_flit[g]``
     - out
     - 2
     - First cycle of a flit, or of a lane test block, on group g
   * - ``pipe_tx.elec_idle[g]``
     - out
     - 2
     - Transmit electrical idle of the lanes of group g
   * - ``pipe_tx.power_down[g]``
     - out
     - 2 x 2
     - Power state of group g, P0 (0) or off (3)
   * - ``pipe_tx.phy_reset_n[g]``
     - out
     - 2
     - PHY reset of group g, active low
   * - ``pipe_tx.mode``
     - out
     - 1
     - Port mode, ``ModeX8`` (0) unbifurcated or ``ModeBifurcated`` (1). It changes only while
       both links of the port are disabled.
   * - ``pipe_rx.data``
     - in
     - 512
     - Receive data of the eight lanes
   * - ``pipe_rx.data_valid[g]``
     - in
     - 2
     - Group g carries a valid cycle
   * - ``pipe_rx.start_flit[g]``
     - in
     - 2
     - First cycle of a flit or block on group g
   * - ``pipe_rx.valid[L]``
     - in
     - 8
     - Lock of lane L
   * - ``pipe_rx.elec_idle[L]``
     - in
     - 8
     - Receive electrical idle of lane L
   * - ``pipe_rx.phy_status[g]``
     - in
     - 2
     - PHY status of group g

The PHY follows ``mode``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Mode
     - What the PHY must do
   * - ``ModeX8``
     - Gang both groups into one x8 link. It deskews all eight lanes together and drives
       ``data_valid``, ``start_flit`` and ``phy_status`` identically on both groups. The port drives
       identical framing and PHY controls on both groups, takes its framing from its active group
       and ``phy_status`` from group 0.
   * - ``ModeBifurcated``
     - Run each group as an x4 link of its own. It deskews each group's four lanes alone, frames
       them with that group's ``data_valid`` and ``start_flit``, and follows that group's
       ``phy_reset_n`` and ``power_down`` with that group's ``phy_status`` (Link training and
       recovery, section Detect). Group 0 belongs to link A and group 1 to link B.

In ``ModeX8`` a cycle in which the two groups' framing differs is a lane event on lanes 4 to 7 while
the port frames on group 0, so a PHY that frames group 1 a cycle off leaves the link at x4 on lanes
0 to 3 ("Bifurcation", section Framing of an unbifurcated port). The ``mode`` output changes only
while both links are disabled, and the port reset that follows a mode change holds ``phy_reset_n``
of both groups low, so the PHY starts both groups from reset in the new mode. The lane steering
registers the lanes, so the PIPE is one cycle from each core in each direction.

A link runs at x8, x4 or x2, and only link A of an unbifurcated port runs at x8 (Link training and
recovery, section Lanes and width). At every width the PIPE keeps its 64 bits per lane per cycle.
Flit byte ``i`` travels on lane ``w*g + (i mod w)`` of the active group g of w lanes, in the
link's own lane numbers, so a flit takes 4, 8 or 16 cycles. Link B's lane k is PIPE lane 4 + k.
Lanes outside the group carry LT0 lane test blocks, and during a lane test every lane carries its
own LT1 or LT2 blocks. ``start_flit`` marks the first cycle of each flit, and of each block during
a lane test. A lane that is idle or out of lock for 4 cycles degrades the link, and losing every
active lane is a surprise link down.

Resets
------

Each reset acts alone, and no interface accepts a transfer while the logic behind it is in reset.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Reset
     - Effect
   * - ``rst_n``
     - Resets both ports' link cores, DMA master merges and lane steering, the host bridge and the
       error units. Every ready and valid output of the AXI interfaces and the PIPE data valid are
       low while it is asserted. Outstanding AXI transactions are lost, so the host must not hold
       any across it. Both ports return to unbifurcated. The register file keeps its contents, so
       a link A whose enable bit is set starts training from detect as soon as the reset is
       released. The first AXI access in the cycle after release is accepted (subject to the link
       being trained, see "Host AXI4 slave").
   * - ``presetn``
     - Resets the APB interface at once and the register file a few cycles later, through a
       synchronizer, so the units that use its fields see them change on clock edges only. The
       links keep running on the control fields' reset values, and neither port's mode changes. A
       link past the quiet step of detect goes on training or stays trained, but each link's
       enable bit is now clear, so new host requests to it get SLVERR until software sets the bit
       again, while requests already admitted complete normally. A link in the quiet step stays
       there. An APB access in the first cycle after release completes normally after one or two
       wait states, while the register file leaves reset. The "Registers" chapter lists every
       effect and its timing.
   * - Per-link soft reset
     - A register bit holds one link's core in reset, as ``rst_n`` does for that link alone. The
       sibling link, the other port, the host bridge and the error units keep running. While a
       link is in reset the host bridge answers new requests for it with SLVERR. The DMA master
       merge finishes the core's outstanding DMA transactions, with zero-strobe W beats for the
       bursts it owes and R and B taken and dropped, and the core leaves reset only after them
       ("Bifurcation", section Drain). Containment release uses the same reset once the link is
       quiesced.
   * - Mode command taken
     - Both link cores of the port get a port reset pulse, with the drain above, and train from
       detect as their enable bits allow.

Requests that meet
------------------

These outcomes hold across units. The chapters named above give the details. Where a case names
links, the two links may be the two links of one port or links of different ports.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - The same AXI ID used for host requests to two links
     - The second request is accepted on AW or AR and waits at admission until every response of
       that ID from the other link has been returned, so one ID is at one link at a time.
   * - A configuration write followed by an MMIO write on one ID, one link
     - The MWr is queued and sent at once, ahead of the CfgWr's completion. Its B waits behind the
       CfgWr's B.
   * - Host writes to two links
     - AW is taken in the host's order. W beats are taken in AW order on the one W channel, so a
       link whose posted queue is full, or a disabled link with a write admitted but not sent,
       holds W for every link until it frees space or SOFT_RESET answers the write. A link that is
       contained (as a surprise link down leaves it by default) or in reset takes its beats and
       drops them, with SLVERR on B. The order in which the two
       links' MWrs reach their partners is free.
   * - Host reads to two links
     - A read waits at admission only for its own link's limits, the admission timeout and an ID
       outstanding at another link, never for another link's MRds. The order in which the two
       links' MRds reach their partners is free.
   * - Host reads to one link
     - R data returns in issue order within a link, whatever the IDs.
   * - Host R of two links
     - Beats are merged one at a time in turn between port 0, port 1 and the bridge's own answers,
       and a bifurcated port's turn alternates between its two links. Beyond that the order
       between links is free, and bursts of different links interleave.
   * - Host B of two links
     - B follows AW order per ID. Between links the B responses that are free to leave are merged
       in turn (Host AXI4 slave, section Response order), and their order is otherwise free.
   * - DMA requests of the two links of a port
     - AR and AW each go round robin between the two links that have one waiting. W follows AW
       order, locked to one burst until its WLAST, and the next burst's first beat can follow in
       the next cycle. The order in which the fabric carries out requests of the two links is
       free, because their IDs differ in bit 8.
   * - DMA responses of the two links of a port
     - R and B go to the link that ID bit 8 names and are taken in the cycle they arrive.
       ``r_ready`` and ``b_ready`` are high in every cycle outside ``rst_n``, so one link never
       holds the other's responses. The fabric may return the two links' responses in any order.
   * - The host writes an address that a partner's DMA reads at the same time
     - The order is free. The host's MWr and the partner's MRd travel on different links.
   * - DMA writes of two links to one address
     - The order is free, as for two ports.
   * - A completion and its timeout in adjacent cycles
     - Exactly one of the two takes effect. A completion that arrives after the timeout is dropped
       as unexpected.
   * - Release of a contained link before it is quiesced
     - The release is held until the link is quiesced and is then carried out.
   * - A mode command while either link of the port is not disabled or has anything outstanding
       at AXI
     - The command is refused, the mode does not change and PORT_MODE.REFUSED is set.
