Registers
=========

Software sees Ikaite-RC through one APB4 register port with 32-bit registers at byte addresses.
The map holds a global block at 0x000 and one block of 0x100 bytes per link. Each port has two
links. Link A is the x8 core, which runs the whole port when it is not bifurcated, and link B is
the x4 core on lanes 4 to 7, which exists only while the port is bifurcated. The link blocks are
placed as follows.

.. list-table::
   :header-rows: 1

   * - Block
     - Port 0
     - Port 1
   * - Link A (the port block of release 1.1)
     - 0x100
     - 0x200
   * - Link B
     - 0x300
     - 0x400

Both kinds of block have the same layout. A register in a link block is named below by its offset
in the block, so the error status of port 1 link B is at 0x400 + 0x030 = 0x430. An unbifurcated
port is controlled through its link A block alone, exactly as in release 1.1. The C header
``sw/ikr_regs.h`` carries the same addresses, field positions and reset values.

Access rules
------------

The register file answers every transfer with zero wait states. It samples the read data and the
address decode in the setup phase and completes in the access phase. The only wait states come
after a ``presetn``, while the register fields are still in reset (section Resets).

.. list-table::
   :header-rows: 1

   * - Case
     - Behaviour
   * - Read of a mapped register
     - Returns the value, ``pslverr`` low. Reserved bits read as zero.
   * - Write of a read/write field
     - Only the bytes whose ``pstrb`` bit is set are written. Reserved bits are ignored.
   * - Write of a read-only register
     - Ignored, ``pslverr`` low.
   * - Address with no register (any hole in a block, 0x500 and above)
     - ``pslverr`` high on read and write, read data zero, nothing written.
   * - ``paddr[1:0]``
     - Ignored, the register is selected by ``paddr[15:2]``.
   * - ``pprot``
     - Ignored, every access is allowed.
   * - ``pstrb`` on a read
     - Ignored.

A value wider than 32 bits is split over a low and a high register. Writing one half takes effect
at once, so software changes a 64-bit window only while the unit that uses it is idle (port not
enabled, or no traffic to that window).

Field types used below are RW (read/write), RO (read-only), W1P (write one to pulse, reads as zero)
and W1C (reads the status, write one to clear).

Resets
------

The register file and the APB interface are reset by ``presetn`` alone. ``rst_n`` does not reset
them.

``presetn`` is asynchronous and can fall and rise at any point of the ``clk`` period. It clears the
APB handshake (``pready``, ``pslverr`` and the read data) at once. The register fields are cleared
on a clock edge instead, from ``presetn`` seen through a two-flop synchronizer. The units that use
the fields (the host bridge, the link cores and the lane steering) are reset by ``rst_n`` and the
port resets, not by ``presetn``. If a field changed between edges, those units could load it
inside their setup window, and two of them, or two bits of one field, could take it differently.
Because every field changes on an edge, each unit sees either the old value or the reset value in
any cycle. The timing is given in rising edges of ``clk`` counted from the change of ``presetn``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Edge
     - Effect
   * - At once when ``presetn`` falls
     - ``pready`` goes low. No access completes from here until after the release.
   * - First and second after the fall
     - The fields keep their values. A write that is in its access phase when ``presetn`` falls,
       or whose setup phase meets the fall, can still take effect whole at one of these edges.
   * - Third after the fall
     - Every field takes its reset value and holds it until the release.
   * - Second after the release
     - The fields leave reset.
   * - Third after the release
     - ``pready`` can rise again. An access whose setup phase is in the first cycle after the
       release completes after one wait state, and one whose setup phase is in the cycle of the
       release after two.

A fall or a release that comes close to an edge can be seen one edge later, which delays every
step above by one cycle.

When ``presetn`` alone is asserted, the port datapaths keep running and the following effects are
visible once the fields are in reset.

* Each port's ENABLE drops to 0. ENABLE is only looked at in the quiet step of detect, so a port
  waiting there stays in detect, while a link past that step goes on training or stays trained.
  Either way the port is no longer available to the host (new host requests to it get SLVERR)
  until software sets ENABLE again.
