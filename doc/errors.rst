Errors and containment
======================

Every unit that detects an error sends the port's error unit a one-cycle pulse for it, together
with the 16-byte wire header of the TLP that caused it where there is one. The error unit keeps a
status bit, a counter and a header log per port, raises the port's interrupt, and runs containment
when the error is uncorrectable. The unit that detected the error takes its own action (an SLVERR,
a UR completion, a drop) whatever the error unit does with the report.

The error unit is on ``rst_n`` only. Its status, counters, header log and containment state
survive the port's soft reset, the containment release and ``presetn``.

Error table
-----------

The number of an error is its bit in ERROR_MASK and ERROR_STATUS, its pair of bits in the
severity vector (ERROR_SEVERITY, and ERROR_SEVERITY1 for error 16), and the index of its counter. Severity codes are 0 correctable, 1 advisory, 2 non-fatal and 3 uncorrectable.

.. list-table::
   :header-rows: 1

   * - Number
     - Error
     - Detector
     - Raised when
     - Default severity
     - Header
     - Action of the detector
   * - 0
     - Malformed TLP
     - receive checker
     - a received TLP breaks the wire format (unknown type, reserved bits, length against type)
     - uncorrectable
     - yes
     - TLP dropped
   * - 1
     - Unexpected completion
     - tag tracker
     - a completion matches no outstanding tag, a quarantined tag or a finished request
     - advisory
     - yes
     - completion dropped
   * - 2
     - Completion length
     - tag tracker
     - a completion's byte count, length or lower address does not fit its request
     - non-fatal
     - yes
     - SLVERR to the host request, tag quarantined
   * - 3
     - Completion status
     - tag tracker
     - a completion has status UR or CA
     - non-fatal
     - yes
     - SLVERR to the host request
   * - 4
     - Completion timeout
     - tag tracker
     - a request is not complete after CPL_TIMEOUT_US
     - non-fatal
     - no
     - SLVERR to the host request, tag quarantined
   * - 5
     - Credit overflow
     - credit manager
     - the partner sends a TLP beyond the credit advertised to it
     - uncorrectable
     - yes
     - none
   * - 6
     - Credit starvation
     - credit manager
     - a TX class waits for credits, or new flits wait for a full replay window, for
       STARVATION_TIMEOUT_US
     - uncorrectable
     - no
     - none
   * - 7
     - Completion flood
     - tag tracker
     - unexpected completions in one microsecond exceed FLOOD_LIMIT
     - uncorrectable
     - yes
     - completion dropped
   * - 8
     - Admission timeout
     - slave bridge
     - a host read waits ADMISSION_TIMEOUT cycles at admission for a read slot of the port
     - uncorrectable
     - no
     - SLVERR to that read
   * - 9
     - Unsupported request
     - receive checker
     - a received request is outside the DMA window or of a kind the root complex does not accept
     - non-fatal
     - yes
     - UR completion for a non-posted request, drop for a posted one
   * - 10
     - Surprise link down
     - link state machine
     - see Link training and recovery, section Surprise link down
     - uncorrectable
     - no
     - link leaves L0 or recovery, outstanding host requests of the port end with SLVERR
   * - 11
     - FEC correction
     - flit receiver
     - a received flit needed at least one corrected symbol
     - correctable
     - no
     - none
   * - 12
     - Uncorrectable flit
     - flit receiver
     - a received flit fails CRC after correction
     - correctable
     - no
     - flit discarded, replay recovers it
   * - 13
     - Replay
     - replay engine
     - a NAK from the partner is accepted and starts a resend
     - correctable
     - no
     - resend
   * - 14
     - Recovery
     - link state machine
     - the link enters recovery
     - correctable
     - no
     - retrain, replay state kept
   * - 15
     - Replay stall
     - replay engine
     - the ack timer expires and the transmitter resends from A
     - correctable
     - no
     - resend from A
   * - 16
     - Width change
     - link state machine
     - the link enters L0 at a width other than that of its previous L0 (Link training and
       recovery, section Width change)
     - correctable
     - no
     - LANE_STATUS.OLD_WIDTH keeps the previous width

Each error is at most one event per cycle. When two units report the same error in one cycle,
it counts once.

Mask, severity and status
-------------------------

A report goes through three steps two cycles after its pulse.

1. The error's counter counts it, whether the error is masked or not. Counters saturate at
   0xFFFF and are cleared only by ``rst_n``.
