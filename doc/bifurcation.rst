Bifurcation
===========

A board can hang two x4 flash modules on the eight lanes of one port. Software then bifurcates the
port. Lanes 0 to 3 form link A and lanes 4 to 7 form link B, and each link is a port of its own
toward the host and toward its partner, with its own training, replay, credits, tags, errors,
containment, registers and interrupt. What the other chapters say of a port holds for each link
of a bifurcated port, except where this chapter says otherwise. An unbifurcated port behaves as in
release 1.1, apart from four things: the 9-bit DMA ID (section DMA master merge), the drain that
now makes a soft reset with DMA transactions outstanding safe (section Drain), the register
stage of the lane steering, one cycle each way at the PIPE (section Lane steering), and the
merge's register stage, one cycle each way at the DMA master.

Link cores
----------

Each port holds two link cores. A link core is the whole port stack of release 1.1, from the
transaction layer down to and including the lane unit, with its own DMA master bridge. The x8 core
is the core of release 1.1 and always carries link A. The x4 core is the same RTL with a
configuration that the package function ``ikr_x4_cfg`` derives from the block's own, and it
carries link B. While the port is unbifurcated the x8 core runs all eight lanes and the x4 core is
held in reset.

.. list-table::
   :header-rows: 1
   :widths: 22 24 24 30

   * - Item
     - x8 core (link A)
     - x4 core (link B)
     - Reason
   * - PIPE lanes
     - 0 to 7 unbifurcated, 0 to 3 bifurcated
     - 4 to 7, as its own lanes 0 to 3
     -
   * - Replay buffer
     - 128 flits
     - 64 flits
     - At x4 a flit takes eight cycles, so the 1 us wire delay of 400 cycles is 50 flits plus the
       same fixed latency in cycles as at x8. 64 slots leave the margin in cycles that 128 leave
       at x8.
   * - Hold buffer
     - 32 flits, two in the lite build
     - 32 flits, two in the lite build
     - The flit-time terms of the NAK path double at x4. 16 flits would leave about two flits of
       margin on the board's channel and break the repeat time rule of Replay, section Receiver.
   * - Tags
     - 256
     - 128
     - A bifurcated port still holds 256 non-posted requests, and use case 3's tag fill holds 128
       on each link at once.
   * - Transmit posted payload
     - 8 KB
     - 4 KB
     - Sized for half the rate of x8
   * - Transmit completion payload
     - 32 KB
     - 16 KB
     - Sized for half the rate of x8
   * - Receive posted payload
     - 32 KB
     - 16 KB, 832 data credits advertised
     - Sized for half the rate of x8. The header counts do not change, so the rule of Flow
       control (the buffer less 48 bytes per advertised header) gives (16,384 - 64 x 48) / 16.
   * - Completion buffer
     - 32 KB
     - 16 KB
     - Sized for half the rate of x8
   * - DMA reads and writes outstanding
     - 128 and 64
     - 128 and 64
     - Each bridge keeps its own figures, so the port's master holds up to 256 reads and 128
       writes while bifurcated.
   * - Register block of port p
     - 0x100 x (p + 1)
     - 0x300 + 0x100 x p
     - Same layout (Registers)
   * - Interrupt
     - ``irq[2p]``
     - ``irq[2p+1]``
     -

At top level a link is named by its target index ``t = 2p + l``, where p is the port and l is 0
for link A and 1 for link B. The host slave bridge, the register file and ``irq`` use this index.

Lane steering
-------------

Each port has a lane steering unit between its two cores and the PIPE. It holds the port's
effective mode, takes or refuses mode commands (section Port mode) and routes the lanes. It
registers the lanes in both directions, so it adds one cycle each way between a core and the PIPE,
in both modes.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Mode
     - PIPE lanes 0 to 3
     - PIPE lanes 4 to 7
     - Group 0 framing and PHY controls
     - Group 1 framing and PHY controls
   * - Unbifurcated (``ModeX8``)
     - x8 core lanes 0 to 3
     - x8 core lanes 4 to 7
     - x8 core
     - x8 core, the same values as group 0
   * - Bifurcated (``ModeBifurcated``)
     - x8 core lanes 0 to 3
     - x4 core lanes 0 to 3
     - x8 core
     - x4 core