* DISABLE_LINK drops to 0 and SOFT_RESET drops to 0. A port that was disabled goes to detect and
  waits there for ENABLE. A port held in soft reset leaves reset.
* The MMIO, DMA and MSI windows become empty, the first configuration window moves to address 0
  and the second one is turned off. Host requests outside the first configuration window then get
  DECERR, and inbound requests from the partner fall outside the DMA window.
* The port mode does not change. The effective mode lives in the lane steering, which is on
  ``rst_n``, and PORT_MODE only reads it back, so a bifurcated port stays bifurcated and both of
  its links keep running. REFUSED clears. A mode command is a single-cycle pulse from one clock
  edge to the next. A ``presetn`` that falls during the pulse does not shorten it, so the lane
  steering takes the command with both cores' port reset pulse. A PORT_MODE write cut by
  ``presetn`` is carried out whole or not at all, and the register file keeps nothing pending.
* Timeouts, masks and severities return to their reset values and take effect at once.
* Error status, counters, the header log, containment and quiesced live in the error unit, which
  is on ``rst_n``, so they keep their values. POSTED_DROPPED, the sequence numbers and the partner
  credits belong to the port and keep their values too. No release, clear or mode command pulse is
  generated.

These effects apply to link B blocks as they do to link A blocks.

When ``rst_n`` alone is asserted, the register file keeps every value. The ports and bridges are
reset, error status, counters and the header log are cleared, and a port with ENABLE still set
trains again from detect. The lane steering returns every port to x8, so MODE reads 0 afterwards
while REFUSED keeps its value.

Global block
------------

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Bits
     - Field
     - Type
     - Reset
     - Description
   * - 0x000
     - ID
     - 31:0
     - ID
     - RO
     - 0x494B_0100
     - Block code 0x494B, major version 1 (bits 15:8), minor version 0 (bits 7:0)
   * - 0x004
     - BUILD
     - 3:0
     - PORTS
     - RO
     - 2
     - Number of ports
   * -
     -
     - 8
     - FEC
     - RO
     - build
     - 1 when FEC is built in
   * -
     -
     - 9
     - SELECTIVE
     - RO
     - build
     - 1 when selective replay is built in
   * -
     -
     - 10
     - BIFURCATION
     - RO
     - 1
     - 1 when each port can be split into two x4 links with PORT_MODE
   * -
     -
     - 31:16
     - REPLAY_DEPTH
     - RO
     - build
     - Replay buffer depth in flits
   * - 0x010, 0x014
     - MMIO0_BASE_LO, _HI
     - 63:0
     - MMIO_BASE
     - RW
     - all ones
     - First byte address of the port 0 MMIO window
   * - 0x018, 0x01C
     - MMIO0_LIMIT_LO, _HI
     - 63:0
     - MMIO_LIMIT
     - RW
     - 0
     - Last byte address of the port 0 MMIO window
   * - 0x020, 0x024
     - MMIO1_BASE_LO, _HI
     - 63:0
     - MMIO_BASE
     - RW
     - all ones
     - First byte address of the port 1 MMIO window
   * - 0x028, 0x02C
     - MMIO1_LIMIT_LO, _HI
     - 63:0
     - MMIO_LIMIT
     - RW
     - 0
     - Last byte address of the port 1 MMIO window
   * - 0x030, 0x034
     - CONFIG_BASE_LO, _HI
     - 63:29
     - CONFIG_BASE
     - RW
     - 0
     - Base of the 512 MB configuration window of the link A targets, bits 28:0 read as zero
   * - 0x038
     - ADMISSION
     - 15:0
     - ADMISSION_TIMEOUT
     - RW
     - 3200
     - Cycles a host read may wait at admission for a port's read slot
   * - 0x040, 0x044
     - MMIO0_B_BASE_LO, _HI
     - 63:0
     - MMIO_BASE
     - RW
     - all ones
     - First byte address of the port 0 link B MMIO window
   * - 0x048, 0x04C
     - MMIO0_B_LIMIT_LO, _HI
     - 63:0
     - MMIO_LIMIT
     - RW
     - 0
     - Last byte address of the port 0 link B MMIO window
   * - 0x050, 0x054
     - MMIO1_B_BASE_LO, _HI
     - 63:0
     - MMIO_BASE
     - RW
     - all ones
     - First byte address of the port 1 link B MMIO window
   * - 0x058, 0x05C
     - MMIO1_B_LIMIT_LO, _HI
     - 63:0
     - MMIO_LIMIT
     - RW
     - 0
     - Last byte address of the port 1 link B MMIO window
   * - 0x060
     - CONFIG_B_BASE_LO
     - 0
     - ENABLE
     - RW
     - 0
     - The second configuration window decodes requests
   * -
     -
     - 31:29
     - CONFIG_B_BASE
     - RW
     - all ones
     - Bits 31:29 of the second configuration window's base, bits 28:1 read as zero
   * - 0x064
     - CONFIG_B_BASE_HI
     - 31:0
     - CONFIG_B_BASE
     - RW
     - all ones
     - Bits 63:32 of the second configuration window's base

