Link training and recovery
==========================

Each port has a link state machine that brings the PHY out of reset, trains the link with TS1 and
TS2 training flits, learns the partner's initial credits and then lets the flit packer send
payload and NOP flits in L0. It takes the link through recovery when flits keep failing or the
partner retrains, and it takes it down to disabled for software or for containment. Recovery
keeps the replay buffer and the sequence numbers A, S and E on both sides, so no flit is lost.

The state is read in LINK_STATUS.LINK_STATE, with the encoding of the table below.

.. list-table::
   :header-rows: 1

   * - State
     - Code
     - PHY reset
     - Power down
     - TX electrical idle
     - Sends
     - Leaves to
   * - Detect
     - 0
     - see Detect
     - see Detect
     - 1
     - nothing
     - polling, disabled
   * - Polling
     - 1
     - 0
     - P0 (0)
     - 0
     - TS1, from_detect set
     - config, detect, disabled
   * - Config
     - 2
     - 0
     - P0 (0)
     - 0
     - TS2 with credits, from_detect set
     - L0, detect, disabled
   * - L0
     - 3
     - 0
     - P0 (0)
     - 0
     - payload and NOP flits
     - recovery, detect, disabled
   * - Recovery
     - 4
     - 0
     - P0 (0)
     - 0
     - TS1, then TS2, from_detect clear
     - L0, detect, disabled
   * - Disabled
     - 5
     - 0
     - off (3)
     - 1 after the disable flits
     - 16 TS1 with disable set
     - detect

"PHY reset" in this table means ``phy_reset_n`` low. Disabled is entered from every state, detect included, as
soon as ``contained`` or DISABLE_LINK is high.

Training flits
--------------

A training flit has flit type 2. Bytes 0 to 11 of its TLP region carry the training set and the
rest of the flit up to the link control is zero.

.. list-table::
   :header-rows: 1

   * - Byte
     - Field
     - Value sent
   * - 0
     - kind
     - 0x01 TS1, 0x02 TS2
   * - 1
     - link number
     - PORT_IDENTITY.LINK_NUMBER
   * - 2
     - lane count
     - 8
   * - 3 bit 7
     - from_detect
     - 1 in polling and config, 0 in recovery and disabled
   * - 3 bit 6
     - disable
     - 1 in disabled only
   * - 3 bit 5
     - hot reset
     - always 0
   * - 3 bits 4:0
     - reserved
     - 0
   * - 4 to 11
     - initial credits
     - posted, non-posted and completion credit (8-bit header, 12-bit data each), then four zero bits

The initial credits are the advertised credits of the credit manager and are sent in every
training flit. They are taken from the partner only in config. A training flit is only counted
when it passed CRC (after FEC correction), its lane count is 8 and, except in polling, its link
number equals PORT_IDENTITY.LINK_NUMBER. The partner learns the link number from the TS1 it
receives and echoes it in its own TS2. A flit that fails CRC or a good flit that is not a matching
training flit breaks a run of consecutive training flits.

Detect
------

Detect brings the PHY up in three steps, which follow the usual PIPE handshake. The PHY holds
``phy_status`` high while ``phy_reset_n`` is low and lowers it once it is ready. It answers every
change of ``power_down`` with a one-cycle ``phy_status`` pulse once the new power state is in
effect.

1. Quiet. ``phy_reset_n`` is low, ``power_down`` is off (3) and TX electrical idle is high. The
   step lasts at least 16 cycles and until ENABLE is set.
2. PHY ready. ``phy_reset_n`` goes high and the state machine waits for ``phy_status`` low.
3. Power up. ``power_down`` goes to P0 (0) and the state machine waits for a ``phy_status``
   pulse. The link then moves to polling and TX electrical idle goes low.

If step 2 or 3 has not finished after 16,384 cycles, detect starts again at quiet. ENABLE is only
looked at in quiet, so clearing it does not take down a link that is past detect.

Polling and config
------------------

In polling the port sends TS1. After 8 consecutive counted TS1 or TS2 it moves to config. The link
number is not checked in polling.

In config the port sends TS2. The 8th consecutive counted TS2 gives the partner's initial credits,
which the port takes from that flit and announces with a one-cycle ``partner_credit_valid`` pulse
(once per training from detect). The port moves to L0 when it has received those 8 TS2 and has
sent 16 TS2 since it received the first counted TS2. A run of 8 that has been reached stays
reached, so payload or NOP flits from a partner that is already in L0 do not hold the port back.
The replay engine takes payload and NOP flits only in L0, so these flits and any flits of the
partner's old stream that arrive in polling are dropped (see Replay, section Receiver).