The table holds in both directions. On transmit, unbifurcated, the steering drives the x8 core's
one ``data_valid``, ``start_flit``, ``elec_idle``, ``power_down`` and ``phy_reset_n`` onto both
groups. On receive, bifurcated, each core takes ``data_valid``, ``start_flit`` and ``phy_status``
of its own group.

Framing of an unbifurcated port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Unbifurcated, the x8 core takes ``data_valid`` and ``start_flit`` from its active group and
``phy_status`` from group 0. The active group follows the width and group in use (LANE_STATUS).
It is group 1 at x4 on lanes 4 to 7 and at x2 on lanes 4 and 5 or 6 and 7, and group 0 at every
other width and before the first lane test ends. The width in use changes only at the end of a
lane test, so a lane test frames on the group of the width before it. A PHY that gangs its groups,
as it must in this mode (Interface, section PIPE), gives both groups the same values, so the
choice matters only when it does not.

While the core's width in use is x8, a cycle in which ``data_valid``, or ``data_valid`` and
``start_flit`` together, differ between the groups is a lane event on lanes 4 to 7. The steering
then shows those lanes to the core out of lock for 8 cycles, and every further mismatch starts the
8 cycles again. Four cycles out of lock are the lane unit's loss rule, and 8 also cover a whole
lane test block.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Where
     - Effect of a mismatch
   * - L0 or recovery at x8
     - Recovery, as for lanes 4 to 7 lost
   * - Lane test started from x8
     - Lanes 4 to 7 fail their blocks while the mismatch lasts, so the lane test leaves them out.
   * - Any other width
     - None. The groups are not compared.

A bifurcated port never compares the groups. A PHY that frames group 1 a cycle off therefore
leaves the link at x4 on lanes 0 to 3 for good, because lanes 4 to 7 framed by group 0 fail every
LT0 block and never become repair candidates. A PHY that keeps both groups' framing through a loss
of lanes 0 to 3 lets the link degrade onto lanes 4 to 7 (section Mismatch between mode and board).

Lanes within a link
~~~~~~~~~~~~~~~~~~~

Each link numbers its own lanes 0 to 3, in the lane byte of its lane test blocks, in flit striping
and in its lane registers. An x4 partner on PIPE lanes 4 to 7 therefore sees an ordinary x4 port.
For example, PIPE lane 6 of a bifurcated port is lane 2 of link B. Link B's lane test blocks on it
carry lane byte 2, and at x4 flit byte i of link B travels on PIPE lane ``4 + (i mod 4)``. If link
B degrades to x2 on its own lanes 2 and 3, it uses PIPE lanes 6 and 7. The lane registers of each
link of a bifurcated port show lanes 0 to 3 only, in the link's own numbers.

Lanes present
~~~~~~~~~~~~~

Each core gets a mask of the lanes present from the steering: 0xFF for the x8 core while the port
is unbifurcated, and 0x0F for the x8 core while it is bifurcated and for the x4 core always. A lane
that is absent is never in a receive mask, never a lane event, a repair candidate or an error-limit
mark, and sends electrical idle. A core with lanes 4 to 7 absent therefore never runs wider than x4,
and the x8 core's width cap is x4 while the port is bifurcated, whatever MAX_WIDTH holds. A
bifurcated link degrades to x2 on its own two lane pairs and repairs to x4 as an x8 link does
within its groups. Link training and recovery, section Lanes present, gives the details.

Port mode
---------

