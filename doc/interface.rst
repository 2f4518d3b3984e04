Interface
=========

Ikaite-RC connects a controller's AXI fabric to two flit-mode links. Each port turns host MMIO and
configuration requests into TLPs, packs them into 256-byte flits with CRC-64 and FEC, and recovers
lost flits by replay. In the other direction each port issues the partner's DMA writes, reads and MSIs
on its own AXI4 master. The two ports share the host AXI4 slave, the APB4 register port and one
400 MHz clock.

This chapter lists every port and the rules that hold across units. The behaviour behind each
interface is specified in its own chapter: "Host AXI4 slave", "DMA AXI4 master", "Ordering", "TLP
headers", "Tags and completions", "Flow control", "Flit format and link layer encoding", "Replay",
"Link training and recovery", "Errors and containment" and "Registers".

Ports
-----

All signals are synchronous to ``clk``. AXI channels travel as request and response structs, which
the top level takes as type parameters (``host_req_t``, ``host_resp_t``, ``dma_req_t``,
``dma_resp_t``). The defaults are ``ikr_axi_req_t`` and ``ikr_axi_resp_t`` from the package, with
8-bit IDs, 64-bit addresses and 512-bit data.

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
     - Asynchronous active-low reset of both ports and the host bridge, released synchronously
       inside.
   * - ``presetn``
     - in
     - 1
     - Asynchronous active-low reset of the APB interface and the register file.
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
     - DMA AXI4 master of each port.
   * - ``dma_resp[1:0]``
     - in
     - struct
     - DMA AXI4 master responses of each port.
   * - ``pipe_tx[1:0]``
     - out
     - ``ikr_pipe_tx_t``
     - PIPE transmit side of each port: 512-bit data (eight lanes of 64 bits), data valid, start of
       flit, electrical idle, power down, PHY reset.
   * - ``pipe_rx[1:0]``
     - in
     - ``ikr_pipe_rx_t``
     - PIPE receive side of each port: 512-bit data, data valid, start of flit, per-lane valid (lock)
       and electrical idle, PHY status.
   * - ``irq[1:0]``
     - out
     - 1
     - Level error interrupt of each port.

The lite build has the same ports under the top ``ikr_top_lite``.

A port runs at x8, x4 or x2 (Link training and recovery, section Lanes and width). At every width
the PIPE keeps its 64 bits per lane per cycle. Flit byte ``i`` travels on lane ``w*g + (i mod w)``
of the active group g of w lanes, so a flit takes 4, 8 or 16 cycles. Lanes outside the group carry
LT0 lane test blocks, and during a lane test every lane carries its own LT1 or LT2 blocks.
``start_flit`` marks the first cycle of each flit, and of each block during a lane test. A lane
that is idle or out of lock for 4 cycles degrades the link, and losing every active lane is a
surprise link down.

Resets
------

Each reset acts alone, and no interface accepts a transfer while the logic behind it is in reset.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Reset
     - Effect
   * - ``rst_n``
     - Resets both ports' datapaths, the host bridge and the error units. Every ready and valid
       output of the AXI interfaces and the PIPE data valid are low while it is asserted. Outstanding
       AXI transactions are lost, so the host must not hold any across it. The register file keeps
       its contents, so a port whose enable bit is set starts training from detect as soon as the
       reset is released. The first AXI access in the cycle after release is accepted (subject to
       the port being trained, see "Host AXI4 slave").
   * - ``presetn``
     - Resets the register file to its reset values and the APB interface. The ports keep running
       on the control fields' reset values. A link past the quiet step of detect goes on training or
       stays trained, but each port's enable bit is now clear, so new host requests to it get
       SLVERR until software sets the bit again, while requests already admitted complete
       normally. A port in the quiet step stays there.
       The "Registers" chapter lists every effect. An APB access in the first cycle after release
       completes normally.
   * - Per-port soft reset
     - A register bit holds one port's datapath in reset, as ``rst_n`` does for that port alone. The
       other port, the host bridge and both error units keep running. While a port is in reset the
       host bridge answers new requests for it with SLVERR. Containment release uses the same
       reset once the port is quiesced.

Requests that meet
------------------

These outcomes hold across units. The chapters named above give the details.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - The same AXI ID used for requests to both ports
     - The second request is held at AW or AR until every response of that ID from the other port
       has been returned, so one ID is at one port at a time.
   * - A configuration write followed by an MMIO write on one ID, one port
     - The MWr is queued and sent at once, ahead of the CfgWr's completion. Its B waits behind the
       CfgWr's B.
   * - The host writes an address that the partner's DMA reads at the same time
     - The order is free. The host's MWr and the partner's MRd travel on different links.
   * - A completion and its timeout in adjacent cycles
     - Exactly one of the two takes effect. A completion that arrives after the timeout is dropped
       as unexpected.
   * - Release of a contained port before it is quiesced
     - The release is held until the port is quiesced and is then carried out.
   * - Host reads to one port
     - R data returns in issue order within a port, whatever the IDs. Reads of the two ports are
       merged beat by beat.