A window decodes the addresses from its base to its limit, both included. A window whose limit is
below its base is empty, which is the reset state. The MMIO windows at 0x010 to 0x02C belong to the
link A targets and those at 0x040 to 0x05C to the link B targets. Inside either configuration
window, address bit 28 selects the port. The first window reaches link A and the second one
link B.

The second configuration window has a base and no limit, so no base value would leave it empty. It
is turned on by ENABLE instead, which is 0 after reset, so software written for release 1.1 sees the
decode it always had. The base resets to the top 512 MB of the address space (CONFIG_B_BASE_LO reads
0xE000_0000 and CONFIG_B_BASE_HI 0xFFFF_FFFF). Requests for a link B target, through its MMIO window
or the second configuration window, get DECERR while the port is not bifurcated (Host AXI4 slave).

The admission timeout of 3,200 cycles (8 us) is longer than the wait for a read slot at a healthy
port, which is bounded by the partner's read latency (up to 4 us), the 1 us round trip and the
reads queued ahead. An admission timeout is uncorrectable by default, so the first one contains
the stuck port and every later request to it gets SLVERR at once. The other port therefore loses
the AR channel for at most one admission timeout per containment and then shares R with the flush,
about 3,700 cycles in all. That is under 5% of any measurement window of 185 us or more (Host AXI4
slave, section Admission timeout).

Link blocks
-----------

Port p's link A block starts at 0x100 × (p + 1) and its link B block at 0x300 + 0x100 × p. Offsets
0x0F4 to 0x0FC are holes. Every control field of a link B block has the same reset value as in a
link A block, and the two blocks of a port are written independently. A link B block controls and
shows the x4 core. While the port is not bifurcated that core is held in reset, so its control
fields are stored but have no effect on the link, and its status registers read as a core in reset.
The core's error unit keeps running in either mode, as it does through any port reset, so a write to
link B's ERROR_STATUS, ERROR_MASK or HEADER_LOG_CLEAR acts on its status, header log and ``irq`` as
it does while the port is bifurcated.