The effective mode of each port lives in its lane steering, which is reset by ``rst_n`` only.
Software changes it with a mode command, a write of PORT_MODE in the link A block of the port
(0x1F0 for port 0, 0x2F0 for port 1) with COMMAND (bit 4) set and the new mode in bit 0. The
steering judges the command in the cycle it arrives and never holds it for later. It takes it only
while both links of the port are disabled and have nothing outstanding at AXI.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Condition, for each link of the port
     - Meaning
   * - Link disabled
     - The core is held in reset (SOFT_RESET, or the x4 core of an unbifurcated port), or
       LINK_STATUS.LINK_STATE is detect or disabled while ENABLE is clear or DISABLE_LINK is set.
       LINK_STATE turns only after the last disable flit (Link training and recovery, section
       Disabled).
   * - Nothing outstanding at AXI
     - The host slave bridge has nothing unfinished for the link (``host_idle`` of Host AXI4
       slave, section Containment), and the DMA master merge counts no owed W beat and no
       outstanding AR or AW of its core.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Case
     - Outcome
   * - Both conditions hold for both links
     - The command is taken. The effective mode becomes the one written, PORT_MODE.MODE and the
       PIPE ``mode`` output follow it, and both cores get a port reset pulse. A command that names
       the mode already in effect is taken the same way and only pulses the resets.
   * - Any condition fails
     - The command is refused. The mode is unchanged, no reset is pulsed, and PORT_MODE.REFUSED
       is set. It stays set until software writes 1 to bit 8 of PORT_MODE.
   * - Write of PORT_MODE in a link B block
     - Ignored, no command is issued.
   * - ``rst_n``
     - The mode returns to unbifurcated.
   * - ``presetn``
     - The mode does not change, and nothing is left pending. A command whose APB write completed
       before ``presetn`` is judged as usual. PORT_MODE reads back the effective mode as soon as
       ``presetn`` is released.

The port reset pulse of a taken command resets replay and sequence state, lane marks and counts
in both cores, so both links start fresh and train from detect, as far as ENABLE and DISABLE_LINK
allow. Without it, a link leaving disabled would keep its replay and sequence state, and the
restarted partner's flits would be taken as duplicates (design review, case B8). The mode output
changes only while both links are disabled, and the reset that follows takes ``phy_reset_n`` of
both groups low, so the PHY starts both groups from reset in the new mode.

PORT_MODE.MODE reads the effective mode in both blocks of a port. PRESENT reads 1 in the link A
block and equals MODE in the link B block, so link B reads as not present while the port is
unbifurcated. The rest of link B's block can be written in either mode, which lets software set up
link B before the command. The Registers chapter lists the fields.

Example: port 0 runs at x8 under traffic and is to be bifurcated.

1. Software stops host traffic to port 0 and waits for its responses.
2. It sets DISABLE_LINK (0x100 bit 2) and waits until LINK_STATE (0x134 bits 2:0) reads 5. The
   partner's DMA traffic stops with the link, and the master finishes what it has issued.
3. It writes 0x0000_0011 to 0x1F0. PORT_MODE then reads MODE 1 and REFUSED 0. If REFUSED reads 1,
   something was still outstanding, and software writes 0x0000_0100 to clear REFUSED and tries
   again.
4. It sets up link B's windows and identity: MMIO window B of port 0 at 0x040 to 0x04C,
   CONFIG_B_BASE at 0x060 if it is not yet set, DMA and MSI windows at 0x340 to 0x35C and the
   requester ID at 0x308.
5. It writes 0x0000_0221 to PORT_CONTROL of both blocks (0x100 and 0x300), which clears
   DISABLE_LINK and sets ENABLE, and polls LINK_UP in 0x134 and 0x334.

The command's reset pulse has already reset link A, so DISABLE_LINK can be cleared without the
SOFT_RESET that Link training and recovery, section Disabled, otherwise asks for.

DMA master merge
----------------