A training flit with the disable or hot reset bit does not count in polling or config. If polling
or config has not finished after 16,384 cycles, the link goes back to detect quiet.

L0
--

In L0 ``link_up`` is high and the packer sends payload and NOP flits. ``link_trained`` is set on
the first entry to L0 and stays set until the port is reset, through recovery, disabled and a
return to detect. The port is available to the host only while the link is in L0 or recovery. A
link that leaves them for detect or disabled takes its outstanding requests with it, and the tag
tracker ends them with error at once (see Tags and completions, section Containment and link
loss).

Recovery
--------

The link enters recovery from L0 on either trigger below, and error 14 (Recovery) is reported once
per entry. It is masked by default, so it shows in ERROR_COUNT14 and not in ERROR_STATUS.

* RECOVERY_RUN consecutive flits fail CRC. A good flit of any type ends the run. RECOVERY_RUN of 0
  turns this trigger off.
* A good TS1 arrives with disable and hot reset clear, which means the partner has entered
  recovery. Its from_detect bit must be clear too once the partner has been seen in L0 (see
  Surprise link down).

The run trigger has to tell a lost lock from a transient burst. A transient burst on this link
spoils 2 to 4 flits in a row, and selective replay repairs it for about one slot a flit, while a
recovery costs the transmitter at least 37 slots of training flits (``make test
ONLY='^perf_host_writes_rt8_noisy$'``) and the go-back from A after it. A lost lock that leaves
``valid`` high fails every flit until the link retrains, so the run length only decides how soon
it is noticed. RECOVERY_RUN therefore resets to 8, twice the longest burst. A burst that meets an
independent uncorrectable flit next to it stays below that, and a lost lock is still caught within
8 flits (32 cycles), which is short against the recovery itself. With a reset value of 4, every
burst of the full length retrained the link, about a third of them.

Recovery has two steps. In the lock step the port sends TS1 and waits for 8 consecutive counted
TS1 or TS2. In the config step it sends TS2 and waits for 8 consecutive counted TS2 and 16 TS2
sent since the first counted TS2 was received. It then returns to L0 and pulses
``recovery_exit``, after which the replay engine resends from A. The credits from these TS2 are
ignored, because the credit state carries on from before recovery. The packer finishes the flit it
is sending before it sends the first TS1, and the link control of a training flit carries no ack,
NAK or credit update.

Ending the handshake
~~~~~~~~~~~~~~~~~~~~

The two sides leave the config step independently, so lost training flits can leave one side in
L0 while the other still waits for its run of 8 TS2. Two rules make the handshake converge
whichever training flits are lost. Each one sends the waiting side back through the lock step,
where a fresh run of training flits is exchanged.

* In L0, a TS2 is normally the tail of the partner's config step, which can end after the port's,
  so it does not start recovery. The port counts the good TS2 it receives in L0 until the first
  good payload or NOP flit. A partner that has completed sends at most its own 16 TS2 and one
  round trip (100 flits in the round-trip budget) of TS2 after the port's L0 entry. When the
  count reaches 128 the partner is taken to be stuck in its config step, and the port enters
  recovery as if a TS1 had arrived. Its TS1 then break the partner's run, and the partner's TS2
  complete the port's lock step. After a training from detect these TS2 still carry
  from_detect. They count as usual, because the port has not yet seen the partner in L0.
* In the config step of recovery, a good payload or NOP flit that arrives before the run of 8 TS2
  has been reached means that the partner has returned to L0 without the port. The port goes back
  to the lock step and sends TS1, which take the partner into recovery again.

The payload or NOP flit of the second rule also marks the partner as seen in L0, and every
training flit of the partner that follows it belongs to the new recovery, with from_detect clear.
The recovery timer is not restarted by a return from the config step to the lock step, so a
partner that never completes still ends in surprise link down. A return from L0 through the first
rule is a new recovery and is reported as one.