Control registers
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Field
     - Type
     - Reset
     - Description
   * - 0x000
     - PORT_CONTROL
     - 0
     - ENABLE
     - RW
     - 0
     - Train the link from detect and make the port available to the host
   * -
     -
     - 1
     - SOFT_RESET
     - RW
     - 0
     - Hold the port datapath in reset (see Errors and containment)
   * -
     -
     - 2
     - DISABLE_LINK
     - RW
     - 0
     - Take the link to disabled. Host requests that the link admitted but had not sent wait until
       SOFT_RESET answers them with SLVERR, and a write among them holds W for every link until
       then, so software stops host traffic to the link and waits for its responses before it
       sets the bit.
   * -
     -
     - 3
     - WRITE_FENCE
     - RW
     - 0
     - Master bridge waits for earlier B responses before each write without RO
   * -
     -
     - 6:4
     - MAX_PAYLOAD
     - RW
     - 2
     - Maximum payload, 128 << value bytes. A write above 2 stores 2.
   * -
     -
     - 10:8
     - MAX_READ_REQUEST
     - RW
     - 2
     - Maximum read request, 128 << value bytes. A write above 2 stores 2.
   * - 0x004
     - PORT_COMMAND
     - 0
     - RELEASE
     - W1P
     - 0
     - Release the port from containment once quiesced
   * -
     -
     - 1
     - HEADER_LOG_CLEAR
     - W1P
     - 0
     - Empty the header log and unlock it
   * - 0x008
     - PORT_IDENTITY
     - 15:0
     - REQUESTER_ID
     - RW
     - 0x0000
     - Requester ID of host requests and completer ID of completions
   * -
     -
     - 23:16
     - LINK_NUMBER
     - RW
     - 0
     - Link number sent in training flits
   * - 0x00C
     - CPL_TIMEOUT
     - 15:0
     - CPL_TIMEOUT_US
     - RW
     - 50000
     - Completion timeout in microseconds. A write below 50 stores 50 and one above 50000
       stores 50000.
   * - 0x010
     - STARVATION_TIMEOUT
     - 15:0
     - STARVATION_TIMEOUT_US
     - RW
     - 10
     - Microseconds a class may wait in L0 for credits or for the partner to be seen, or new flits
       for a full replay window
   * - 0x014
     - ACK_TIMEOUT
     - 15:0
     - ACK_TIMEOUT
     - RW
     - 0
     - Cycles without ack progress, with flits unacked, before a resend from A. 0 selects the
       automatic timeout of Link training and recovery, section Timers at each width.
   * - 0x018
     - NAK_TIMEOUT
     - 15:0
     - NAK_TIMEOUT
     - RW
     - 0
     - Cycles after a NAK before the receiver falls back to go-back-N. 0 selects the automatic
       timeout of Replay, section NAK timeout, and does not turn the timer off.
   * -
     -
     - 23:16
     - NAK_REPEAT
     - RW
     - 32
     - Cycles after the NAK of E before it is repeated once, 0 turns the repeat off. See Replay,
       section Receiver, for the range of useful values.
   * - 0x01C
     - RECOVERY_TIMEOUT
     - 15:0
     - RECOVERY_TIMEOUT
     - RW
     - 8000
     - Cycles recovery may take, its lane test included, before it is surprise link down
   * - 0x020
     - RECOVERY_RUN
     - 7:0
     - RECOVERY_RUN
     - RW
     - 8
     - Consecutive uncorrectable flits in L0 that start recovery, 0 turns this trigger off. The
       reset value is twice the longest transient burst of the link (Link training and recovery,
       section Recovery).
   * - 0x024
     - FLOOD_LIMIT
     - 15:0
     - FLOOD_LIMIT
     - RW
     - 16
     - Unexpected completions in one microsecond above which a completion flood is raised
   * - 0x028
     - ERROR_MASK
     - 16:0
     - ERROR_MASK
     - RW
     - 0xF800
     - One bit per error. A masked error is counted and nothing else.
   * - 0x02C
     - ERROR_SEVERITY
     - 31:0
     - ERROR_SEVERITY
     - RW
     - 0x003B_FEA7
     - Two bits per error, error e at bits 2e+1:2e
   * - 0x030
     - ERROR_STATUS
     - 16:0
     - ERROR_STATUS
     - W1C
     - 0
     - One bit per error, set by an unmasked error
   * - 0x040, 0x044
     - DMA_BASE_LO, _HI
     - 63:0
     - DMA_BASE
     - RW
     - all ones
     - First address of the inbound DMA window
   * - 0x048, 0x04C
     - DMA_LIMIT_LO, _HI
     - 63:0
     - DMA_LIMIT
     - RW
     - 0
     - Last address of the inbound DMA window
   * - 0x050, 0x054
     - MSI_BASE_LO, _HI
     - 63:0
     - MSI_BASE
     - RW
     - all ones
     - First address of the MSI window
   * - 0x058, 0x05C
     - MSI_LIMIT_LO, _HI
     - 63:0
     - MSI_LIMIT
     - RW
     - 0
     - Last address of the MSI window