2. If the error's ERROR_MASK bit is set, nothing else happens.
3. Otherwise its ERROR_STATUS bit is set, the header log may take the report's header, and if its
   severity is uncorrectable the port enters containment.

An ERROR_STATUS bit stays set until software writes one to it. A new event in the cycle of the
write wins, so the bit stays set. Correctable, advisory and non-fatal differ only for software,
which uses them to sort errors. Only the uncorrectable severity starts containment.

The reset mask (0xF800) masks the five correctable errors 11 to 15, which happen in normal
operation on a noisy link and are watched through their counters. Error 16 (width change) is
correctable too but unmasked, so a degraded link raises the interrupt.

Header log
----------

The header log is empty after ``rst_n``. The first unmasked report that carries a header fills it
and sets HEADER_LOG_VALID. The log then stays locked, so later headers are not taken, until
software writes HEADER_LOG_CLEAR. When two units report headers in one cycle, the log takes the
one with the lower report index (flit receiver, replay engine, link, credit manager, receive
checker, tag tracker, host bridge). A clear and a new header in the same cycle leave the new
header in the log.

Interrupt
---------

A port's ``irq`` is a level that is high while any bit of ERROR_STATUS is set and not masked. It
goes high two cycles after the error's pulse. It goes low at the clock edge after the one that
completes the APB write that clears the last such bit or masks it, in the second cycle after its
access phase.

Containment
-----------

An unmasked uncorrectable error contains the port. ``contained`` rises two cycles after the
error's pulse and stays high until software releases the port. During containment the units act
as follows.

.. list-table::
   :header-rows: 1

   * - Unit
     - Action while contained
   * - Receive checker
     - forwards nothing more, received TLPs are dropped
   * - Ordering queues
     - drop every queued and newly arriving posted write and count them in POSTED_DROPPED
   * - Tag tracker
     - ends every outstanding request with error, returned to the slave bridge one beat per cycle
   * - Slave bridge
     - answers the ended requests and every new request for the port with SLVERR
   * - Master bridge
     - completes the AXI transactions it has already issued, discards their results, issues no new
       ones
   * - Link state machine
     - goes to disabled (sends disable training flits, then electrical idle)

Every outstanding host response for the port is returned within 2,000 cycles of the error, and a
write whose W beats wait behind a write to another link within 2,000 cycles of the last W beat of
that write. The error unit sets QUIESCED when the port has been contained for at least four cycles
and the master bridge, the tag tracker and the slave bridge all report that nothing is outstanding
for the port. QUIESCED reads as 0 whenever the port is not contained.

Release
~~~~~~~

Software normally reads POSTED_DROPPED, clears ERROR_STATUS and the header log and then writes
RELEASE. POSTED_DROPPED is kept in the ordering queues, so the port reset of the release clears it.

1. A RELEASE written while the port is not contained is ignored.
2. A RELEASE written while the port is contained but not quiesced is held, and acts when
   QUIESCED sets. A second RELEASE while one is held changes nothing.
3. In the cycle after the release acts, ``release_reset`` goes high for four cycles. It holds the
   port datapath (every unit of the port except the error unit) in reset. The port reset is
   released two cycles after ``release_reset`` falls.
4. ``contained`` falls in the same cycle as ``release_reset``. The port is still in reset for two
   more cycles, so every unit leaves reset with containment over.
5. The link state machine starts in detect. With ENABLE set and DISABLE_LINK clear, the link
   trains from detect, exchanges initial credits and returns to service. The replay and sequence
   state start afresh on both sides, because the port's training flits carry from_detect.

An uncorrectable error reported during the four cycles of ``release_reset`` keeps the port
contained: the reset pulse completes, ``contained`` stays high, and software has to release
again.

Soft reset
----------

PORT_CONTROL.SOFT_RESET holds the port datapath in reset for as long as it is set, exactly like
``release_reset``. The link drops at once without disable flits (PHY reset asserted, electrical
idle). The error unit keeps its status, counters, header log and containment, so a contained port
stays contained through a soft reset and still needs a release. When SOFT_RESET is cleared the
port leaves reset two cycles later and, with ENABLE set, trains from detect.

Because a soft reset forgets the outstanding AXI transactions of the master bridge and the tags
the slave bridge waits for, software sets SOFT_RESET only while the port is quiesced, before it is
first enabled, or when it knows no traffic to or from the port is outstanding. Software also
uses it before clearing DISABLE_LINK, because the partner retrains from detect with new sequence
state (see Link training and recovery, section Disabled).