Example: the port trains from detect, receives its 8 TS2 and sends its 16, so it enters L0. Two of
its TS2 were lost on the way, so the partner never saw 8 in a row and stays in its config step,
sending TS2 with from_detect. No payload or NOP flit has come from the partner, so after 128 of
these TS2 the port enters recovery, and the same TS2 complete its lock step and then its config
step. Meanwhile the port's recovery TS2 give the partner its run, and it enters L0 for the first
time. If the partner gets there before the port has seen 8 TS2 in a row, its first NOP takes the
port back to the lock step, and the next TS1 takes the partner into a full recovery.

Surprise link down
------------------

Surprise link down (ERROR_STATUS bit 10) is reported, and the link goes to detect quiet, on any of
these in L0 or recovery:

* a received lane shows electrical idle, or loses lock (``valid`` low), for 4 consecutive cycles,
* a good training flit arrives with from_detect set after the partner has been seen in L0, which
  means the partner has restarted from detect and lost its sequence state,
* a good training flit (in L0 a TS1) arrives with disable or hot reset set, which means the
  partner is taking the link down,
* recovery has not returned to L0 within RECOVERY_TIMEOUT cycles of entering it.

The partner is seen in L0 from the first good payload or NOP flit that the port receives in L0
or recovery, until the link goes back to detect. A register holds this. The partner's flits
arrive in the order they were sent, so its first payload or NOP flit follows the last training
flit of its first config step. Before that flit, from_detect carries no news, because the
training flit can be the tail of the partner's first config step. That tail arrives for up to a
round trip after the port has entered L0 and can overlap an early recovery (after a burst of
failing flits, say) or the first rule of Ending the handshake. Training flits therefore count as
usual until then: a TS1 starts recovery and TS2 count toward the runs. Afterwards a restarted
partner is seen by its polling TS1, or by its config TS2 if all of those TS1 were lost.

A partner that restarts before the port has received any payload or NOP flit from it is not a
link down. Its TS1 start a recovery (or, in L0, its TS2 reach the first rule of Ending the
handshake), and the link returns to L0. This loses nothing on the port's side. The port has
taken no ack and accepted no flit from the partner, so its A and E still have their starting
values, which is where the restarted partner's are too. After the recovery the port resends
everything from A, and the partner takes these flits as new ones. A partner stuck in its first
config step had received none of them, because flits are only taken in L0. Only a partner that
reached L0 and then lost every flit it sent there can receive a request a second time, once
before and once after its own reset.

Surprise link down is uncorrectable by default, so the port is contained and the link goes on to
disabled. With the error masked or made non-fatal the link retrains from detect and keeps its
replay and sequence state, which the partner will not match, so that setting is for bring-up only.

Disabled
--------

Disabled is entered when ``contained`` or DISABLE_LINK is high. If the transmitter was active
(polling, config, L0 or recovery) the port first sends 16 TS1 with the disable bit, or stops
after 256 cycles if the packer has not sent them by then. It then raises TX electrical idle and
powers the PHY off. From detect it goes straight to this last step. The link leaves disabled for
detect quiet when both ``contained`` and DISABLE_LINK are low. Containment ends with a port reset,
which restarts the state machine in detect anyway.

Leaving disabled by clearing DISABLE_LINK retrains from detect but keeps the replay and sequence
state, which the partner will not match, so the port must be reset (SOFT_RESET) while disabled
before DISABLE_LINK is cleared.

Timeouts
--------

.. list-table::
   :header-rows: 1

   * - Where
     - Limit
     - Then
   * - Detect quiet
     - at least 16 cycles
     - PHY ready step
   * - Detect PHY ready, power up
     - 16,384 cycles each
     - detect quiet
   * - Polling, config
     - 16,384 cycles each
     - detect quiet
   * - Recovery (both steps together, with any return from config to lock)
     - RECOVERY_TIMEOUT cycles (reset 4,000, 10 us)
     - surprise link down
   * - Lane idle or lock loss in L0 or recovery
     - 4 cycles
     - surprise link down
   * - Sending disable flits
     - 16 flits or 256 cycles
     - disabled

Signals to the flit packer
--------------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - High in
   * - ``transmit_enable``
     - polling, config, L0, recovery and while the disable flits are sent, the packer sends a flit
       in every slot
   * - ``training_enable``
     - the same states except L0, the flit is a training flit built from ``training_set_tx``
       instead of a payload or NOP flit
   * - ``training_sent``
     - (from the packer) one pulse per training flit sent

With ``transmit_enable`` low the packer sends nothing and the TX lanes are in electrical idle. The
packer switches between training and other flits only at a flit boundary.