The DMA and MSI windows follow the rule of the MMIO windows, so both are empty after reset.
Error numbers and severity codes are listed in Errors and containment. The severity reset value
gives every error the default severity of that table.

The timeouts are sized for the 1 us (400 cycle) round trip. The automatic ack timeout of at least
1,000 cycles covers a round trip, the partner's ack scheduling and a full go-back-N resend ahead of
the acked flit, and grows with the round trip and the NAK timeout at lower widths. The automatic
NAK timeout follows the measured round trip (Replay, section NAK timeout). The recovery timeout of
8,000 cycles (20 us) covers the longest recovery at x2 with one restart of its lane test (Link
training and recovery, section Timers at each width).

Status registers
~~~~~~~~~~~~~~~~

Every status register is read-only.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Field
     - Reset
     - Description
   * - 0x034
     - LINK_STATUS
     - 2:0
     - LINK_STATE
     - 0
     - 0 detect, 1 polling, 2 config, 3 L0, 4 recovery, 5 disabled (timing in Link training and
       recovery, section Disabled)
   * -
     -
     - 4
     - LINK_UP
     - 0
     - Link is in L0
   * -
     -
     - 5
     - CONTAINED
     - 0
     - Port is in containment
   * -
     -
     - 6
     - QUIESCED
     - 0
     - Port is contained and neither bridge has anything outstanding for it
   * -
     -
     - 7
     - HEADER_LOG_VALID
     - 0
     - The header log holds a header and is locked
   * - 0x038
     - POSTED_DROPPED
     - 31:0
     - POSTED_DROPPED
     - 0
     - Posted writes dropped by containment
   * - 0x03C
     - SEQUENCE
     - 7:0
     - ACKED
     - 0
     - Replay sequence A, oldest unacked
   * -
     -
     - 15:8
     - NEXT
     - 0
     - Replay sequence S, next to send
   * -
     -
     - 23:16
     - EXPECTED
     - 0
     - Receive sequence E, next expected
   * - 0x060
     - PARTNER_POSTED
     - 11:0
     - DATA
     - 0
     - Partner's initial posted data credit (16-byte units, 0 infinite)
   * -
     -
     - 23:16
     - HEADER
     - 0
     - Partner's initial posted header credit (0 infinite)
   * - 0x064
     - PARTNER_NON_POSTED
     - 23:0
     - as above
     - 0
     - Partner's initial non-posted credits
   * - 0x068
     - PARTNER_COMPLETION
     - 23:0
     - as above
     - 0
     - Partner's initial completion credits
   * - 0x06C
     - ROUND_TRIP
     - 15:0
     - ROUND_TRIP
     - 0
     - Largest round trip measured since the link last entered L0, in cycles, saturating at
       0xFFFF. 0 until the first sample. See Replay, section NAK timeout.
   * - 0x070
     - HEADER_LOG0
     - 31:0
     - HEADER_LOG
     - 0
     - Logged header bytes 0 to 3 (byte 0 in bits 31:24)
   * - 0x074
     - HEADER_LOG1
     - 31:0
     - HEADER_LOG
     - 0
     - Logged header bytes 4 to 7
   * - 0x078
     - HEADER_LOG2
     - 31:0
     - HEADER_LOG
     - 0
     - Logged header bytes 8 to 11
   * - 0x07C
     - HEADER_LOG3
     - 31:0
     - HEADER_LOG
     - 0
     - Logged header bytes 12 to 15, zero for a 3-DW header
   * - 0x080 + 4e
     - ERROR_COUNT0 to ERROR_COUNT15
     - 15:0
     - COUNT
     - 0
     - Events of error e, saturating at 0xFFFF