Each port has one DMA AXI4 master toward the SoC, and the merge joins the two cores' masters onto
it. The merge sits on ``rst_n`` only, so it keeps running while either core is reset. Its ID is one
bit wider than a core's. Bit 8 names the core (0 for the x8 core, 1 for the x4 core), and bits 7:0
carry the core's own ID, which is 0 on both channels (DMA AXI4 master, section AXI fields). The
port's DMA IDs are therefore 0x000 for link A and 0x100 for link B. An unbifurcated port uses ID
0x000 only.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Channel
     - Rule
   * - AR
     - Round robin between the cores that have an AR waiting. A core that has just won goes last.
   * - AW
     - Round robin in the same way.
   * - W
     - In AW order. W is locked to the core of the oldest AW whose beats are not all sent, until
       that burst's WLAST. The next burst's first beat can follow WLAST in the next cycle, so the
       merge adds no idle cycle between bursts.
   * - R
     - Returned to the core that ID bit 8 names. ``r_ready`` is high in every cycle outside
       ``rst_n``.
   * - B
     - Returned to the core that ID bit 8 names. ``b_ready`` is high in every cycle outside
       ``rst_n``.

R and B need no arbitration in the merge, because each core accepts every R and B beat in the
cycle it arrives (section Rules between the cores). Every channel passes a two-entry register
slice on the port side, so a request taken from a core is valid at the port one cycle later, and
an R or B beat taken at the port reaches its core one cycle later. A burst's W beats leave the
port only after the port has taken its AW, as the DMA AXI4 master chapter requires.

The merge counts per core the AWs it has forwarded, the W beats still owed on them, and the ARs
and AWs outstanding. An AR is outstanding until its RLAST and an AW until its B. Once the merge
has taken an AR or AW from a core, the port's master carries it out to the end, whatever happens
to the core.

Drain
~~~~~

When a core's port reset is asserted (soft reset, containment release or a mode command) while
the merge counts something for that core, the merge drains the core.

1. It finishes the core's owed W beats in their turn in AW order, with every strobe low. WLAST is
   set on each burst's last beat. Beats that the merge took from the core before its reset, at
   most two in the W slice, still leave with their data and strobes, so memory receives what the
   core sent before the reset and nothing after it.
2. It accepts and drops every R and B beat whose ID bit 8 names the core.
3. It keeps the core in reset until every count of the core is zero, so the core never leaves reset
   while the fabric still owes it a response. A core whose counts are zero when its reset is
   asserted leaves reset when the reset ends.

The other core's traffic goes on throughout, apart from the W cycles that the zero-strobe beats
take in their turn.

Example: port 0 is bifurcated and both partners stream DMA writes. The merge has forwarded an
8-beat AW of link B and taken three of its W beats from the core when software sets link B's
SOFT_RESET. The three beats leave with their data, the merge then sends the five remaining beats
with strobes low and WLAST on the last, and hands W to link A's next burst. The B of the write arrives later with ID 0x100 and is dropped.
Link B leaves its reset once SOFT_RESET is clear and that B and the RLAST of every read link B had
outstanding have arrived.

The drain also makes a soft reset of a busy unbifurcated port safe. In release 1.1 such a reset
left the fabric with transactions nobody answered. It now finishes them in the same way.

Host figures per link
---------------------

The host slave bridge decodes to four link targets and admits, orders and returns per link (Host
AXI4 slave). A bifurcated port splits its host figures evenly between its links, and an
unbifurcated port's link A keeps the figures of release 1.1.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Figure
     - Unbifurcated, link A
     - Bifurcated, link A
     - Bifurcated, link B
   * - Host reads outstanding
     - 32
     - 16
     - 16
   * - R beats outstanding
     - 512
     - 256
     - 256
   * - Host writes outstanding
     - 64
     - 32
     - 32

The limit of 64 host reads over the whole slave does not change. The admission timeout (Host
AXI4 slave, section Admission timeout) counts for the link whose read waits, and contains that
link. Link B's MMIO window (MMIO_B of
port p at 0x040 + 0x10 x p) and the configuration window B (CONFIG_B_BASE at 0x060, 512 MB, bit 28
selecting the port as in the first window) decode to DECERR while that port is unbifurcated, and
both are empty at reset, so software of an unbifurcated system decodes exactly as before.
Configuration window A still reaches link A of the port that bit 28 selects.

