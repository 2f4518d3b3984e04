Builds and limits
=================

One configuration struct, ``ikr_cfg_t`` in the package, carries every size, so each build is a
parameter set of the same RTL. Two builds are shipped and tested. A third, with a reduced replay
depth, serves the layout of one port.

.. list-table::
   :header-rows: 1

   * - Field
     - Default (``ikr_top``)
     - Lite (``ikr_top_lite``)
     - Layout
   * - FEC
     - three RS(255,253) codewords
     - none, the six FEC bytes are sent as zero
     - as default
   * - Selective replay
     - yes
     - no, go-back-N only
     - as default
   * - Replay buffer
     - 128 flits
     - 128 flits
     - 32 flits
   * - Hold buffer
     - 32 flits in a 1R1W RAM
     - two-flit FIFO in flops
     - 32 flits
   * - Tags per port
     - 256
     - 256
     - 256
   * - Header queues (TX P, NP, Cpl; RX P, NP)
     - 32, 32, 64; 64, 32
     - same
     - same
   * - TX posted payload, TX completion payload
     - 8 KB, 32 KB
     - same
     - same
   * - RX posted payload, completion buffer
     - 32 KB, 32 KB
     - same
     - same
   * - Host reads outstanding, total and per port
     - 64 and 32, with 512 read beats per port
     - same
     - same
   * - DMA reads and writes outstanding per port
     - 128 and 64
     - same
     - same

Limits
------

The limits below hold in every build, except the replay and hold depths, which the table above
gives per build. A request beyond one is refused or split as the chapter named in the last column
says.

.. list-table::
   :header-rows: 1

   * - Limit
     - Value
     - Chapter
   * - Maximum payload of a TLP
     - 512 bytes
     - TLP headers
   * - Maximum read request
     - 512 bytes
     - Host AXI4 slave, Registers
   * - Read completion boundary
     - 64 bytes
     - DMA AXI4 master
   * - Unacked flits, held flits (default build)
     - 128, 32
     - Replay
   * - Sequence space
     - 256
     - Flit format and link layer encoding
   * - Header credits, data credits (cumulative)
     - modulo 256, modulo 4,096 units of 16 bytes
     - Flow control
   * - Advertised credits (P, NP, Cpl)
     - 64 headers and 1,856 units, 32 and 32, infinite
     - Flow control
   * - Completion timeout
     - 50 us to 50 ms
     - Tags and completions
   * - Containment flush
     - every outstanding response within 2,000 cycles
     - Errors and containment
   * - Host AXI4 bursts
     - INCR and single-beat FIXED, up to 64 bytes a beat, no 4 KB crossing
     - Host AXI4 slave