So HEADER_LOG0 reads DW0 of the failing TLP exactly as it was on the wire. The partner credits
are the values received in training, and they are the counts the transmitter started from, not
the credits available now.

POSTED_DROPPED is kept in the port datapath, not in the error unit, so every port reset clears
it (``rst_n``, SOFT_RESET and the containment release). It includes a dropped write from the third
clock edge after the cycle in which it was dropped. The count is kept in two 16-bit halves, and the upper half takes the carry one cycle
after the lower half wraps. The register keeps its old value during that cycle, so a drop that
carries the count into bit 16 shows one edge later (the fourth), and software never reads a count
with half of a carry in it.

Lane registers
~~~~~~~~~~~~~~

These registers control and show the lanes and the link width (Link training and recovery,
section Lanes and width).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Field
     - Type
     - Reset
     - Description
   * - 0x0C0
     - ERROR_COUNT16
     - 15:0
     - COUNT
     - RO
     - 0
     - Width changes (error 16), saturating at 0xFFFF
   * - 0x0C4
     - ERROR_SEVERITY1
     - 1:0
     - ERROR_SEVERITY
     - RW
     - 0
     - Severity of error 16, bits 33:32 of the severity vector
   * - 0x0C8
     - LANE_CONTROL
     - 1:0
     - MAX_WIDTH
     - RW
     - 3
     - Widest width the port offers in its next lane test: 3 x8, 2 x4, 1 x2. A write of 0 stores 1.
   * -
     -
     - 4
     - REPAIR_ENABLE
     - RW
     - 1
     - Return to a wider group once it works in both directions
   * -
     -
     - 15:8
     - STABLE_BLOCKS
     - RW
     - 16
     - Blocks with an unchanged receive mask before the lane test freezes it. A write of 0 stores 1.
   * - 0x0CC
     - LANE_COMMAND
     - 0
     - RETRAIN
     - W1P
     - 0
     - Enter recovery from L0, with a lane test at MAX_WIDTH
   * -
     -
     - 1
     - CLEAR_COUNTS
     - W1P
     - 0
     - Clear the eight LANE_CORRECTED counters
   * - 0x0D0
     - REPAIR_TIME
     - 15:0
     - REPAIR_TIME_US
     - RW
     - 1000
     - Microseconds a wider group must stay good before a repair, and the first hold-off of a lane
       marked bad. A write of 0 stores 1.
   * - 0x0D4
     - LANE_ERROR
     - 15:0
     - LIMIT
     - RW
     - 1000
     - Corrected symbols of one lane in a window above which the lane is marked bad, 0 turns the
       trigger off
   * -
     -
     - 31:16
     - WINDOW_US
     - RW
     - 100
     - Window length in microseconds. A write of 0 stores 1.
   * - 0x0D8
     - LANE_RECOVERY
     - 3:0
     - LIMIT
     - RW
     - 4
     - Recoveries started by RECOVERY_RUN in a window that make the next lane test long, 0 never
   * -
     -
     - 31:16
     - WINDOW_US
     - RW
     - 10000
     - Window length in microseconds. A write of 0 stores 1.
   * - 0x0DC
     - LANE_STATUS
     - 1:0
     - WIDTH
     - RO
     - 0
     - Width in use: 3 x8, 2 x4, 1 x2, 0 before the first lane test ends
   * -
     -
     - 3:2
     - GROUP
     - RO
     - 0
     - Active group
   * -
     -
     - 5:4
     - OLD_WIDTH
     - RO
     - 0
     - Width of the L0 before the last width change
   * -
     -
     - 6
     - LANE_TEST
     - RO
     - 0
     - A lane test is running
   * -
     -
     - 7
     - LONG_TEST
     - RO
     - 0
     - The lane test running, or the last one, is long
   * -
     -
     - 15:8
     - RECEIVE_MASK
     - RO
     - 0
     - Receive mask frozen in the last lane test
   * -
     -
     - 23:16
     - PARTNER_MASK
     - RO
     - 0
     - Partner's frozen mask from the last lane test
   * -
     -
     - 31:24
     - BAD_LANES
     - RO
     - 0
     - Lanes marked bad for corrected symbols
   * - 0x0E0 + 4k
     - LANE_CORRECTED01 to LANE_CORRECTED67
     - 15:0, 31:16
     - COUNT
     - RO
     - 0
     - Corrected symbols of lane 2k in bits 15:0 and of lane 2k+1 in bits 31:16, saturating at
       0xFFFF, 0 in the lite build