An AXI ID outstanding at one link is accepted on AW or AR and waits at admission until every
response of that ID from the other link has been returned, the sibling included. The R channel gives its turns per port, as in release 1.1, and splits a bifurcated
port's turn between its two links, so a containment flush of 512 beats still shares R three ways
and meets 2,000 cycles. B order and read return are per link.

Rules between the cores
-----------------------

The two cores of a port share the port's DMA master and the host slave. These rules keep one link
from holding up the other.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Rule
     - Reason
   * - Each bridge accepts every R and B beat in the cycle it arrives. It reserves at AR issue the
       completion payload space and a completion record that holds every completion header the
       read will need (DMA AXI4 master). UR answers go to the transmit completion header queue
       without entries of their own, and never hold up R.
     - A core that held R or B would stall the other core's beats behind it on the shared channel
       (design review, case B2).
   * - ``r_ready`` and ``b_ready`` of each core's master and of the port's master are high in every
       cycle outside reset, and assertions check it.
     - The same
   * - A bridge issues AW only when its whole burst can follow on W at one beat per cycle.
     - W is locked to a burst until WLAST, so a burst that waits for data holds W for both cores.
   * - The merge drains a core in reset (section Drain).
     - A core reset in the middle of a burst would otherwise hold W for good (case B1).
   * - The host slave drops the posted data of a link that is contained or in reset, and answers
       its B with SLVERR. A surprise link down contains the link by default.
     - The link's writes then leave the shared W channel at the rate the host sends them.

DMA W carries two x4 links at 85% in 54.4 bytes a cycle of its 64, or 61.2 with unaligned bursts
of nine beats, so the merge is not the limit. The host's W channel carries 64 bytes a cycle for
all four links. Any two links at 85% fit, and four busy x4 links get about half their rate each,
as two busy x8 ports do (design review, case 10).

Resets
------

.. list-table::
   :header-rows: 1
   :widths: 18 41 41

   * - Reset
     - Unbifurcated port
     - Bifurcated port
   * - ``rst_n``
     - As in release 1.1. The x4 core and the merge are reset with the rest, and the x4 core stays
       held in reset afterwards.
     - Both cores, the merge and the steering are reset, and the port returns to unbifurcated. Link
       A trains as an x8 port if its ENABLE is set, and link B is held in reset. Software
       disables link A and issues the mode command again to bifurcate.
   * - ``presetn``
     - As in release 1.1. The mode does not change.
     - The mode does not change and both links keep running. Each link's control fields take their
       reset values as in release 1.1, so both lose ENABLE and their windows, and the
       configuration window B becomes empty.
   * - SOFT_RESET of link A
     - Resets the x8 core. The merge drains the core's DMA transactions, and the core leaves
       reset only after them.
     - Resets the x8 core alone, with the drain. Link B keeps running within the sibling bounds.
   * - SOFT_RESET of link B
     - No effect, because the x4 core is held in reset anyway. A bit still set when the port is
       bifurcated keeps link B in reset until it is cleared.
     - Resets the x4 core alone, with the drain. Link A keeps running within the sibling bounds.
   * - Containment release
     - As in release 1.1
     - Per link, as in Errors and containment
   * - Mode command taken
     - Port reset pulse of both cores
     - Port reset pulse of both cores

No port of either core accepts a transfer while that core is in reset, and the host slave answers
new requests for a link in reset with SLVERR as for a port in reset. A request in the first cycle
after a core's reset ends is handled as after any port reset (Host AXI4 slave, section Reset).

Sibling bounds
--------------

