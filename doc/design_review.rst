Design review
=============

The plan was reviewed before design work by engineers who had no part in it and were given only the
requirements and the plan. They worked concrete cases through it and reported faults they could
show. A second review of the plan later added the cases R1 to R6. The repeat NAK of the Replay
chapter was reviewed the same way, by a reviewer given only the requirements and the changed
chapter, and added the cases N1 to N6. The part of the plan on lane degrade and repair was reviewed
by working cases through it against the requirements and the released link and replay chapters,
which added L1 to L5 and five minor cases, given here as L6 to L10. The lane test model of Link
training and recovery, section Model checking, added C1 to C3. The part of the plan on bifurcation
was reviewed by working cases through it against the requirements and the released specification and
RTL, in ordinary operation, at limits, errors and mode changes, and against the budgets. It added B1
to B5 and five minor cases, given here as B6 to B10. Each row gives the failing case, its severity,
the fix (or the reason there is none) and the test or run that covers it, with its result on the
design as it stands. Where part of a case has no test yet, the row says so.

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A payload flit is lost just before the link goes idle. Every later good NOP shows a next
       sequence past E and NAKs E again, so the second NAK forces go-back-N.
     - Throughput, livelock risk
     - Each missing sequence is NAKed once. A repeat comes only from the NAK timer.
     - Replay message model; proof ``nak_once``; test ``replay_lost_tail`` (passes)
   * - 2
     - 128 flits are unacked and acks are lost across a recovery. The first ack afterwards is A+127,
       a step of exactly 128, which a half-range compare drops, so the port hangs.
     - Hang
     - An ack is taken when (ack - (A - 1)) mod 256 lies in [1, S - A], a NAK when its sequence lies
       in [A, S).
     - Replay message model at a full window; proof ``ack_rule``; test ``replay_ack_half_space`` (passes)
   * - 3
     - A burst of header-only completions arrives at 14 per flit while the unpacker starts one TLP a
       cycle. Flit E lands in a hold slot that is still unread.
     - Data corruption
     - Receive window [E, U + 32). A flit outside it is dropped unacked and answered with go-back-N.
       A completion flood is an uncorrectable error. The lite build has a two-flit FIFO under the same
       rule.
     - Proof ``write_into_free_slot`` and its assertion; test ``replay_beyond_window`` closes the window with a completion flood (passes). Test ``review_cpl_flood_lost_flit`` loses a flit in the middle of a flood and counts every completion once as unexpected, with at most one flood event per microsecond. It passes since the receive side takes payload and NOP flits only in L0 (before that, the port sent a go-back-N NAK of sequence 0 after the release that follows the flood)
   * - 4
     - The completion buffer took one 64-byte write a cycle, so after a replay the completion
       backlog drained with 8% margin and the next error overflowed the hold buffer.
     - Throughput
     - The completion buffer takes a 1024-bit write a cycle in two chunk banks beside the R read.
     - Test ``host_read_noisy`` runs the completion stream at one flit in 100 uncorrectable (passes). Test ``review_host_read_stream_errors`` counts the go-back-N NAKs on the wire at the 8-flit round trip and finds none caused by the hold buffer filling behind a single loss (passes)
   * - 5
     - A partner that stops completing fills port 0's read slots and the next read for port 0
       blocks AR for port 1. A partner that withholds posted credit blocks the shared W channel.
     - Hang, isolation target missed
     - Per-port read limits of 32 reads and 512 beats, an admission time, SLVERR at once for a port
       that is contained or untrained, and a starvation timer that contains the port.
     - Tests ``err_silent_partner`` and ``err_withheld_credit`` under traffic on both ports (pass)
   * - 6
     - Software releases a contained port while 40 writes and 20 reads are still out at a slow
       target. The soft reset clears counters, and the old responses then arrive as orphans.
     - Data corruption
     - A quiesced status bit, set only when neither bridge has anything outstanding. A release
       before quiesce is held until then.
     - The ``err_*`` tests release and retrain under traffic (pass). Test ``review_contain_slow_memory`` writes RELEASE at once with 40 writes and 20 reads outstanding at a memory that answers after 3,000 to 4,000 cycles. The release is held until the last response, no response follows it, and traffic passes after retraining (passes)
   * - 7
     - A completion with a bad byte count ends tag 7 with SLVERR. Tag 7 is reissued and the old
       request's remaining completions fill the new read.
     - Data corruption
     - Quarantine on timeout and on a completion error that leaves the remaining length unknown,
       free + outstanding + quarantined = 256, late completions dropped before any write,
       quarantine ends after one more timeout period or at retrain.
     - Tag tracker unit testbench (wrong length after heavy reuse, completion one cycle after its timeout); test ``err_wrong_length_cpl`` (pass)
   * - 8
     - Thirty 512-byte writes and thirty-four 16-byte writes fit 64 headers and 1,024 units but need
       17.5 KB of a 16 KB buffer, because payload is stored from the start of a 64-byte beat.
     - Data corruption
     - Advertised data credit is the buffer less 48 bytes per advertised header.
     - Free-space assertion in the receive posted queue. Test ``review_rx_posted_padding`` holds AW and W off while the partner sends the thirty 512-byte and thirty-four 16-byte writes, and then 64 writes of 464 bytes that use every advertised unit. Nothing overflows or is dropped, and every write lands intact once W resumes (passes)
   * - 9
     - A configuration write and then an MMIO write use one AXI ID. Returning the posted B at once
       breaks AXI order, and stalling the write makes it wait for a non-posted request.
     - Protocol and ordering violation
     - The posted TLP is queued at once and only its B waits, in per-ID order within a port. A
       request whose ID is outstanding on the other port is held at AR or AW.
     - Test ``traffic_same_id`` under the AXI checker (passes). Tests ``perf_stalled_reads_latency``
       and ``perf_stalled_reads_latency_np_blocked`` send host MWr within 23 cycles of AXI accept
       while MRds wait for a tag, and in the second test also for non-posted credit (pass)
   * - 10
     - Both ports at 85% need 108.8 bytes a cycle of host write payload, and the one 512-bit slave
       W channel carries 64.
     - Target not reachable with the fixed interfaces
     - None possible in these units. W is shared evenly between busy ports and the limit is in the
       known-issues list.
     - Tests ``perf_writes_rt8_tx`` and ``perf_writes_rt100_tx`` measure 49.6 to 49.7% on each
       port (listed as known issues). Tests ``perf_host_writes_rt8`` and ``perf_host_writes_rt100``
       measure 89.1 to 89.2% with one port busy (pass). Tests ``perf_stalled_reads_rt8`` and
       ``perf_stalled_reads_rt100`` measure 89.2% and 88.5% with one port's host writes busy while
       reads hold all 256 tags of both ports (pass)
   * - 11
     - A 16 KB receive posted buffer over a 110-flit credit loop gives about 58% of the raw rate.
     - Target missed at the budget round trip
     - Receive posted payload of 32 KB, 29 KB of it advertised.
     - Test ``perf_writes_rt100``, 89.4% receive payload share (passes). Test
       ``perf_stalled_reads_rt100`` measures 88.0% receive share while reads hold all 256 tags
       (passes)
   * - 12
     - At a 100-flit round trip every error overruns the 32-flit hold buffer and the sender stalls at
       128 unacked, which bounds throughput near 50%.
     - Target not reachable at that round trip with the customer's buffer sizes
     - None without changing the customer's sizes. The 84% target is measured at the nominal round
       trip and the figure at 100 flits is reported.
     - Tests ``perf_writes_rt8_noisy`` (88.4 to 88.7% receive, passes) and
       ``perf_writes_rt100_noisy`` (36.7 to 43.3% receive), ``perf_writes_rt100_noisy_tx`` and
       ``perf_host_writes_rt100_noisy`` (listed as known issues). Test
       ``perf_stalled_reads_rt8_noisy`` measures 85.4 to 87.3% receive and 87.1 to 88.3% transmit
       at the nominal round trip while reads hold all 256 tags (passes)
   * - 13
     - With 1,024 read beats for one port and R shared beat by beat, the containment flush takes
       2,048 cycles.
     - Containment bound missed
     - 512 read beats per port, and same-ID requests held at acceptance.
     - The ``err_*`` tests measure the last response after containment, at most 485 cycles (pass). Test ``review_contain_full_read_budget`` contains port 0 with 32 reads and 512 beats outstanding while port 1 reads at full rate, and the last response comes 880 to 959 cycles after the error arrives (passes)
   * - 14
     - A selective NAK during back-to-back payload flits needs more than one access to a one-port
       replay buffer in one four-cycle slot.
     - Resource conflict
     - The replay buffer is a 1R1W RAM with one flit per access.
     - RAM wrapper assertions; test ``replay_resend_back_to_back`` (passes)
   * - 15
     - At the 8-flit round trip a go-back resend is lost again. The receiver waits for the NAK
       timer, 800 cycles at reset, while the resend is due within about 60, and the sender runs
       out of posted credit meanwhile (83.9% of 84% on seed 52005).
     - Throughput
     - NAK_TIMEOUT resets to 0, which sets the timeout to the port's measured round trip plus the
       resend wait of one hold buffer plus 64 cycles (Replay, section NAK timeout). The link
       partner model follows the same rule.
     - Tests ``nak_timer_lost_resend_rt8_to_port``, ``_to_partner`` and the ``rt100`` pair check
       the wait and the slots lost, ``round_trip_rt8``, ``round_trip_rt100`` and
       ``round_trip_fixed_nak`` the ROUND_TRIP register; seed 52005 of
       ``perf_host_writes_rt8_noisy`` gives 86.9% (pass)
   * - R1
     - The link enters recovery while the host streams writes. Answering every new request with
       SLVERR until L0 returns loses host writes on a merely noisy link.
     - Data loss
     - Requests are refused at once only when the port is contained, disabled, in reset or not yet
       trained. During recovery they are queued and back-pressured.
     - Test ``recovery_host_traffic``, default and lite (passes)
   * - R2
     - A 64-byte write with strobes on bytes 0 to 3 and 8 to 11 became one MWr over bytes 0 to 11, so
       bytes 4 to 7 were written with stale data.
     - Data corruption
     - Headers are formed after the strobes are known. A new MWr starts wherever the first and last
       byte enables cannot describe the strobes, and a range with no strobe sends nothing.
     - Test ``traffic_sparse_strobes`` (passes)
   * - R3
     - Two inbound posted writes on one AXI ID go to different memories. AXI does not order their
       visibility before the first response, so a consumer can see the flag before the data.
     - Ordering violation on some fabrics
     - Ordered visibility of same-ID writes is stated as a requirement on the DMA fabric, and a
       write-fence mode waits for earlier B responses before each write without RO.
     - Test ``traffic_write_fence`` (passes)
   * - R4
     - The partner resets during recovery and retrains from detect with sequence 0 while our port
       keeps E. Its first flits are dropped as duplicates and nothing reports an error.
     - Silent data loss
     - Training flits carry a from-detect bit. Once a payload or NOP flit of the partner has
       arrived since detect, a training flit with that bit in L0 or recovery, or a recovery
       timeout, is surprise link down and contains the port.
     - Test ``recovery_partner_reset`` (passes)
   * - R5
     - A partner freezes its ack field while granting infinite credit. The packer sends only NOPs, the
       TX posted buffer fills and the shared W channel stops both ports.
     - Hang
     - The starvation timer runs while a class has a TLP that cannot leave for lack of credit or a
       full replay window, and its expiry contains the port.
     - Test ``err_frozen_ack`` (passes)
   * - R6
     - A silent partner holds port 0's 32 reads. Read 33 waits at the head of AR and, in issue
       order, its SLVERR cannot pass the older reads, so port 1's reads stop for up to 50 ms.
     - Isolation target missed
     - The admission timeout contains the port, which flushes its older reads and refuses later
       ones at once. The admission time is bounded so the other port loses at most 5%.
     - Test ``err_silent_partner`` (passes)
   * - N1
     - The NAK of 40 arrives, its resend is lost, and the ack timer goes back from 40, which clears
       the NAKed flag. The receiver's repeat of 40 then arrives and is taken as a first NAK, so 40
       is sent twice.
     - Throughput
     - Accepted and stated in the chapter: a repeat after a go-back costs one flit slot, and the
       receiver drops the copy. The requirements' second NAK is a NAK the transmitter takes, so a
       repeat that is ignored or taken as a first NAK never counts as one.
     - Replay unit test ``repeat_after_ack_go_back`` (passes); the noisy top-level tests and
       ``uc1_noisy_traffic`` run the repeat at its reset value under the scoreboard (pass)
   * - N2
     - A repeat pending when recovery starts is sent in L0 for a NAK the table no longer holds, and a
       repeat flag left from before recovery suppresses the repeat of a new loss of the same E.
     - Throughput
     - The repeat's pending and repeated flags belong to the current E. They clear when E moves, on
       entry to go-back-N and in recovery, and only the go-back-N NAK can be selected in go-back-N.
     - Replay chapter and receive pipeline model; replay unit tests
       ``repeat_pending_across_recovery_0`` to ``_7`` and ``repeat_flag_across_recovery`` (pass)
   * - N3
     - At a round trip of 12 flits or more with a 64-cycle repeat time, the repeat's resend arrives
       after the 32-flit hold buffer fills, so the repeat saves nothing.
     - Throughput
     - NAK_REPEAT resets to 32 cycles, which works up to a round trip of 19 flits, and the chapter
       gives the rule T <= 27 - R - k. At the 100-flit round trip no resend arrives in time, with or
       without the repeat (case 12).
     - ``perf_host_writes_rt8_noisy`` and ``perf_writes_rt8_noisy`` on their listed seeds
   * - N4
     - The chapter's case P3 said a repeat sampled in the cycle E arrives would name the next flit.
       By the pipeline's timing rule it would name the flit that has just arrived.
     - Documentation
     - Case P3 rewritten. The repeat is sent only if E is unchanged, the repeat still pending and its
       slot not written in that cycle.
     - Receive pipeline model with the repeat; replay unit tests ``repeat_p3_delay_0`` to ``_7``
       check the rule at the engine's ports (pass)
   * - N5
     - The message model with the repeat ran 593 s on a loaded machine, past the five-minute limit.
     - Documentation
     - Rerun on a less loaded machine, where it took 143 s. The chapter gives its states and times.
     - ``make model``
   * - N6
     - 40 and 41 are lost together and only the NAK of 41 is lost. The repeat timer restarts when E
       moves onto 41, so the repeat of 41 goes out too late at a round trip of 8 flits.
     - Throughput
     - The repeat timer is not restarted when E moves onto a hole whose NAK is already sent.
     - Replay unit test ``repeat_lost_nak_32_burst`` (passes)
   * - L1
     - P freezes first and sends LT2. Q freezes on it and ends its lane test, but P's LT2 keep
       arriving for a round trip. Taking any lane test block in the lock step as a restart sends
       both sides round the lane test until surprise link down.
     - Link never trains
     - Only LT1 restarts a lane test. LT2 and LT0 are ignored outside it.
     - Lane unit case freezing first at wire delays of 16 and 200 cycles; tests
       ``lane_port_freezes_first_rt8``, ``_rt100``, ``lane_partner_freezes_first_rt8`` and
       ``_rt100`` (pass)
   * - L2
     - After RETRAIN, P is in its config step when Q loses a receive lane and starts a lane test,
       and P keeps sending TS2. Or P in L0 takes Q as stuck in config and enters recovery with LT1,
       which Q in config ignores.
     - Surprise link down and containment
     - LT1 on an active lane in polling, config, either recovery step or L0 takes the port to its
       lane test.
     - Tests ``lane_lost_in_lt1``, ``_lt2``, ``_lock``, ``_config``, ``lane_lost_in_x2_recovery``
       and ``lane_ts2_lost_x2_detect`` (pass)
   * - L3
     - At x4 with lane 5 healed, lanes 4 to 7 already hold eight good LT0 when the repair's lane
       test starts, so P freezes lanes 4 to 7 before lanes 0 to 3 turn good and the link stays at
       x4.
     - Repair never widens the link
     - Every lane's good count is cleared on entry to the lane test. That alone was not enough:
       the LT0 of the side still in L0 keep arriving for a round trip, so a side could freeze a
       mask without the healed group. In a lane test a good LT0 now neither raises nor clears a
       good count.
     - Tests ``lane_repair_x4_rt8``, ``_rt100``, ``lane_repair_x2_rt8``, ``_rt100`` and the lane
       unit's repair lane test at wire delays of 4, 16 and 200 cycles (pass)
   * - L4
     - A lane that keeps lock with a bit error rate of 1e-3 passes each short lane test and spoils
       a quarter of the flits at x8, and bursts of four bytes or more on one lane are uncorrectable
       and never counted against it.
     - Recovery storm, throughput
     - Recoveries started by the uncorrectable-flit run count toward a limit, past which the next
       lane test is long and one failed block drops the lane.
     - Tests ``lane_noisy`` in both builds and ``lane_bursts``, which end at x4 on group 1, and
       ``lane_noisy_long``, in which a long lane test drops the lane; lane unit case long lane
       test (pass)
   * - L5
     - 128 TS2 take 2,048 cycles at x2, so a partner stuck in config after two lost TS2 reaches L0
       after RECOVERY_TIMEOUT.
     - Spurious link down
     - The stuck-partner limit is 16 flit times and 448 cycles, and RECOVERY_TIMEOUT resets to
       8,000 cycles from the longest recovery at x2.
     - Tests ``lane_ts2_lost_x2`` and ``lane_ts2_lost_x2_detect`` (pass)
   * - L6
     - A lane event on a lane of the frozen mask changed only that mask.
     - Width that a lane cannot carry
     - Lane events change only a mask that is not frozen, and a frozen lane that fails sends its
       side back to LT1.
     - Lane unit case changes in LT2; test ``lane_lost_in_lt2`` (pass)
   * - L7
     - Repair counted groups that the partner's cap does not allow.
     - Recovery storm
     - Repair counts only groups within both width caps.
     - Lane unit case repair conditions; test ``lane_cap_no_repair`` (pass)
   * - L8
     - A lane marked bad for errors passed LT0 and was marked again at once, every REPAIR_TIME.
     - Recovery storm
     - The hold-off of a lane doubles with each new mark, up to 16 times REPAIR_TIME.
     - Lane unit case marks and repair (passes)
   * - L9
     - MAX_WIDTH written during LT2 changed the cap that the two sides decide with.
     - Sides at different widths
     - The cap is frozen with the mask, and the LT2 must agree on both.
     - Lane unit case changes in LT2; test ``lane_max_width_in_lt2`` (pass)
   * - L10
     - ACK_TIMEOUT's 1,000 cycles fall below the round trip plus the NAK timeout at x2, so a lost
       resend costs a second go-back.
     - Throughput
     - ACK_TIMEOUT of 0 follows the round trip like the NAK timeout.
     - Test ``lane_lost_resend_x2`` (passes)
   * - C1
     - A failed block on a frozen lane sends Q from LT2 back to LT1, and the next LT2 from P
       freezes Q again at once on the lanes that kept their counts. P has meanwhile ended with Q's
       earlier LT2, so the sides decide different widths and only the lock step limit sends them
       back.
     - Sides at different widths
     - A side that leaves LT2 freezes again only after STABLE_BLOCKS, never on a received LT2.
     - Lane unit case model C1 (passes)
   * - C2
     - The side that froze first ends in the block in which the other side's flits reach it. The
       flits are failed blocks on its frozen lanes, so it goes back to LT1 and takes the other side
       through a new lane test with the same race.
     - Link never trains
     - A run of 8 LT2 that every frozen lane has reached stays reached.
     - Lane unit case model C2 at wire delays of 16 and 200 cycles, also with a failed LT2 in the
       tail (passes).
   * - C3
     - A long lane test from L0 drops every lane, because the partner's flits arrive as failed
       blocks for a round trip after the LT1 have left.
     - Surprise link down
     - A lane event drops a lane only after the lane has counted 8 in the lane test.
     - Lane unit case model C3 (passes)
   * - B1
     - Port 0 is bifurcated and both partners stream DMA writes. The merge has forwarded an 8-beat
       AW of link B and W is locked to it after three beats when software sets link B's soft
       reset. The merge waits for a WLAST that never comes, link A's writes get no W, and R and B
       beats for link B block link A's behind them until ``rst_n``.
     - Hang of a healthy link
     - The merge sits on ``rst_n`` only and counts per core the forwarded AWs, owed W beats and
       outstanding requests. It finishes a reset core's bursts with zero-strobe beats and sinks
       its R and B, and the core's reset ends only after that (Bifurcation, section Drain).
     - Tests ``bif_soft_reset_write_beats`` (a soft reset at every beat position of a DMA write
       burst) and ``bif_soft_reset_reads`` (with reads outstanding), sibling measured; merge unit
       testbench; the merge proof of ``make formal`` (every beat once to the right core, drained
       bursts finished before a core leaves reset) and its assertions in every simulation
   * - B2
     - Link B's partner returns one completion header credit every 9 us. Link B's completion
       header FIFO and read records fill, its ``r_ready`` drops, the fabric holds its next R beat at
       the head of R, and link A's completions stop for 9 us at a time with no error logged.
     - Sibling starved
     - Each bridge reserves at AR issue the payload space and a completion record that holds all
       of the read's completion headers, so ``r_ready`` and ``b_ready`` are high outside reset,
       under assertions. UR answers still share the transmit completion header queue, without
       entries of their own, because reserving them there would cut outstanding reads below 64;
       a UR answer never holds up R.
     - Test ``bif_cpl_credit_starved_sibling``, a partner that starves completion credits on one
       link while the sibling reads at full rate
   * - B3
     - With framing per four-lane group, a PHY that deskews each group alone delivers lanes 4 to 7
       a cycle behind lanes 0 to 3 on an unbifurcated port. Every x8 flit fails CRC and the link
       settles at x4, and if lanes 0 to 3 then die there is no group 0 framing left to degrade
       onto lanes 4 to 7.
     - Half rate, or link down instead of degrade, in a release 1.1 configuration
     - A mode output on the PIPE, static while both links are disabled. Unbifurcated, the PHY gangs
       both groups with identical framing, the port frames on its active group, and a framing
       mismatch while it frames on group 0 is a lane event on lanes 4 to 7. The PHY model takes the
       mode.
     - Tests ``bif_x8_group1_offset`` (unbifurcated x8 traffic with group 1 a cycle off, ending at
       x4 on lanes 0 to 3) and ``bif_x8_lanes_low_lost`` (lanes 0 to 3 lost at x8, ending at x4 on
       lanes 4 to 7)
   * - B4
     - Port 0 is bifurcated and in L0 under traffic when ``presetn`` pulses alone and the mode
       field returns to 0. Either link B's core is reset with transactions outstanding, or the
       register reads 0 while the port is bifurcated and the stale 0 is taken much later, when both
       links are disabled, so link B never trains again.
     - Silent loss of a link
     - The effective mode lives in the lane steering on ``rst_n`` and changes only by a mode
       command taken while both links are disabled. ``presetn`` neither changes it nor leaves a
       change pending, and the register reads back the effective mode.
     - Tests ``bif_presetn_modes`` (``presetn`` in each mode under traffic) and
       ``bif_presetn_mode_change`` (during a mode change), each with an access in the first cycle
       after
   * - B5
     - Both links of port 0 carry host posted writes at 85% in an even mix. Link B goes to x2 and
       its posted buffer fills. W runs in AW order on the one slave, so each link B write at the
       head of W stalls the link A writes behind it, and link A gets about 45% of x4 until the
       repair, and nothing during link B's recovery.
     - Target not reachable with the fixed interfaces
     - Containment, link down and soft reset drop the link's posted data and free W, so the 5%
       bound holds there in both directions. For a degrade or recovery it holds link to host, and
       host to link is a limit of the fixed interfaces like case 10, measured and listed.
     - Tests ``bif_sibling_degrade``, ``bif_sibling_recovery`` and their link A twins
       ``bif_sibling_degrade_link0`` and ``bif_sibling_recovery_link0``, sibling rates in both
       directions (link to host within 5%, host to link measured), and
       ``bif_sibling_soft_reset_link0``, ``_link1`` and ``bif_sibling_link_down_link0`` (within 5%
       both ways)
   * - B6
     - R turns per link would share R five ways, so a containment flush of 512 beats would take
       2,048 cycles.
     - Containment bound missed
     - The slave gives R turns per port and splits a bifurcated port's turn between its links.
     - Test ``bif_flush_beside_bifurcated``, containment flush of an unbifurcated port beside a busy
       bifurcated one
   * - B7
     - 16 host read slots and half the beats cap a bifurcated link near 144 outstanding MRds, so
       use case 3's fill of 256 tags cannot be reached on one link.
     - Target not reachable as stated
     - A bifurcated link's core has 128 tags, and the fill holds 128 tags on each link at once.
     - Tests ``bif_tag_fill``, the tag fill on both links, and ``bif_uc3_stalled_reads_rt8``,
       ``_rt100`` and ``bif_uc3_latency``, use case 3's shares and latencies with 128 tags in use
       on each link
   * - B8
     - Leaving disabled keeps replay and sequence state, so after a mode change the restarted
       partner's flits are taken as duplicates.
     - Silent data loss
     - Taking the mode command pulses both cores' port reset.
     - Test ``bif_mode_change``, mode change in both directions under the use case 1 scoreboard
   * - B9
     - The configuration window has no free address bit above the offset, so link B's targets
       cannot be reached through it.
     - Link B not configurable
     - Link B uses a second 512 MB configuration window with its own base, empty at reset.
     - Test ``bif_config_four_links``, configuration accesses to all four links and an
       unbifurcated system's decode unchanged
   * - B10
     - A hold buffer of 16 flits on the x4 core leaves about two flits of NAK margin at x4 on the
       board's channel and breaks the NAK repeat time rule.
     - Throughput
     - The x4 core keeps a 32-flit hold buffer, and round trips at x4 are stated as wire delay in
       cycles (32 and 400).
     - Tests ``bif_uc1_noisy`` (the use case 1 error rate on a bifurcated link at the 32-cycle
       channel), ``bif_perf_writes_rt8_noisy_a`` and ``_b`` (84% with that error rate on either
       link) and ``bif_lost_nak_x4`` (a lost NAK on the x4 core recovered by the repeat)