Error 16 (width change) has bit 16 of ERROR_MASK and ERROR_STATUS. ERROR_MASK keeps its reset
value 0xF800, so error 16 is unmasked. LANE_STATUS, the lane counters
and the marks of bad lanes are in the port datapath and are cleared by every port reset, and
ERROR_COUNT16 and the severity are in the error unit like the other errors.

Port mode
~~~~~~~~~

PORT_MODE is at offset 0x0F0 of both blocks of a port. It shows the port's effective mode, which
the lane steering holds, and in the link A block it takes the mode command. The link B block's
PORT_MODE ignores writes.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Field
     - Type
     - Reset
     - Description
   * - 0x0F0
     - PORT_MODE
     - 0
     - MODE
     - RO
     - 0
     - Effective mode of the port: 0 one x8 link, 1 two x4 links. On a write to the link A block
       with COMMAND set, this bit gives the mode requested.
   * -
     -
     - 1
     - PRESENT
     - RO
     - 1 (A), 0 (B)
     - The block's link exists: always 1 in a link A block, equal to MODE in a link B block
   * -
     -
     - 4
     - COMMAND
     - W1P
     - 0
     - Link A block only. Send a mode command for the mode in bit 0 to the lane steering.
   * -
     -
     - 8
     - REFUSED
     - W1C (A), RO (B)
     - 0
     - The lane steering refused a mode command since this bit was last cleared. Set in both
       blocks of the port. A write of 1 to the link A block clears it.

The command reaches the lane steering in the cycle after the access phase of the write and lasts one
cycle. A write with COMMAND set and byte 0 strobed sends exactly one command, and no other write,
reset or block sends one. The steering takes a command only while both links of the port are
disabled and have nothing outstanding at AXI, and refuses it otherwise (Lane steering). A taken
command changes MODE and resets both cores of the port, and both links then train from detect. A
refused one leaves MODE as it was and sets REFUSED in the cycle after the steering reports it. If a
refusal and a write that clears REFUSED arrive in the same cycle, REFUSED is set, so a refusal is
never lost.

Software disables both links first (ENABLE low, or DISABLE_LINK set, in both blocks), then writes
0x0000_0111 or 0x0000_0110 to the link A block's PORT_MODE, which clears REFUSED and asks for
the bifurcated or the x8 mode. It then polls PORT_MODE until MODE shows the requested mode or
REFUSED reads 1.

Bring-up example
----------------

A typical port 0 bring-up writes the MMIO window of port 0 (0x010 to 0x01C), the DMA and MSI
windows (0x140 to 0x15C), the requester ID (0x108), and then sets ENABLE (0x100 = 0x0000_0221,
which keeps the payload and read request sizes at 512 bytes). Software then polls LINK_STATUS
(0x134) until LINK_UP reads 1. The configuration window at CONFIG_BASE is usable from reset, so
enumeration of the partner can start as soon as the link is up.

To run port 0 as two x4 links, software first bifurcates it. After reset both links are disabled,
so the command is taken. Software writes 0x0000_0111 to 0x1F0 and polls 0x1F0 until it reads
0x0000_0003. It then sets up link A through the block at 0x100 as above and link B through its
MMIO window at 0x040 to 0x04C and its block at 0x300, and points the second configuration window
at free address space with ENABLE set (for example 0x060 = 0x4000_0001 and 0x064 = 0 for a window
at 0x4000_0000). Link B's partner is then enumerated through that window with address bit 28
clear.