Containment, soft reset, link down, degrade and retraining are per link. Use case 2 asks that a
port's errors leave the other port within 5%. The same holds between the two links of a
bifurcated port, except host to link through a degrade or recovery. The other port keeps the
bound of use case 2 through a containment, link down or soft reset of either link.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Event on one link
     - Sibling, link to host
     - Sibling, host to link
     - Outstanding responses of the link
   * - Containment
     - within 5%
     - within 5%
     - all returned within 2,000 cycles
   * - Surprise link down
     - within 5%
     - within 5%
     - all returned within 2,000 cycles
   * - Soft reset
     - within 5%
     - within 5%
     - all returned within 2,000 cycles
   * - Degrade to x2
     - within 5%
     - not bounded, measured and listed
     - answered once the link is back, as in release 1.1
   * - Recovery
     - within 5%
     - not bounded, measured and listed
     - answered once the link is back, as in release 1.1

Containment, link down and soft reset drop the link's posted data and free W, so the sibling keeps
its share in both directions. A degrade or recovery does not drop anything. W arrives in AW order
on the one slave, so a link that drains slowly or not at all holds the sibling's writes behind
its own. With an even mix of writes, a sibling at x2 leaves the other link about 45% of x4 until
the repair, and nothing while the sibling's recovery lasts (up to RECOVERY_TIMEOUT). This is a
limit of the fixed interfaces like design review case 10. The figure is measured and listed in
the known issues.

A partner that is slow but legal on one link does not slow the sibling's DMA either. When it
returns completion credits rarely (one header credit every 9 us, say, which keeps its starvation
timer from firing), its link's completions wait in that core, but the core still takes every R
beat as it arrives, so the sibling's DMA reads stay within 5% of their rate.

Mismatch between mode and board
-------------------------------

A mismatch between the mode and the board trains the lanes whose numbers agree, because a lane
test block counts only on a lane whose number it carries (Link training and recovery, section Lane
test blocks).

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Mode
     - Board
     - Outcome
   * - Bifurcated
     - One x8 partner
     - Link A trains at x4 with the partner's lanes 0 to 3. Link B finds no partner, because
       its blocks carry lane numbers 0 to 3 on the partner's lanes 4 to 7 and the partner's carry
       4 to 7 on link B's lanes 0 to 3. Link B's lane test from detect goes back to detect quiet
       at its timeout, again and again, and host requests to link B get SLVERR.
   * - Unbifurcated
     - Two x4 partners
     - One x4 link on lanes 0 to 3 with the first partner. The second partner's blocks carry lane
       numbers 0 to 3 on lanes 4 to 7, so those lanes never count good, and the second partner
       does not train.
   * - Unbifurcated
     - One x8 partner behind a PHY that frames group 1 a cycle off
     - x4 on lanes 0 to 3. The framing mismatch is a lane event on lanes 4 to 7 (section Framing
       of an unbifurcated port), so the lane test leaves them out and the repair never takes them
       back.
   * - Unbifurcated
     - One x8 partner, lanes 0 to 3 lost at x8
     - x4 on lanes 4 to 7. The core frames on group 1 from then on.

Targets
-------

Round trips are given as wire delay in cycles, 32 and 400 cycles, which are the 8- and 100-flit
round trips of x8. The raw rate of an x4 link is 32 bytes a cycle.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Target
     - Conditions
   * - Each link of a bifurcated port carries at least 85% of 32 bytes a cycle as 512-byte posted
       payload, per direction.
     - Both links of the port busy in both directions, at 32 and 400 cycles, in both builds. Link
       to host also with all four links busy.
   * - At least 84% with the use case 1 error rate.
     - On one link at the 32-cycle channel.
   * - Idle-link latency within the x4 bounds of Link training and recovery, section Latency and
       width change time.
     - Each link of a bifurcated port
   * - Use case 3's tag fill holds 128 tags on each link at once.
     - Both links of a bifurcated port
   * - The sibling bounds of the table above.
     - Each event on one link, under traffic on both
   * - The use case 1 scoreboard passes.
     - Four partners on noisy channels at once

Host to link with all four links busy is bounded near half the x4 rate by the host's one W
channel and is measured and listed, as for two busy x8 ports. The measured figures are in the
README.
