Test plan
=========

The top-level tests drive both ports at once through the real top level. The host AXI4 slave is
driven by a host agent, each DMA master talks to an AXI4 memory model, and each PIPE interface
connects to a transaction-level link partner with its own flit encoder, decoder and channel model.
Expected values come from the reference model and from the scoreboard's own reading of the
specification, never from the design. Every test runs on a fixed seed and is listed in
``dv/tests/list.txt``. The long use case 1 run, ``uc1_long``, is listed in ``dv/tests/regress.txt``
instead and runs outside CI, and so are the further seeds of tests that CI runs once in each build,
which ``make regress`` runs on their own seeds.

Checkers
--------

Three kinds of checker run in every top-level test.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Checker
     - What it checks
   * - AXI protocol checker
     - One instance on the host slave and one on each DMA master. VALID held until READY with the
       payload stable, handshake signals known, W bursts paired with AW in order with WLAST on the
       beat LEN gives, B only for an ID whose AW and last W were taken, R only for an ID with a read
       outstanding and RLAST on the right beat of the oldest read of that ID, nothing offered or
       taken by the design while ``rst_n`` is low. On the DMA masters also the burst form of
       "DMA AXI4 master": ID 0, INCR, 64-byte SIZE, LEN at most 8, no 4 KB crossing, CACHE 0b0010,
       DW-aligned address, and no W beat before its AW.
   * - Scoreboard, host side
     - The host bridge chapter's splitting rules are computed again for every MMIO write and read.
       Each MWr, MRd, CfgWr and CfgRd must reach the partner exactly once, in AW or AR order per
       port, with the address, length and byte enables the rules give and the strobed bytes
       as written. Every MWr must also obey the byte enable rules of the TLP headers chapter. Host
       read data is compared with the partner's memory and configuration space. A read whose AR
       was taken after a write's B must reach the partner after that write's MWr.
   * - Scoreboard, DMA side
     - The k-th AXI write of a port must carry the k-th partner write, with the strobes and data of
       its byte enables and the LEN and PROT of the master chapter. An MSI write, and with the
       write fence every write without RO, must not be issued before every earlier write has its
       B. An AXI read must not be issued before the B of every partner write sent ahead of its MRd
       (its own bucket only for IDO). DMA read data must hold every earlier write and may hold a
       later one.
   * - Scoreboard, invariants
     - The design never sends past the credit the partner advertised, counted as room at the
       partner that never exceeds its initial credit. A tag is never reused while the partner still
       owes a completion for it.

Cover points
------------

Each cover point names the test that reaches it and the covergroup bin that records it. A test that
is listed with a known issue reaches the point but does not yet pass. A point with no bin is
reached by the construction of its test only.

.. list-table::
   :header-rows: 1
   :widths: 35 20 20 25

   * - Cover point
     - Chapter
     - Test
     - Covergroup bin
   * - MMIO writes of random size and alignment, backpressure on B and R
     - Host AXI4 slave
     - ``traffic_host`` (default and lite)
     - ``host_request_cg.write_size``, ``host_request_cg.start_offset``
   * - Sparse strobes, bytes 0 to 3 and 8 to 11 of a beat leave bytes 4 to 7 alone
     - Host AXI4 slave
     - ``traffic_sparse_strobes``
     - ``host_axi_cg.strobe.sparse``, ``host_request_cg.enables.sparse``
   * - The MWr examples of the MMIO writes section
     - Host AXI4 slave
     - ``traffic_sparse_strobes``
     - ``host_request_cg.enables.sparse``
   * - Configuration reads and writes on both ports
     - Host AXI4 slave, TLP headers
     - ``traffic_host``
     - ``host_request_cg.kind.cfgrd``, ``host_request_cg.kind.cfgwr``
   * - Read after a write's B returns the written data
     - Host AXI4 slave
     - ``traffic_host`` and every other traffic test
     - none
   * - DMA writes and reads with completions, memory backpressure and latency
     - DMA AXI4 master
     - ``traffic_dma`` (default and lite)
     - ``dma_cg.kind.write``, ``dma_cg.kind.read``, ``completion_cg.direction.to_partner``
   * - MSI behind earlier DMA writes
     - Ordering
     - ``traffic_dma``, ``traffic_ordering``
     - ``dma_cg.kind.msi``
   * - Write fence
     - Ordering
     - ``traffic_write_fence``
     - none
   * - Host reads split into several MRd with several completions each
     - Tags and completions
     - ``traffic_multi_cpl`` (default and lite)
     - ``completion_cg.direction_count.to_design_x_two``,
       ``completion_cg.direction_count.to_design_x_three_four``,
       ``completion_cg.direction_count.to_design_x_five_eight``
   * - All 256 tags outstanding, 128-byte read requests, partner latency up to 4 us
     - Tags and completions
     - ``traffic_tags_256``
     - none
   * - Completion for a host read waits for the partner's earlier writes
     - Ordering
     - ``traffic_ordering``
     - none
   * - RO and IDO mixed into DMA reads and writes
     - Ordering
     - ``traffic_ordering`` (default and lite)
     - ``dma_cg.kind_ro.write_x_on``, ``dma_cg.kind_ro.read_x_on``,
       ``dma_cg.kind_ido.write_x_on``, ``dma_cg.kind_ido.read_x_on``
   * - CfgWr then MWr on one ID to one port
     - Interface, requests that meet
     - ``traffic_same_id``
     - none
   * - One ID on both ports
     - Interface, requests that meet
     - ``traffic_same_id``
     - none
   * - ``rst_n`` alone in mid-traffic, access in the first cycle after release
     - Interface, resets
     - ``reset_rst_n``
     - ``reset_cg.kind_traffic.rst_n_x_busy``
   * - ``presetn`` alone in mid-traffic, APB access in the first cycle after release
     - Interface, resets
     - ``reset_presetn``
     - ``reset_cg.kind_traffic.presetn_x_busy``
   * - ``presetn`` falling and rising between clock edges in mid-traffic, in each port mode and
       in the cycle of a mode command pulse, APB access in the first cycle after release. A
       monitor in every top-level test checks that the register file's outputs change only at a
       rising edge of ``clk``.
     - Interface, resets; Registers, resets
     - ``reset_presetn_between_edges``, ``reset_presetn_command_pulse`` (default and lite)
     - none
   * - MWr byte enables of sparse host writes checked against rule M7 at the partner, with the
       written bytes, directed and random strobes
     - Host AXI4 slave, MMIO writes; TLP headers, byte enables
     - ``host_mwr_byte_enables`` (default and lite), ``host_bridge``
     - none
   * - Narrow host reads answered by completions that end inside a DW, a byte count above the
       bytes owed, a short byte count and a length against M9
     - TLP headers, malformed TLPs; Tags and completions
     - ``host_cpl_length`` (default and lite), ``tag_tracker``
     - none
   * - Link B's interrupt cleared or masked after its port returned to x8
     - Errors and containment, interrupt; Registers, link blocks
     - ``host_irq_link_b_clear``, ``host_irq_link_b_mask`` (default and lite)
     - none
   * - Exactly 16 disable TS1 at the PIPE before electrical idle and power-off, for DISABLE_LINK,
       containment, a port at x4 and link B
     - Link training and recovery, disabled
     - ``disable_flits_x8``, ``disable_flits_contained``, ``disable_flits_x4``,
       ``disable_flits_link_b`` (default and lite), ``link``
     - none
   * - A partner that restarts from detect before the port has seen it in L0, every flit it sent
       in L0 lost, with a host MWr and MRd waiting in the port. The restart is a surprise link
       down, the MWr never reaches the partner and is counted in POSTED_DROPPED, and the read ends
       with SLVERR.
     - Link training and recovery, surprise link down; Errors and containment
     - ``partner_restart_unseen`` (default and lite), ``link``
     - none
   * - A partner that restarts from detect, every flit it sent in L0 lost, after the port left L0
       on its own at the 100-flit round trip before any of those flits could reach it, by RETRAIN,
       by a lost receive lane and on link B. The host MWr written at the port's L0 entry reaches
       the partner exactly once and the link returns to L0 without an error. In the lite build
       the lost lane also fails a flit in L0, so there the restart is a surprise link down and the
       MWr never reaches the partner.
     - Link training and recovery, surprise link down
     - ``partner_restart_after_retrain`` and ``partner_restart_after_lane_loss`` (default and
       lite), ``partner_restart_after_retrain_link_b``
     - none
   * - A partner that the port never sees in L0, every payload and NOP flit it sends lost and
       RECOVERY_RUN 0, with three posted writes and a read from the host at LINK_UP. The port
       stays in L0 and sends no TLP, and credit starvation is reported 9 to 10 us after the first
       write is held (STARVATION_TIMEOUT_US at reset, counted in microsecond ticks). The port is
       then contained, the read ends with SLVERR, the writes, answered OKAY when the port took
       their data, are dropped and counted in POSTED_DROPPED, and new requests get SLVERR.
     - Link training and recovery, L0; Flow control, credit starvation; Errors and containment
     - ``partner_never_seen`` (default and lite)
     - none
   * - Soft reset of one port in mid-traffic, access right after it ends
     - Interface, resets
     - ``reset_soft`` (default and lite)
     - ``reset_cg.kind_traffic.soft_reset_x_busy``
   * - Malformed TLP
     - TLP headers, errors
     - ``err_malformed`` (default and lite)
     - ``error_cg.error_bit.malformed``, ``containment_cg.containment_event.released``
   * - Unexpected completion
     - Tags and completions
     - ``err_unexpected_cpl``
     - ``error_cg.error_bit.unexpected_cpl``
   * - Duplicate completion
     - Tags and completions
     - ``err_duplicate_cpl``
     - ``error_cg.error_bit.unexpected_cpl``
   * - Wrong-length completion, then the old request's remaining completions
     - Tags and completions
     - ``err_wrong_length_cpl``
     - ``error_cg.error_bit.cpl_length``
   * - Credit overflow
     - Flow control
     - ``err_credit_overflow``
     - ``error_cg.error_bit.credit_overflow``
   * - Credit overflow while the DMA master is held off and the RX posted buffer is full
     - Flow control, errors and containment
     - ``err_credit_overflow_stalled``
     - ``error_cg.error_bit.credit_overflow``
   * - Completion flood
     - Tags and completions
     - ``err_cpl_flood``
     - ``error_cg.error_bit.cpl_flood``
   * - Completion timeout
     - Tags and completions
     - ``err_cpl_timeout`` (default and lite)
     - ``error_cg.error_bit.cpl_timeout``
   * - Surprise link down
     - Link training and recovery
     - ``err_link_down`` (default and lite)
     - ``error_cg.error_bit.surprise_down``
   * - Frozen acks
     - Flow control, credit starvation
     - ``err_frozen_ack``
     - ``error_cg.error_bit.credit_starvation``
   * - Withheld credits
     - Flow control, credit starvation
     - ``err_withheld_credit``
     - ``error_cg.error_bit.credit_starvation``
   * - Silent partner and admission timeout
     - Host AXI4 slave
     - ``err_silent_partner``
     - ``error_cg.error_bit.admission_timeout``
   * - Recovery forced during traffic, requests meanwhile accepted
     - Link training and recovery
     - ``recovery_traffic``
     - ``link_cg.wire_state.recovery``
   * - Payload share of 512-byte posted writes at 8 and 100 flits of round trip, both ports and
       both directions busy
     - Requirements, targets
     - ``perf_writes_rt8``, ``perf_writes_rt100`` (link to host), ``perf_writes_rt8_tx``,
       ``perf_writes_rt100_tx`` (host to link)
     - ``host_request_cg.write_size.bytes_512``, ``dma_cg.size.bytes_512``
   * - Payload share with one flit in 100 uncorrectable (the noisy channel in the default build, 1
       flit in 100 lost without correctable errors in the lite build). The lite build's ``_short``
       tests measure over shorter windows with only the partners writing link to host, and with
       the partners' ack and NAK timers at the automatic values of a lite port at reset.
     - Requirements, targets
     - ``perf_writes_rt8_noisy``, ``perf_writes_rt100_noisy``, ``perf_writes_rt8_noisy_short``
       (link to host), ``perf_writes_rt8_noisy_tx``, ``perf_writes_rt100_noisy_tx``,
       ``perf_host_writes_rt8_noisy_short`` (host to link)
     - ``flit_cg.flit_type.lost``, ``flit_cg.nak.selective``
   * - Host-to-link payload share of one port at a time, 8 and 100 flits of round trip, with and
       without errors
     - Requirements, targets
     - ``perf_host_writes_rt8``, ``perf_host_writes_rt100``, ``perf_host_writes_rt8_noisy``,
       ``perf_host_writes_rt100_noisy``
     - ``host_request_cg.write_size.bytes_512``
   * - Lost go-back resend under steady posted writes, ended by the automatic NAK timer, at 8 and
       100 flits of round trip, the port's resend to the partner and the partner's to the port
     - Replay, timers
     - ``nak_timer_lost_resend_rt8_to_partner``, ``nak_timer_lost_resend_rt8_to_port``,
       ``nak_timer_lost_resend_rt100_to_partner``, ``nak_timer_lost_resend_rt100_to_port``
     - ``flit_cg.nak.go_back_n``
   * - Use case 1 acceptance: mixed traffic on both ports through the noisy channel, at least
       100,000 payload flits per port and direction, both builds
     - Requirements, use case 1
     - ``uc1_long`` (outside CI)
     - ``flit_cg.flit_type.lost``, ``dma_cg.kind_ro``, ``dma_cg.kind_ido``
   * - Idle-link write latency in both directions
     - Requirements, targets
     - ``perf_latency``
     - none
   * - ROUND_TRIP at 8 and 100 flits of round trip under posted writes both ways, 0 at reset,
       in training and in L0 before the first payload flit, 0 again after a forced recovery and
       then the new round trip; NAK_TIMEOUT reads 0 at reset and after traffic
     - Registers; Replay
     - ``round_trip_rt8``, ``round_trip_rt100``
     - ``link_cg.wire_state.recovery``
   * - Fixed NAK_TIMEOUT written and read back, ROUND_TRIP still measured and not writable, 0
       written back
     - Registers; Replay
     - ``round_trip_fixed_nak``
     - none
   * - Use case 3: payload share of 512-byte posted writes while a burst of reads per port takes
       all 256 tags and leaves MRds waiting, partner latency uniform up to 4 us, at 8 and 100 flits
       of round trip and at 8 flits with one flit in 100 uncorrectable
     - Requirements, use case 3 and targets
     - ``perf_stalled_reads_rt8``, ``perf_stalled_reads_rt100``, ``perf_stalled_reads_rt8_noisy``
     - none
   * - Use case 3: write latency in both directions with all 256 tags in use and MRds waiting, and
       with the partner's non-posted credit used up as well
     - Requirements, use case 3 and targets; Ordering
     - ``perf_stalled_reads_latency``, ``perf_stalled_reads_latency_np_blocked``
     - none
   * - Flood of header-only completions with one flit lost in the middle
     - Replay, tags and completions
     - ``review_cpl_flood_lost_flit``
     - ``error_cg.error_bit.cpl_flood``, ``flit_cg.flit_type.lost``
   * - Host read completion stream at one flit in 100 lost, go-back-N sorted by cause
     - Replay
     - ``review_host_read_stream_errors``
     - ``flit_cg.nak.go_back_n``
   * - RX posted buffer filled to the advertised credit with AXI AW and W held off
     - Flow control
     - ``review_rx_posted_padding``
     - none
   * - RELEASE written before quiesce, slow AXI memory with 40 writes and 20 reads outstanding
     - Errors and containment
     - ``review_contain_slow_memory``
     - ``containment_cg.containment_event.release_early``
   * - Containment with 32 reads and 512 beats outstanding, other port reading at full rate
     - Host AXI4 slave, errors and containment
     - ``review_contain_full_read_budget``
     - ``containment_cg.containment_event.contained``
   * - Each width in L0 (x8, x4 and x2)
     - Link training and recovery, lanes and width
     - ``lane_port_rx_lost``, ``lane_lost_both_groups``, ``uc1_lanes_short`` (default and lite)
     - ``lane_cg.width``
   * - Both groups at x4
     - Link training and recovery, width decision
     - ``lane_port_rx_lost`` (group 0), ``lane_partner_rx_lost`` (group 1), ``uc1_lanes_short``
     - ``lane_cg.active_group.x4_group_0``, ``lane_cg.active_group.x4_group_1``
   * - The four groups at x2
     - Link training and recovery, width decision
     - ``lane_retrain`` (group 0), ``lane_lost_both_groups`` (group 1), ``uc1_lanes_short`` (groups 2
       and 3)
     - ``lane_cg.active_group.x2_group_0``, ``lane_cg.active_group.x2_group_1``,
       ``lane_cg.active_group.x2_group_2``, ``lane_cg.active_group.x2_group_3``
   * - Some active lanes idle or without lock
     - Link training and recovery, triggers
     - ``lane_port_rx_lost``, ``uc1_lanes_short``
     - ``lane_cg.trigger.lane_lost``
   * - Every active lane lost, surprise link down
     - Link training and recovery, triggers
     - ``knob_link_down``
     - ``lane_cg.trigger.all_lost``
   * - Good LT1 of the partner on an active lane
     - Link training and recovery, lane test
     - ``lane_partner_rx_lost``, ``uc1_lanes_short``
     - ``lane_cg.trigger.partner_lt1``
   * - Lane marked bad for corrected symbols (default build)
     - Link training and recovery, lane errors
     - ``lane_noisy``
     - ``lane_cg.trigger.lane_marked``
   * - Lane test failure with no usable group
     - Link training and recovery, width decision
     - ``lane_no_pair``
     - ``lane_cg.trigger.test_failed``
   * - Repair to a wider group after REPAIR_TIME
     - Link training and recovery, repair
     - ``uc1_lanes_short``
     - ``lane_cg.trigger.repair``
   * - RETRAIN at an unchanged MAX_WIDTH
     - Link training and recovery, triggers
     - ``lane_retrain``
     - ``lane_cg.trigger.retrain``
   * - A new MAX_WIDTH taken by the next lane test
     - Link training and recovery, triggers
     - ``lane_retrain``
     - ``lane_cg.trigger.max_width``
   * - Lane test ending at x8, x4 and x2
     - Link training and recovery, lane test
     - ``uc1_lanes_short`` and every degrading lane test
     - ``lane_cg.outcome.end_x8``, ``lane_cg.outcome.end_x4``, ``lane_cg.outcome.end_x2``
   * - Long lane test after RECOVERY_RUN recoveries
     - Link training and recovery, long lane test
     - ``lane_noisy_long`` (lite)
     - ``lane_cg.outcome.long_test``
   * - Restart from LT1 after a lane event on a frozen lane in LT2
     - Link training and recovery, lane test
     - ``lane_lost_in_lt2``
     - ``lane_cg.outcome.restart_lt1``
   * - Posted write payload share at x4 and x2, both ports and directions, 8 and 100 flits of round
       trip, at least 85% of the narrowed raw rate, and 84% at x4 with errors
     - Link training and recovery, lanes and width; Measurements
     - ``lane_perf_writes_x4_rt8``, ``_x4_rt100``, ``_x2_rt8``, ``_x2_rt100``,
       ``lane_perf_writes_x4_rt8_noisy``
     - ``lane_cg.width``, ``lane_cg.active_group``
   * - Use case 1 across width changes, 100,000 payload flits per port and direction, both builds
     - Requirements, use case 1; Link training and recovery, lanes and width
     - ``uc1_long_lanes`` (outside CI), ``uc1_lanes_short`` (3,000 flits, in CI)
     - ``lane_cg.width``, ``lane_cg.trigger.repair``
   * - No run of 8 TS1 within 2,048 cycles of entering the lock step, back to the lane test within
       the same recovery
     - Link training and recovery, triggers
     - ``coverage_lock_step_limit`` (default and lite)
     - ``lane_cg.trigger.lock_step_limit``
   * - Width change reported as error 16
     - Link training and recovery, width change
     - ``bif_lane_loss``, ``uc1_lanes_short`` (lite)
     - ``error_cg.error_bit.width_change``
   * - Each port unbifurcated and bifurcated with DMA traffic, on both links of a bifurcated port
     - Bifurcation, port mode
     - ``bif_uc1_short`` (both ports bifurcated), ``bif_mode_change`` (port 0 unbifurcated),
       ``bif_x8_partner`` (port 1 unbifurcated)
     - ``bif_cg.traffic``
   * - Mode change to bifurcated and back to unbifurcated
     - Bifurcation, port mode
     - ``bif_mode_change``, ``bif_mode_refused``
     - ``bif_cg.mode_change.to_bifurcated``, ``bif_cg.mode_change.to_unbifurcated``
   * - Bifurcated port with one x8 partner
     - Bifurcation, mismatch between mode and board
     - ``bif_x8_partner``
     - ``bif_cg.mismatch.bifurcated_x8_board``
   * - Unbifurcated port with two x4 partners
     - Bifurcation, mismatch between mode and board
     - ``bif_two_x4_unbifurcated``
     - ``bif_cg.mismatch.unbifurcated_two_x4_board``
   * - Unbifurcated port with one x8 partner behind a PHY that frames group 1 a cycle late
     - Bifurcation, mismatch between mode and board
     - ``bif_x8_group1_offset``
     - ``bif_cg.mismatch.unbifurcated_group_1_late``
   * - Unbifurcated port with one x8 partner, lanes 0 to 3 lost at x8
     - Bifurcation, mismatch between mode and board
     - ``bif_x8_lanes_low_lost``
     - ``bif_cg.mismatch.unbifurcated_low_lanes_lost``
   * - Mode command refused because a link is not disabled, with nothing outstanding and under
       traffic
     - Bifurcation, port mode
     - ``bif_mode_refused``
     - ``bif_cg.refusal.link_not_disabled``, ``bif_cg.refusal.both``
   * - Mode command refused with both links disabled and DMA reads outstanding
     - Bifurcation, port mode
     - ``bif_mode_refused``
     - ``bif_cg.refusal.axi_outstanding``
   * - Drain of W beats owed by a core in reset, zero-strobe beats sent, each core
     - Bifurcation, drain
     - ``bif_soft_reset_write_beats``
     - ``bif_cg.drain.write_x8_core``, ``bif_cg.drain.write_x4_core``
   * - Drain of reads outstanding for a core in reset, R beats dropped, each core
     - Bifurcation, drain
     - ``bif_soft_reset_reads``
     - ``bif_cg.drain.read_x8_core``, ``bif_cg.drain.read_x4_core``

The lane bins are sampled from what the testbench sees, never from the design's internals. Width
and group come from the first payload or NOP flit that the partner receives at each new width and
group, so they record the design in L0. The trigger and outcome bins follow the design's PIPE
transmit lanes. A lane test is under way while all eight lanes carry LT1 or LT2 with their own
lane number in a ``start_flit`` cycle, and it ends with the first flit, whose LT0 lanes give the
width it decided. A lane test that follows flits is put down to the first of these causes seen in
the 400 cycles before its first LT1: a RETRAIN write, active receive lanes lost for 4 cycles, the
partner model already in its own lane test, or a group wider than the width in use in both repair
views (the mask byte of the design's LT0 and the partner model's view). The MAX_WIDTH bin needs an
LT1 width cap that differs from the one of the lane test before. The other triggers are sampled
where they show: every active receive lane lost while the design sends flits, a new bit in
LANE_STATUS.BAD_LANES in a register read, and lane test blocks followed straight by electrical idle
with no port reset behind them.

The two ports see the widths change together in ``uc1_long_lanes`` and ``uc1_lanes_short``. They
run the traffic, channels and epochs of ``uc1_long`` (section Long use case 1 run), with
REPAIR_TIME at 10 us. At 10% of the flit goal port 0 loses receive lane 5 and port 1 partner
receive lane 2, which leaves x4 on groups 0 and 1. The lanes heal at 30% and both ports repair to
x8. At 50% port 0 loses lanes 0 and 6 at its receiver and lane 2 at the partner's, and port 1
lanes 1 and 5 at the partner's and lane 3 at its own, which leaves x2 on groups 2 and 3. These
heal at 60%. Each change falls a quarter of the way into an epoch, so that it happens under
traffic and the epoch then drains and is checked at the new width. After each change the test
checks LANE_STATUS (width, group, both masks and OLD_WIDTH), ERROR_STATUS bit 16 and one more
width change in ERROR_COUNT16 on both ports, and at the end four changes, no link down and the
flit goal. The partners wait twice REPAIR_TIME before a repair of their own, so that each repair
is the design's and not an answer to the partner's LT1. The short run has a goal of 3,000 flits
and epochs of 5,000 cycles.

The lock step limit bin counts a lane test that follows flits when the partner model has received
nothing but TS1 from the design since the lane test before it ended, and the new lane test begins
2,032 to 2,447 cycles after the first of those flits. We allow 16 cycles below 2,048, and 16 above
in the test, because the first TS1 leaves the PIPE a few cycles after the design enters the lock
step and the LT1 a few cycles after the limit. The bin is checked after the causes above, and before
a repair, which cannot come outside L0. ``coverage_lock_step_limit`` makes every flit of port 0's
partner uncorrectable at the design from L0 on, while the lane test blocks pass. The recovery's lock
step then counts no TS1, and once the design has gone back to the lane test the fault ends. The test
checks the lock step's length from the first TS1 to the next LT1 at the PIPE, and that the same
recovery returns to L0 with one count of error 14, no surprise link down and every request of the
scoreboard delivered once.

Bring-up tests
--------------

The first tests check one function each over clean channels, under the checkers above. The
suffix ``_noisy`` runs a test over noisy channels in both directions (the rates of the long use
case 1 run) with gaps in the received PIPE data, and the suffix ``_far`` runs it at the round-trip
budget of 100 flits, 50 each way. The listed variants are ``host_posted_write_noisy``,
``host_read_noisy``, ``dma_write_noisy`` and ``dma_read_noisy``, and ``host_posted_write_noisy_far``,
``host_read_noisy_far``, ``dma_write_noisy_far`` and ``dma_read_noisy_far``.
``link_up``, ``host_read`` and ``dma_write`` also run in the default build from a random start
state.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``codec_vectors``
     - The model's flit codec against the independent vectors of
       ``dv/tests/cases/crc_fec_vectors.txt``.
   * - ``link_up``
     - The ID register, both links in L0 at the design and the partner, PARTNER_POSTED as the
       partner offered it, the design's initial credits of "Flow control" (posted 64 and 1,856,
       non-posted 32 and 32, completions infinite), and no exit from L0 on an idle link.
   * - ``host_posted_write``
     - Host writes of random offset and size reach the partner of their port exactly once with
       their data.
   * - ``host_read``
     - Host reads of the partner's memory, with completions split at 64 bytes, return that memory.
   * - ``host_config``
     - One-DW configuration writes and reads through the configuration window. Each CfgWr and CfgRd
       reaches the partner once with the port's requester ID, and the reads return what was
       written.
   * - ``dma_write``
     - Partner writes land in the port's AXI memory exactly once.
   * - ``dma_read``
     - Partner reads return the AXI memory, with consistent completions from the port's ID.
   * - ``msi``
     - MSIs after DMA writes arrive once each, and each AW follows the B of every earlier write.
   * - ``model_loopback``
     - Two partner models back to back over noisy channels, without the design. Writes arrive once
       and in order, and reads return memory.
   * - ``reset_presetn_held_grant``
     - ``presetn`` while an MRd waits for its tag grant, with port 1's non-posted credit held so
       that the queues fill, and REQUESTER_ID returned to zero meanwhile. Every read admitted before
       ``presetn`` still completes with its data.

Error knob tests
----------------

The ``knob_`` tests turn on one misbehaviour of the port 0 partner, wait for the design to see it,
and check port 0's ERROR_STATUS bit and CONTAINED. A host read on port 0 must get the response
given, and port 1 must show no error. ``knob_malformed`` and ``knob_link_down`` also run in the
lite build.

.. list-table::
   :header-rows: 1
   :widths: 28 40 32

   * - Test
     - Partner misbehaviour
     - Expected
   * - ``knob_malformed``
     - a DMA write sent malformed
     - malformed TLP, contained, HEADER_LOG0 starts with type 7F
   * - ``knob_unexpected_cpl``
     - completions that no request is waiting for
     - unexpected completion, not contained, host read OKAY
   * - ``knob_duplicate_cpl``
     - duplicate completions
     - unexpected completion, not contained, host read OKAY
   * - ``knob_wrong_length``
     - completions of the wrong length
     - completion length, not contained, host read SLVERR
   * - ``knob_credit_overflow``
     - ignores credit and sends 80 DMA writes while the AXI memory stalls
     - credit overflow, contained
   * - ``knob_cpl_timeout``
     - withholds completions, with the completion timeout at 50 us
     - completion timeout, not contained, host read SLVERR
   * - ``knob_cpl_flood``
     - 200 completions to the port's requester ID
     - completion flood, contained
   * - ``knob_frozen_acks``
     - stops acking under 200 host writes of 512 bytes
     - credit starvation, contained
   * - ``knob_withheld_credits``
     - returns no credit under 100 host writes of 64 bytes
     - credit starvation, contained
   * - ``knob_link_down``
     - the PHY drops the link
     - surprise link down, contained

Error tests
-----------

Every error test but ``err_wrong_length_cpl`` runs the same sequence. Port 0 carries a paced
load: a 512-byte host write every 40 cycles and a 512-byte host read every 80 cycles, issued
whatever their latency as long as fewer than 12 writes and 4 reads are open, and 512-byte partner
writes and reads with 12 and 4 outstanding. Port 1 carries the steady load of the review
containment tests, 512-byte host writes, host reads and partner writes with 12, 4 and 12
outstanding. The completion timeout test allows 8 open reads on port 0. The silent-partner test
allows 4 open writes and 40 open reads on port 0, issues them every 120 cycles, keeps 4 partner
writes outstanding there, and keeps 4 of each kind outstanding on port 1. The error is injected on port 0, and the test polls LINK_STATUS until
CONTAINED. It then checks that every host request open on port 0 is answered within 2,000 cycles,
that ERROR_STATUS and ERROR_COUNT hold the error, and that the header log holds the header of the
first failing TLP (or stays empty for an error without a header). The response time is counted
from the start of the last poll that still read CONTAINED clear, which is no later than the
containment, so the poll time never shortens it. Port 0 is then released while its paced host
requests go on, retrains, and carries random traffic again under the full scoreboard. Port 1 is
checked by the full scoreboard for the whole test.

The other port's throughput is the payload port 1 moves per cycle in both directions: host write
bytes delivered to its partner, host read bytes returned on R and partner write bytes taken by its
DMA master. It is measured in three windows of 12,000 cycles. The first ends just before the
injection, the second starts at the containment (the start of the last poll that still read
CONTAINED clear) and holds the flush of port 0's responses, and the third starts when RELEASE is
written and holds the release and the retraining. The second and third must each reach 95% of the
first. Port 0 is paced rather than closed-loop because both ports share the host slave's channels. A
closed loop on port 0 would ask for more of W and R once containment answers its requests at once,
and random request sizes change its share of W from one window to the next. With random traffic on
port 0, two error-free windows of port 1 were up to 16.6% apart. The cycles between the injection
and the containment, while the error is still undetected, lie in no window. The silent-partner test
is the exception: its second window runs 74,000 cycles from the injection, because the admission
timeout holds the shared AR channel for up to 3,200 cycles before containment. The plusarg
``+spread_window`` adds a second error-free window before the injection and prints how far it lies
from the first.

Unexpected and duplicate completions are advisory and a completion timeout is non-fatal, so these
tests first set the error's severity to uncorrectable to reach containment. The wrong-length test
keeps the default severity and checks the quarantine instead: the read with the short completion
ends with SLVERR, the port stays in service, the old request's remaining completions are dropped,
and every other read returns its data.

The wrong-length test contains no port, so it has no response bound or rate to check.

Design review tests
-------------------

The ``review_`` tests cover cases of the design review table that had no test: cases 3, 4, 6, 8
and 13. Each runs under the
scoreboard and checks the outcome that the specification gives.

``review_cpl_flood_lost_flit`` (case 3) makes the completion flood advisory and has the partner send 48
flits of header-only completions back to back, with eight DMA writes among them and the 25th flit
lost once. Every completion must be counted once in ERROR_COUNT1, the flood count must lie between
one and the number of microsecond windows the burst can touch, and every write must land once. The
same burst at the default severity must then contain the port, log the first completion's header,
and the released port must carry traffic again. The design's assertions check that no hold slot is
written while unread.

``review_host_read_stream_errors`` (case 4) runs host reads on both ports at the 8-flit round trip and
loses exactly one flit in 100 in each direction. Every go-back-N NAK the port puts on the wire is
sorted by its cause. A fall-back after a lost NAK or a lost resend of E counts as a second loss,
one after a selective NAK of E older than NAK_TIMEOUT as the NAK timer, and any other as the hold
buffer filling behind a single loss, of which there must be none.

``review_rx_posted_padding`` (case 8) holds the DMA master's AW and W off on both ports while the partner
sends thirty 512-byte and thirty-four 16-byte writes (64 headers, 994 units), and then 64 writes of
464 bytes (64 headers, 1,856 units, 48 bytes of padding each, so the buffer is exactly full). The
partner must be able to send them all, must never hold more room than was advertised, and the
port must raise no error and drop nothing. Once W resumes every write must land once with its data.

``err_credit_overflow_stalled`` leaves eight host reads open on port 0 by withholding their
completions, holds the DMA master's AW, W and AR off, and has the partner fill every posted
credit with 64 writes of 464 bytes. The port must stay uncontained. The partner then ignores the
credits and sends 16 more such writes. The port must be contained within 2,000 cycles of the
first of them, every open host read must be answered within 2,000 cycles of the containment, no
AXI burst may have moved meanwhile, and the header log must hold the first extra write's header.
AXI then resumes, the port is released and carries random traffic under the scoreboard.

``review_contain_slow_memory`` (case 6) gives port 0 a memory that answers B and R after 3,000 to 4,000
cycles, puts 20 DMA reads and then 40 DMA writes on AXI, contains the port with a malformed TLP and
writes RELEASE at once. Port 0's paced host writes and reads of the error tests, at most 4 of each
open, run meanwhile and on through the release, and their completions wait behind the slow
writes. Port 1 carries the steady load of the error tests. CONTAINED must stay set and QUIESCED
clear while the memory owes responses, the release must act once they are all in, no AXI
transaction or response may follow it, and the retrained port must pass the scoreboard. Every
host request open on port 0 must be answered within 2,000 cycles of the containment, although the
memory still owes its responses. Port 1 must keep at least 95% of its rate, measured as in the
error tests over 12,000 cycles from the injection. The malformed TLP contains the port at once, so
that window holds the flush, the release and the retraining.

``review_contain_full_read_budget`` (case 13) withholds the completions of 32 host reads of 1 KB on port 0
(512 beats) while port 1 keeps 32 reads of 512 bytes outstanding, then contains port 0 with a malformed TLP. Every port
0 read must end with SLVERR within 2,000 cycles of the cycle the malformed TLP reaches the port,
port 1 must move at least 95% of the read data per cycle over 12,000 cycles from the injection
that it moved in the 12,000 cycles before, and port 1's reads must all return their data.

Bifurcation tests
-----------------

The ``bif_`` tests run bifurcated ports through the real top level with one partner model and
channel per link, so that the two links of a port train, fail and reset at different times. The
PHY model takes the port's mode output: unbifurcated it gangs both groups, bifurcated it frames
each group from its own partner, and a knob frames group 1 a cycle late. The board of each port is
either one x8 partner on all eight lanes or two x4 partners, link B's on lanes 4 to 7. The
scoreboard and the use case 1 checks run per link, and a DMA write belongs to link B when its ID
bit 8 is set. The DMA memory model checks AXI rules on the port's master with 9-bit IDs (W in AW
order, WLAST, strobes, no W beat before its AW).

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Stimulus and check
   * - ``bif_smoke``, ``bif_uc1_short``
     - Bring-up of bifurcated ports and mixed traffic on every link under the scoreboard
   * - ``bif_uc1_noisy``, ``bif_four_links``
     - The use case 1 channel on both links of port 0, and on all four links at once
   * - ``bif_mode_change``, ``bif_mode_refused``
     - Mode changes in both directions under the use case 1 scoreboard, and commands refused under
       traffic, with one link disabled and with DMA reads outstanding (design review B8)
   * - ``bif_x8_partner``, ``bif_two_x4_unbifurcated``
     - Each mismatch of mode and board (Bifurcation, section Mismatch between mode and board)
   * - ``bif_lane_loss``
     - A lane lost on each link of a bifurcated port, x2 on the link's own pair, repair to x4
   * - ``bif_x8_group1_offset``, ``bif_x8_lanes_low_lost``
     - Unbifurcated x8 with group 1 framed a cycle late, and lanes 0 to 3 lost at x8 (design
       review B3)
   * - ``bif_err_`` tests
     - Each use case 2 error on one link of bifurcated port 0, with the sibling and port 1
       measured against 5% and every open response within 2,000 cycles
   * - ``bif_soft_reset_write_beats``, ``bif_soft_reset_reads``
     - A link's soft reset at every beat position of a DMA write burst, and with DMA reads
       outstanding, in both modes (design review B1)
   * - ``bif_cpl_credit_starved_sibling``
     - A partner that returns completion credits rarely on one link while the sibling reads at
       full rate (design review B2)
   * - ``bif_sibling_degrade``, ``bif_sibling_recovery``
     - Sibling rates through a degrade and a recovery of one link. Host to link is printed as the
       listed limit and does not fail the test (design review B5).
   * - ``bif_flush_beside_bifurcated``
     - A containment flush of unbifurcated port 1 beside busy bifurcated port 0, within 2,000
       cycles, and port 0's reads within 5% of their rate before (design review B6). Port 0's
       partners answer after a fixed 200 cycles, because with random latencies two windows
       without any error differ by up to 4%.
   * - ``bif_config_four_links``
     - Configuration and MMIO accesses to all four links, DECERR for an absent x4 core and for
       window B without ENABLE, one AXI ID on two links, and an unbifurcated system's decode
       (design review B9)
   * - ``bif_presetn_modes``, ``bif_presetn_mode_change``, ``bif_link_soft_reset``
     - ``presetn`` alone in each mode and during a mode change, and each link's soft reset alone,
       each with an access in the first cycle after (design review B4)
   * - ``bif_tag_fill``, ``bif_lost_nak_x4``
     - 128 tags in use on each link at once (design review B7), and a lost NAK on the x4 core
       recovered by the repeat (B10)
   * - ``bif_perf_writes_rt8``
     - Port 0 bifurcated, 512-byte posted writes both ways on both of its links at a wire delay of
       32 cycles. Each link must carry at least 85% of 32 bytes a cycle in each direction, in both
       builds.
   * - ``bif_perf_writes_rt100``
     - The same at 400 cycles
   * - ``bif_perf_writes_rt8_noisy_a``
     - The traffic of ``bif_perf_writes_rt8`` with the use case 1 channel on link A in both
       directions, default build. Link A must carry 84% and link B 85%.
   * - ``bif_perf_writes_rt8_noisy_b``
     - The same with the use case 1 channel on link B, which must carry 84% and link A 85%
   * - ``bif_perf_writes_four_rt8``
     - Both ports bifurcated and the same writes on all four links at 32 cycles. Each link must
       carry 85% link to host, in both builds.
   * - ``bif_perf_writes_four_rt100``
     - The same at 400 cycles
   * - ``bif_perf_writes_four_rt8_tx``
     - The run of ``bif_perf_writes_four_rt8`` with host to link held to 85% instead. The host's
       one W channel carries 64 bytes a cycle for all four links (design review, case 10), so each
       link gets half the x4 rate, and the run is listed as a known issue.
   * - ``bif_perf_writes_four_rt100_tx``
     - The same at 400 cycles
   * - ``bif_perf_latency``
     - Both ports bifurcated and idle, one host write and one partner write on each link in turn,
       at each of the eight phases of an x4 flit. The bounds are the x4 row of Link training and
       recovery, section Latency and width change time (52 and 40 cycles), in both builds.

The ``bif_perf_`` tests measure as the tests of section Measurements do, per link and against
the x4 raw rate. Each link keeps 32 host writes open, its limit in a bifurcated port, and 96
partner writes. Transmit payload is counted at the link's partner and receive payload on the DMA
W beats whose ID names the link's core. Latency is taken on the link's own group of PIPE lanes.
   * - ``bif_uc3_stalled_reads_rt8``, ``_rt100``
     - Use case 3 on both links of port 0 at the 32- and 400-cycle channels: 512-byte posted
       writes both ways on both links, partner latency random up to 4 us, and 16 reads of nine
       128-byte MRd on each link. Each direction of each link carries at least 85% of 32 bytes a
       cycle while each link holds 128 tags and link B has MRd waiting for a tag.
   * - ``bif_uc3_latency``
     - Posted write latency on each link of port 0 while both links hold 128 tags, against the x4
       bounds (52 cycles to the PIPE, 40 to AW)
   * - ``bif_sibling_soft_reset_link0``, ``_link1``
     - A soft reset of one link under the load of the ``bif_err_`` tests. The sibling in each
       direction and port 1 are measured against 5%, and every open response against 2,000 cycles.
   * - ``bif_sibling_link_down_link0``, ``bif_sibling_degrade_link0``,
       ``bif_sibling_recovery_link0``
     - ``bif_err_link_down``, ``bif_sibling_degrade`` and ``bif_sibling_recovery`` with link A as
       the failing link and link B measured
   * - ``bif_uc1_long``, ``bif_uc1_long_short``
     - ``uc1_long`` on bifurcated port 0 and port 1 at x8. Once every link has carried half the
       flit goal both ways, port 1 is drained, disabled and bifurcated in the middle of an epoch
       while port 0 keeps its traffic, and the run goes on until all four links have carried the
       goal. The goal is 10,000 payload flits a link and direction as in ``bif_four_links_long``
       (outside CI) or 1,500 (in CI), with epochs of 20,000 or 5,000 cycles and the epoch limit
       of ``uc1_long``.

The x8 core keeps its 256 tags while its port is bifurcated, and a link's 16 host reads make at
most 144 MRd, so link A never runs out of tags. The use case 3 tests therefore check 128 tags in
use on each link, as the Targets section asks, and MRd waiting for a tag on link B only. Their
monitor rebuilds each link's flits from its own four lanes.

The use case 3 and sibling tests and ``bif_uc1_long_short`` passed on their listed seeds and on
seeds 95100 to 95102 in both builds, eight runs each (``make regress
ONLY='^bif_(uc3_|sibling_(soft_reset|link_down|degrade|recovery)_link|uc1_long_short)' SEEDS=3
SEED_BASE=95100``).
Link B's link-to-host share at the 400-cycle channel meets its target with no margin, while link A
keeps about 3 points. ``bif_uc1_long`` passed on its two listed seeds in 11 epochs (about 232,000
cycles), with port 1 bifurcated in the fifth. The fewest payload flits of a link and direction were
10,224 in the default build and 10,120 in the lite build, and the runs took 180 and 207 CPU
seconds.

.. list-table:: Figures of the use case 3 and sibling tests over eight runs
   :header-rows: 1
   :widths: 46 18 18 18

   * - Figure
     - Link A
     - Link B
     - Target
   * - Posted payload host to link, 32 and 400 cycles
     - 89.2%, 88.5%
     - 89.1%, 88.4%
     - 85%
   * - Posted payload link to host, 32 and 400 cycles
     - 88.0%, 88.1%
     - 88.0 to 88.1%, 85.0 to 85.1%
     - 85%
   * - Tags in use at once
     - 144
     - 128
     - 128
   * - Write latency to the PIPE, idle and loaded (cycles)
     - 31, 31
     - 31, 30
     - 52
   * - Write latency to AW, idle and loaded (cycles)
     - 18, 19 to 23
     - 19, 19 to 23
     - 40
   * - Sibling after a soft reset of the link, to host and to link
     - 107.7 to 109.7%, 100.0 to 100.1%
     - 108.8 to 110.6%, 100.0 to 100.1%
     - 95%
   * - Port 1 after a soft reset of the link
     - 99.2 to 100.4%
     - 99.1 to 100.1%
     - 95%
   * - Last open response after a soft reset of the link (cycles)
     - 145 to 148
     - 155 to 171
     - 2,000
   * - Sibling after a link down of link A, to host and to link
     - 107.7 to 109.6%, 100.0%
     -
     - 95%
   * - Last open response after a link down of link A (cycles)
     - 181 to 197
     -
     - 2,000
   * - Sibling through a degrade of link A to x2, to host and to link
     - 105.3 to 107.9%, 49.7 to 55.8%
     -
     - 95%, listed limit
   * - Sibling through the repair of link A, to host and to link
     - 100.8 to 103.1%, 77.2 to 90.6%
     -
     - 95%, listed limit
   * - Sibling through a recovery of link A, to host and to link
     - 99.9 to 102.2%, 93.0 to 100.7%
     -
     - 95%, listed limit

The sibling rows are given as a share of the sibling's rate before the event, in the column of the
link that has the event.

The merge has a unit testbench of its own (``dv/unit/merge``): two random core masters, a port
slave with random backpressure on every channel and R interleaved between IDs, and core resets
at every beat position of bursts up to 16 beats, with reads outstanding. It checks that every
beat is forwarded once to the right core, W in AW order and after its AW, WLAST, zero strobes on
drained beats, R and B to the right core, and ``drain_hold``. The host bridge has a unit
testbench too (``dv/unit/host_bridge``) for the four-link decode, per-link limits and R shares.
It also sends the two one-beat examples at 0x3000 and 0x4000 of the MMIO writes section and 240
writes with random strobes (120 at MAX_PAYLOAD 2, 60 each at 1 and 0), whole, unaligned,
multi-beat and narrow. Every MWr must meet the byte enable rules, and the bytes the MWrs enable
must be exactly the strobed bytes, each written once, in address order and with its W data.

The bifurcation bins (``bif_cg``) are sampled from the top level's ports and the testbench's own
models. The mode is the PIPE ``mode`` output, and a change of it outside ``rst_n`` is a mode change.
Traffic is an AR or AW at the port's DMA master, with ID bit 8 naming the core, and a bifurcated
port counts once both cores have issued one since the mode changed. A mismatch is counted when link
A's partner model enters L0 at x4, by the port's mode, the PHY model's board and framing knob, and
for the last row, all four of lanes 0 to 3 lost at the port's receiver while it ran at x8. A mode
command is judged when its APB write completes. A link counts as disabled while SOFT_RESET is set,
while it is link B of an unbifurcated port, or with ENABLE clear or DISABLE_LINK set while its
transmit group is in PHY reset or powered off or its LINK_STATE has read detect or disabled since
that write. Electrical idle does not count, because it rises a cycle before ``power_down`` goes off
and LINK_STATE turns only with ``power_down``. A link has something outstanding while the host agent
waits for a response to a request in its windows, or while its core has an AR, an AW or W beats open
at the DMA master. The refusal bin of the failing conditions is counted when the next PORT_MODE read
shows REFUSED, provided REFUSED was clear before the command. A drain begins with a SOFT_RESET write
while the core has W beats owed or reads open. The write bin counts a W beat of the core with every
strobe low, and the read bin an R beat of the core at least 8 cycles after the write, since one that
arrives sooner may still reach the core.

Lane tests
----------

The lane tests check the lane unit on its own and the link's width under traffic. Expected widths
and groups come from the testbench's own width rule, written from the table and rule of "Link
training and recovery", section Width decision, and from the link partner model, which runs the
same lane test from the chapter. The unit testbench also compares the package's decision function
with that rule for every pair of masks and every pair of caps.

Lane unit testbench
~~~~~~~~~~~~~~~~~~~

The ``lane`` testbench connects two ``ikr_lane_unit`` instances through a wire model that delays
each direction by a set number of cycles and can break each lane: electrical idle, lost lock,
random data, bit errors, or damage to every Nth lane test block. The testbench drives the link
state inputs as the link state machine would and plays the packer, which answers each strobe with
one beat of a numbered random flit after one to four cycles. A wire monitor rebuilds every flit
from the active lanes by the byte mapping of section Flit bytes on the lanes and checks the LT0
blocks on the other lanes, and a receive checker compares every beat with what the other side
sent.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Case
     - Check
   * - Reference functions
     - The testbench CRC gives the chapter's check value and the two block examples, and its width
       rule gives the five rows of the width table.
   * - Decision function
     - ``ikr_width_decision`` equals the testbench rule for all 65,536 mask pairs at each of the
       nine cap pairs.
   * - Round trip
     - Faults and caps force x8, x4 on groups 0 and 1 and x2 on groups 0 to 3. Both sides must end
       the lane test at the predicted width and group with the predicted masks, after which 120
       flits each way must arrive beat for beat and in order, with the strobe cadence of the width,
       receive gaps of 1% on some runs and wire delays of 2 to 24 cycles.
   * - Mask pairs
     - Forty random pairs of working lanes and caps, then every first mask against seven second
       masks that together cover all 256, at caps 8 and 8 (4 and 8 in the lite build). Each lane
       test must end at the predicted width, fail when no group is usable and not end when a side
       has no working lane. With the plusarg ``+every_mask_pair`` the testbench runs all 65,536
       pairs at the cap pairs 8 and 8, 4 and 8, and 2 and 2 instead, about 28.5 million cycles and
       15 minutes. Its last run found every outcome as predicted.
   * - Block checker
     - Every seventh block of one lane with a changed byte, a valid cycle missing, a wrong lane
       byte with a matching CRC or a wrong CRC. The lane never counts good, so it is out of the
       frozen mask. A ``start_flit`` in the middle of every seventh block stops the lane test on
       every lane until the cuts end.
   * - ``lt1_seen``
     - No pulse in L0 at x4 with LT0 and flits arriving, none for LT1 that arrive good only on
       unused lanes, one for LT1 on the active lanes, and none on the side in its own lane test.
   * - Lanes lost
     - A lane lost for 3 cycles is not reported, one lost longer raises ``lanes_some_lost`` within
       the wire delay plus 12 cycles, every lane raises ``lanes_all_lost`` alone, and unused lanes
       at x4 raise nothing.
   * - Corrected symbols
     - Random FEC positions at x8, x4 on group 1 and x2 on group 2 count on lane ``w*g + (i mod
       w)``. CLEAR_COUNTS clears the counters and they saturate at 0xFFFF. The lite build reads 0.
   * - Marks and repair
     - 18 corrected symbols on a lane with LIMIT 20 mark nothing, 42 mark it. The marked lane is out
       of the next lane test, the repair is due between two and three REPAIR_TIME after L0 at x4,
       and after a second mark between three and four (design review L8).
   * - Repair conditions
     - A lane healed at x4 makes the repair due on both sides between one and two REPAIR_TIME
       later, and never with REPAIR_ENABLE clear or with MAX_WIDTH 4 on one side.
   * - Repair lane test
     - At x4 with lane 5 healed, the first side whose repair is due starts the lane test and the
       other joins on ``lt1_seen``, as the link would. It must end at x8 at wire delays of 4, 16
       and 200 cycles (design review L3).
   * - Long lane test
     - A long request on one side makes both tests long, and a lane with one failed block in fifty
       is left out.
   * - Freezing first
     - Each side freezes first, with STABLE_BLOCKS of 2 against 200, at wire delays of 16 and 200
       cycles (the 8- and 100-flit round trips). Both end at x8, no ``lt1_seen`` follows from the
       LT2 tail, and flits pass (design review L1).
   * - Changes in LT2
     - A MAX_WIDTH write while the side sends LT2 leaves x8 (design review L9), and a frozen lane
       lost in LT2 sends the side back to LT1 and ends at x4 (L6).
   * - Model case C1
     - At a wire delay of 200 cycles, Q freezes first (STABLE_BLOCKS of 16 against 200) and P
       freezes on its LT2. The next block P sends on a random lane then fails its CRC and reaches Q
       in LT2. Q must go back to LT1 and send at least STABLE_BLOCKS LT1 blocks before it freezes
       again. With a side in flits joining on ``lt1_seen``, both sides must settle at one width and
       group, the one the width rule gives for the two frozen masks, and no lane test may fail
       (design review C1).
   * - Model case C2
     - One side freezes first with STABLE_BLOCKS of 16 against 64, and one of its transmit lanes
       comes up 60 cycles late so that the other side freezes on the first LT2. The other side
       starts 0, 1, 2 or 3 cycles later, at wire delays of 16 and 200 cycles, which moves the
       arrival of its first flits across the last block of the first side's lane test. Those flits
       reach the first side 2 to 5 cycles after its end, so a fifth run at each setting fails the
       other side's 12th LT2 on one lane, which arrives after the first side's run of 8 and before
       its 16th LT2. Each side must end its lane test exactly once at x8, never go back to LT1 and
       see no ``lt1_seen`` (C2).
   * - Model case C3
     - In L0 at x8 with a wire delay of 200 cycles, one side starts a long lane test while the other
       side's flits still arrive, and the other side joins on ``lt1_seen``. One random lane in one
       direction keeps lock with a bit error rate of 6e-5, which fails about one block in 65. Both
       sides must run long, and the lane test must end with that lane out of the receiving side's
       mask and every other lane in it, at x4 on the group without it (C3).

Top-level lane tests
~~~~~~~~~~~~~~~~~~~~

The ``lane_`` tests run the random traffic of the traffic tests on both ports under the
scoreboard, put faults on port 0's lanes through the PHY model and poll LINK_STATUS and
LANE_STATUS until the port and its partner are in L0 at the width the faults and caps give. They
then check WIDTH, GROUP, RECEIVE_MASK, PARTNER_MASK and OLD_WIDTH, ERROR_STATUS bit 16 and the
rise of ERROR_COUNT16, and end with the traffic drained and every request checked. A lost lane is
in electrical idle unless the table says otherwise, REPAIR_TIME is 10 us where a test repairs, and
the round trip is 8 flits unless the name gives another.

.. list-table::
   :header-rows: 1
   :widths: 28 54 18

   * - Test
     - Stimulus and expected result
     - Review case
   * - ``lane_port_rx_lost``, ``lane_partner_rx_lost``
     - Port receive lane 5, or partner receive lane 2, lost at x8. The link ends at x4 on group 0
       or 1, with one width change and OLD_WIDTH x8. Port 1 stays at x8.
     -
   * - ``lane_lost_both_groups``
     - Port receive lane 1 and partner receive lane 6 lost together, ending at x2 on group 1.
     -
   * - ``lane_second_loss``
     - Lane 5 lost, x4 on group 0, then partner receive lane 0 lost, x2 on group 1 with two
       changes and OLD_WIDTH x4.
     -
   * - ``lane_no_pair``
     - Port receive lanes 1, 3, 5 and 7 lost. The lane test finds no pair, the port reports
       surprise link down and is contained. After the lanes heal and the release, the port trains
       at x8 with no width change.
     -
   * - ``lane_repair_x4_rt8``, ``_rt100``, ``lane_repair_x2_rt8``, ``_rt100``,
       ``lane_repair_x4_rt100_port_first``, ``lane_repair_x2_rt100_port_first``
     - Lanes lost and healed at x4 or x2 at the 8- and 100-flit round trips. The link returns to
       x8 no earlier than REPAIR_TIME after the heal, with two recoveries in all. In the
       ``_port_first`` tests the partner waits four times REPAIR_TIME, so that the port starts the
       repair, and the test checks that the partner started none.
     - L3
   * - ``lane_repair_off``
     - REPAIR_ENABLE clear on both sides, the link stays at x4 for three REPAIR_TIME after the
       heal.
     -
   * - ``lane_cap_no_repair``
     - MAX_WIDTH 4 on the port with every lane good. The link trains at x4 and no recovery or
       partner lane test follows in three REPAIR_TIME.
     - L7
   * - ``lane_retrain``
     - RETRAIN at x8, then with MAX_WIDTH x2 twice, x4 and x8. Each lane test ends at the new
       cap, with the width changes counted.
     -
   * - ``lane_max_width_in_lt2``
     - MAX_WIDTH x2 written while the port sends LT2 after RETRAIN. The link stays at x8, and the
       next RETRAIN goes to x2.
     - L9
   * - ``lane_lost_in_lt1``, ``_lt2``, ``_lock``, ``_config``
     - Lane 5 lost at x8, then lane 1 lost in each step of that recovery, in either direction.
       The link ends at x2 on group 1.
     - L2, L6 (LT2)
   * - ``lane_lost_in_x2_recovery``
     - Lane 0 lost in the lock step of a RETRAIN at x2. The link moves to group 1.
     -
   * - ``lane_noisy``
     - Port receive lane 3 keeps lock with a bit error rate of 5e-3, in both builds. The link
       ends at x4 on group 1.
     - L4
   * - ``lane_noisy_long``
     - Lite build, port receive lane 3 with a bit error rate of 1e-4, RECOVERY_RUN 2 and
       LANE_RECOVERY.LIMIT 1. The first recovery of a run is long, LONG_TEST reads 1 and the link
       ends at x4 on group 1.
     - L4
   * - ``lane_bursts``
     - Port receive lane 3 gets bursts of 6 bytes at 2,500 per 10,000 cycles. The link ends at x4
       on group 1.
     - L4
   * - ``lane_corrected_counts``
     - Bit errors of 1e-4 on lane 2 at x8 and on lane 6 at x4 on group 1. LANE_CORRECTED of the
       lane must lie within 5% below the bytes the channel changed, and the other lanes read 0.
     -
   * - ``lane_port_freezes_first_rt8``, ``_rt100``, ``lane_partner_freezes_first_rt8``, ``_rt100``
     - STABLE_BLOCKS 2 on one side and 200 on the other, from detect and in a RETRAIN. One
       recovery and one partner lane test for the RETRAIN, no surprise link down.
     - L1
   * - ``lane_ts2_lost_x2``, ``lane_ts2_lost_x2_detect``
     - At x2 and the 100-flit round trip, every seventh TS2 the port sends is lost, in a RETRAIN
       or in training from detect, so the partner is still in its config step when the port's
       first payload or NOP flit reaches it. The link returns to L0 at x2 without surprise link
       down, with the width checked and not the group.
     - L5
   * - ``lane_lost_resend_x2``
     - At x2 and the 100-flit round trip, a posted write flit and its resend are lost. The port's
       ack timer never expires (ERROR_COUNT15 unchanged).
     - L10
   * - ``lane_soft_reset_in_test``, ``lane_soft_reset_at_x4``
     - Soft reset of port 0 in a lane test or at x4, with a write and a read in the first cycle
       after the release, both answered SLVERR. The port trains at x4 with OLD_WIDTH cleared.
     -
   * - ``lane_presetn_in_test``, ``lane_presetn_at_x4``
     - ``presetn`` alone in a lane test or at x4, with an APB read in the first cycle after it.
       LANE_CONTROL reads its reset value and the link ends or stays at x4.
     -
   * - ``lane_other_port_rate``
     - Port 1's rate over 12,000 cycles from port 0's lane loss, measured as in the error tests,
       at least 95% of its rate before.
     -
   * - ``lane_latency_x4``, ``_x2``, ``lane_change_``, ``lane_repair_time_``
     - Idle-link latency at x4 and x2, and the time of each width change and repair at the 8- and
       100-flit round trips, against the bounds of the link chapter (section Measurements).
     -

The repair tests at the 100-flit round trip first failed because LT0 counted as good blocks in
the lane test. In a lane test that one side starts from L0 below x8, the other side's LT0 keep
arriving for a round trip, and a side could freeze a mask without the healed group. The chapter
now counts only LT1 and LT2 there (design review, case L3), and both tests pass.

Replay and FEC tests
--------------------

These top-level tests put exact faults on the PIPE wires through a tap on the channel models.
The directed replay tests run on both ports at once and end with the wire checks of the replay
chapter. The tests run in the default build except where the table names the lite build.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and checks
   * - ``replay_lost_tail``
     - The last payload flit before idle is lost, and the NOPs after it show the hole many times.
       The port NAKs it once, the partner resends it once, and there is no go-back-N.
   * - ``replay_ack_half_space``
     - With the partner's posted credit infinite, 128 flits go unacked while every ack is lost, a
       run of bad flits forces recovery, and the partner then acks A + 127. The port returns to L0,
       resends nothing of the acked window and is fully acked after the traffic drains.
   * - ``replay_nop_full_window``
     - 128 flits are lost in flight and NOPs follow with S = E + 128. Each hole is NAKed once,
       128 flits are resent and the partner never goes back.
   * - ``replay_nak_after_resend``
     - A NAK of x, the ack past x, then NAKs of two later flits. x is not resent again, each NAKed
       flit is resent once, and three replays are counted.
   * - ``replay_nak_timer_race``
     - Flits e and e + 1 are lost and NAKed, their resends held until the NAK timer falls back, and
       then E and a NOP sent before the go-back arrive. One go-back-N NAK, and e NAKed selectively
       once.
   * - ``replay_held_relost``
     - Flit y is NAKed, held behind hole e, dropped by the fall-back and NAKed again. y is NAKed
       twice and resent after its second NAK, and the partner goes back once, from y.
   * - ``replay_nak_sample_collision``
     - Flit e arrives right behind e + 1, one cycle later in each of eight rounds, so that its
       arrival meets the NAK select and the NAK sample of e. e is NAKed at most once and there is
       no go-back-N. The next owner of each slot is then lost once and must be NAKed selectively
       once.
   * - ``replay_nak_select_stale``
     - The eight rounds of ``replay_nak_sample_collision`` without the reuse of the slots.
   * - ``replay_fallback_between_beats``
     - The NAK timer expiry swept over the cycles of a stream of held flits in eight rounds. The
       timer must fall back in every round.
   * - ``replay_beyond_window``
     - A flood of header-only completions makes the unpacker lag until flit E finds the window
       closed. One go-back-N NAK for the closed window and no selective NAK while it is closed.
   * - ``replay_stale_ack_nak``
     - A repeat of the last ack, then stale acks with NAKs of sequences below A. Nothing is resent
       and no replay or replay stall is counted.
   * - ``replay_lite_gap`` (lite)
     - One flit lost in back-to-back traffic. Exactly one go-back-N NAK, for E.
   * - ``replay_span_naked`` (default and lite)
     - A 512-byte TLP spans the NAKed flit and its good successor, in both directions. The lost
       flit is resent exactly once, by one selective replay or, in the lite build, one go-back-N.
   * - ``replay_ack_wrap_repeat``
     - Every ack arrives twice across several sequence wraps. Nothing is resent and no replay is
       counted.
   * - ``replay_nop_credit_lost``
     - With the partner's posted credit at 4 headers and 64 units, the NOP that carries each new
       posted credit limit is lost, and the next update repeats it. No credit starvation, and the
       uncorrectable count matches the corrupted flits.
   * - ``replay_nop_credit_forged``
     - With the same credit, the partner holds its credits for 1,500 cycles while every other flit
       carries a posted limit one initial credit ahead and then fails its CRC. The partner checks
       that the design never sends past a limit it was sent, and the traffic drains once the
       credits return.
   * - ``replay_link_down_multi_cpl``
     - Surprise link down while a 4 KB host read is being completed in several parts. The port is
       contained, each read ends with OKAY and its data or with SLVERR, surprise link down is
       logged, the port goes to disabled and electrical idle, and after release it carries traffic
       again.
   * - ``replay_resend_back_to_back``
     - Selective NAKs and go-back-N starts while the design sends back to back. The replays
       counted match the NAKs.
   * - ``fec_single_byte`` (default and lite), ``fec_burst3``
     - Byte errors on every non-training flit of both directions of both ports, one pattern a flit:
       every byte position with two values, or every window of three bytes. With FEC each is
       corrected and counted, with no NAK and no uncorrectable flit at either end. In the lite
       build every pattern that reaches bytes 0 to 249 is counted as uncorrectable, and a damaged
       payload flit is NAKed and resent.
   * - ``fec_beyond``
     - Two errors in one codeword, or a burst of four bytes. Each flit is counted as uncorrectable
       at the end that receives it, and a damaged payload flit is NAKed and resent.
   * - ``uc1_noisy_traffic`` (default and lite)
     - Mixed traffic with backpressure for 24,000 cycles through channels that lose about one
       flit in 100, with bursts and gaps in the received PIPE data, under the scoreboard.
   * - ``recovery_host_traffic`` (default and lite)
     - RECOVERY_RUN set to 6 on port 0 and 3 on port 1. In mid-traffic a run of bad flits one
       short of it starts no recovery, and a full run starts exactly one. The port returns to L0
       and answers the host requests issued meanwhile.
   * - ``recovery_partner_reset``
     - The partner retrains from detect while the port is in recovery. The port logs a surprise
       link down, is contained and disabled, answers every open host request, and after release
       trains from detect and carries traffic again.

Unit testbenches
----------------

Each unit testbench runs its own cases in one list entry named after the bench (``make test
ONLY='^arbiter$'``), and passes when its closing count shows cases passed and none failed. The
replay and lane testbenches run in both builds.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Testbench
     - What it checks
   * - ``arbiter``
     - Transmit ordering queues and arbiter: mixed random traffic, posted writes passing blocked
       requests, relaxed-ordering passing, containment with and without a stalled packer, idle
       latency, back-to-back writes, and heads held until the partner is seen, which count as
       waiting only while the link is in L0 and the port is not contained.
   * - ``flit``
     - Packer to receiver through a lossy channel, with go-back-N on any lost or bad flit and every
       TLP received in order, an independent check of CRC, FEC, lanes and link control on every
       sent flit, the encoder and decoder of both builds on vectors, idle latency and throughput.
   * - ``tag_tracker``
     - Tag and completion tracker: single reads, all tags, multi-completion reads, unexpected,
       duplicate and wrong-length completions, timeouts and a completion after one, completion
       status, release order, and the containment flush.
   * - ``registers``
     - Register file: reset values, strobes, holes, pulses, clamps, the status view and
       ``presetn``.
   * - ``error``
     - Error unit: status, mask, severity, counters, header log, interrupt, containment and
       release.
   * - ``link``
     - Link state machine against a partner and PHY written from the link chapter: training,
       recovery after four bad flits and not after fewer, partner recovery, RECOVERY_RUN of zero,
       lane loss, surprise link down and partner restarts before and after its flits got through.
       A model of the transmit pipeline checks that no flit cycle reaches PIPE in electrical idle,
       power-off or PHY reset, that PHY reset lasts 16 cycles after a surprise link down with flits
       on their way, and that the register view shows disabled only after the last disable flit
       with the PHY off for a cycle.
   * - ``replay``
     - Two replay engines back to back through a lossy channel: clean and noisy runs, NAKs, the
       NAK and ack timeouts, hold buffer overflow, recovery, reset in mid-traffic, stale control,
       the transmit cases, the round trip and the repeat NAK tests below.
   * - ``master_bridge``
     - DMA AXI4 master: writes and reads of 128, 256 and 512 bytes with backpressure, the write
       fence, and read errors.
   * - ``rx_path``
     - Receive queues and the DMA AXI4 master against an AXI memory: idle latency and containment,
       in which queued writes are dropped and counted and issued ones complete.
   * - ``lane``
     - Two lane units back to back through a wire with faults per lane, the link states driven by
       the testbench (section Lane tests below).

Repeat NAK tests
----------------

These directed tests run in the replay unit testbench, between two replay engines, in both
builds (``make test ONLY='^replay$'``). Side 0 sends 120 payload flits back to back (60 in the
case P3 runs) and the channel loses flit 40 once or more. Every run sets the repeat time to 32
cycles, the NAK timeout to 800 cycles and the ack timeout to 1,000 cycles unless the table says
otherwise. Each checks the NAKs the receiver's packer took, the resends of 40 from requests and
from the resend pointer, and that side 1's unpacker reads every flit once and in order. A monitor
in the same runs fails any cycle in which a repeat is offered with a nonzero offset, for a
sequence other than E, or in a cycle at whose end E moves. The lite build sends no repeat, and
its runs check that none is sent and that every flit is delivered in order.

.. list-table::
   :header-rows: 1
   :widths: 22 14 34 30

   * - Test
     - Case
     - Stimulus
     - Expected
   * - ``repeat_lost_resend``
     - Replay, Receiver
     - 40 and its first resend are lost
     - one selective NAK and one repeat, which is ignored, so 40 is resent once from its request
       and once by go-back-N
   * - ``repeat_lost_repeat``
     - Replay, Receiver
     - 40, its selective NAK and its repeat are lost
     - no second repeat, go-back-N, 40 resent once from the resend pointer
   * - ``repeat_p3_delay_0`` to ``repeat_p3_delay_7``, ``repeat_p3_reached``
     - P3, review N4
     - the resend of 40 is delayed by 0 to 7 slots at a 2-slot channel delay, so that in some run it
       arrives while the repeat of 40 is pending
     - no repeat offered in the cycle E moves, 40 resent once, no go-back-N, and at least one run
       in which E arrives with its repeat pending
   * - ``repeat_after_ack_go_back``
     - review N1
     - 40 and its first resend are lost at a 4-slot channel delay, and the ack timer expires once,
       aimed half way between the checks of the NAK and of the repeat
     - the repeat is taken as a first NAK, so 40 is resent twice from requests and once from the
       resend pointer, no go-back-N
   * - ``repeat_pending_across_recovery_0`` to ``_7``, ``repeat_pending_across_recovery_reached``
     - review N2
     - 40 and its selective NAK are lost, and both links go down for 100 cycles 32 to 39 cycles
       after that NAK left
     - no repeat after recovery without a selective NAK sent after recovery, 40 resent once from
       the resend pointer, and at least one run in which the link goes down with the repeat
       pending
   * - ``repeat_flag_across_recovery``
     - review N2
     - 40, its NAK and its repeat are lost and the links go down. After recovery the go-back copy
       of 40 and its new NAK are lost as well
     - a second repeat of 40 after recovery, 40 resent once from the repeat's request, no
       go-back-N

The testbench's packer takes the link control at the start of its boundary cycle, before it drives
the flit that arrives in that cycle. In the P3 runs it may therefore still put the dropped repeat on
the wire, where side 0 ignores it because the NAKed flag of 40 is set. Case P3 is checked at the
engine's ports for that reason. Around recovery the testbench loses every flit in flight and sends
no new flit until the go-back from A has started, as a port in training does.

Response rule tests
-------------------

The ``meet_`` tests check rows of the response, containment and reset tables of "Host AXI4
slave", "Errors and containment", "Registers" and "DMA AXI4 master" that the random tests reach
only loosely, because those accept any answer from a contained or reset port. Each expects the
answer the chapter gives, and that no TLP of a refused request reaches the partner. Burst fields
the host agent does not drive (FIXED, WRAP, a reserved burst, SIZE above 64 bytes, LOCK) and
RRESP errors of the AXI memory are laid over the agents' outputs one picosecond after the clock
edge, while the transfer concerned is at the head of its queue. The ``mutant_`` tests in the same
table were added where a one-line RTL fault of ``dv/mutants/table.tsv`` was caught by no test.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and checks
   * - ``meet_unavailable_at_handshake``
     - The port 1 partner stops returning credit until W stops, and short port 1 writes fill AW
       behind it. A port 0 write and read are then handed over in the last cycles of a soft
       reset, in the first cycles after it, and (the write) while port 0 is contained. Each gets
       SLVERR without a TLP, although the backlog clears only after port 0 is available again. A
       write handed over before a soft reset and admitted in it gets SLVERR too.
   * - ``meet_reset_outstanding``
     - Reads, CfgRd and CfgWr that the partner never answers, and writes whose data the full
       posted queue has not taken, when port 0 goes into soft reset. Each gets SLVERR while the
       port is still in reset.
   * - ``meet_contained_requests``
     - RELEASE to ports that are not contained is ignored. Reads, a CfgWr and a CfgRd held at
       containment, and new reads, writes and configuration requests afterwards, get SLVERR. A
       one-beat read on the ID of held four-beat reads comes after them. A soft reset keeps the
       containment, status and header log.
   * - ``meet_unsupported_forms``
     - Every unsupported form of the burst form table, in reads and writes, gets SLVERR on B or on
       every R beat, and addresses in no window get DECERR, without a TLP. FIXED with LEN 0 and
       LOCK are carried as INCR.
   * - ``meet_completion_errors``
     - One MRd of a split read answered UR, and one of another that times out, give SLVERR on
       their two beats only. A CfgWr answered UR, a CfgRd answered CA and a CfgWr that times out
       get SLVERR, the late completion counts as unexpected, and the completion status header is
       logged. The port is not contained.
   * - ``meet_register_resets``
     - ``presetn`` with both links in L0, then with port 0 in soft reset and port 1 contained,
       then ``rst_n`` alone, against the list of effects in "Registers", section Resets.
   * - ``meet_response_order``
     - Host reads and writes on many IDs with completions returning out of order. R of a port
       follows AR order one burst at a time, and B of a port's posted writes and of its CfgWr
       follow AW order.
   * - ``meet_b_turns``
     - Bursts of one to 32 posted writes of up to 192 bytes to each port at once, while the host
       holds BREADY low for 20 to 400 cycles at a time. A port's oldest B counts as free to leave
       from the cycle its last MWr reaches the partner, which is never before the port took the
       payload. While a port waits, the other port gets at most one B, and in every stretch with
       both ports waiting each port gets at least half of the B given, rounded down. B of each
       port follow AW order, and at least 200 B must be given with both ports waiting. Every B
       handshake and every run of cycles in which a B waited is logged.
   * - ``meet_rb_turns``
     - The bursts of ``meet_b_turns`` with half of the requests reads of one to eight whole
       64-byte chunks in one 512-byte block, and RREADY and BREADY each held low in stretches of
       their own. B is checked as there. The beats of a port's oldest read count as free to leave
       400 cycles after the partner sent the read's last completion. The port takes completions
       whatever R does, because it advertises unlimited completion credit, and the margin is
       several times the clean link's 32 cycles plus the receive latencies of "Flit format and
       link layer encoding". R is held to the same turns and share as B, beat by beat, and R of
       each port follows AR order. The scoreboard checks the data.
   * - ``meet_dma_error_responses``
     - SLVERR and DECERR read beats give one completer abort each, an SLVERR write response
       counts like OKAY for an MSI and a read behind it, and a read above the DMA window gets UR
       with its header logged.
   * - ``meet_admission_timeout``
     - A read waits for port 0's 32 read slots until the admission timeout and gets SLVERR on every
       beat after the flushed reads. A port 1 read behind it is answered.
   * - ``meet_disabled_and_contained_posted``
     - DISABLE_LINK ends the outstanding reads with SLVERR and refuses new requests. Writes
       waiting on W at containment get SLVERR, and POSTED_DROPPED covers the MWr the port had
       taken.
   * - ``meet_error_responder_id``
     - With R and B ready one cycle in 20, a port 0 read and write on the IDs of a DECERR read and
       write reach the partner only after the DECERR answers are taken, and a DECERR read behind
       a port 0 read of its ID comes after the port's beats.
   * - ``meet_release_held_twice``
     - Two RELEASE writes while port 0 waits for a slow AXI memory release it once. A second
       containment then stays after QUIESCED until its own RELEASE.
   * - ``mutant_write_limit``
     - With BREADY low, 192 one-beat writes to port 0. Exactly 64 are accepted on AW, the 65th
       only after the first B handshake, and no more than 64 are ever between AW and B handshake
       (Host AXI4 slave, section Limits). Every write gets OKAY.
   * - ``mutant_b_member_turns``
     - Posted writes and CfgWr of one port take turns on B once both have a B free to leave, with
       B held until every CfgWr has its completion and then ready one cycle in four. Every write
       gets OKAY.
   * - ``mutant_starvation_once``
     - Credit starvation is counted once for each run-out of the timer. Port 0 keeps the default
       severity and is contained, and port 1 is set to non-fatal and stays up.
   * - ``meet_write_limit_b_held``
     - With BREADY low, a port 0 write on ID 7, 63 port 1 writes on ID 1, a port 1 write on ID 7
       held in per-ID order (design review, case 9) and four more port 1 writes. The held write is
       the 64th accepted on AW for port 1, the next waits on AW until a port 1 B handshake, and
       its B follows the port 0 B of its ID.

Measurements
------------

The performance tests print one line per figure in the form ``MEASURE name value unit target``,
and a figure that misses its target fails the test. The targets are the requirements' own: 512-byte
posted writes carry at least 85% of the raw link rate as payload in each direction, or 84% with
one flit in 100 uncorrectable, and an idle-link posted write takes at most 48 cycles from AXI
accept to its first PIPE beat and 40 cycles from the last received PIPE beat to AXI AW.

The payload share is the payload bytes delivered in a window of 20,000 cycles after 4,000 cycles of
warm-up, divided by the raw rate of 64 bytes a cycle. The ``_short`` tests take 12,000 cycles link
to host and 10,000 host to link after 3,000 of warm-up, and their figures spread wider. Transmit
payload (host to link) is counted at the partner and receive payload (link to host) on the DMA
master's W channel. The round trip is the sum of the two channel directions' latencies in flits.
Latency is measured on an idle link from the host AW handshake to the first PIPE beat of the payload
flit that carries the write, and from the last received PIPE beat of the payload flit that carries a
partner write to the cycle the DMA master raises AW valid.

The ``perf_writes`` tests run writes in both directions on both ports at once. The plain tests
check the receive share and the ``_tx`` tests the transmit share of the same traffic, so that the
known transmit miss does not hide a regression of the receive side. With both ports busy the
transmit share is bounded near 50% by the host slave's one W channel (design review, case 10),
and at the 100-flit round trip with errors the hold buffer overruns (case 12). The four ``_tx``
tests and ``perf_writes_rt100_noisy`` are therefore listed as known issues. The
``perf_host_writes`` tests measure the transmit share of one port at a time, port 0 and then port
1, with the other port idle. ``perf_host_writes_rt100_noisy`` is listed as a known issue on each of
its three seeds, because the hold buffer overruns there too.

The ``nak_timer_lost_resend`` tests run steady 512-byte posted writes on port 0 over a clean
channel, the host's toward the partner or the partner's toward the port, and the channel loses one
flit, then its selective resend and then its go-back resend. The lost selective resend is found by
the full hold buffer and the lost go-back resend only by the receiver's NAK timer. Each test prints
the wait from the first NAK to the repeated go-back-N NAK against the automatic timeout, and the
flit slots the loss cost against the bound R + T (round trip and NAK timeout in slots, plus 16),
with one more round trip where that passes the 1,000-cycle ack timeout, because the ack timer then
goes back once more. The cost is the window's slots without a new payload flit, less those of the
same window before the loss, and R is the partner's own round trip sample.

The error tests print the response time after containment and port 1's rate relative to before
the error in the same form, and a miss fails those tests too.

The ``round_trip`` tests run 512-byte posted writes both ways on both ports over clean channels for
8,000 cycles and read ROUND_TRIP under traffic and after the drain. The value must not fall within
one stay in L0 and must lie between the channel's round trip (the two directions' latencies, four
cycles a flit) plus one flit time, and the channel's round trip plus 22 cycles. The 22 cycles are 6
from the slot start to the first PIPE beat (the latency of a header-only TLP in "Flit format and
link layer encoding", section Latency, which is accepted before that slot starts), 4 until the
channel takes the flit with its last beat, 3 for the partner's next flit, 3 more beats to the last
one of that flit, which carries the ack, 4 from that beat to its burst (same section), 1 from
capture to the ack check ("Replay", section Transmit pipeline) and 1 for a count that includes both
ends. A monitor on PIPE checks the testbench's part of this, 7 to 10 cycles beyond the channel from
a payload flit's first beat to the last beat of the partner flit that acks it. After the first
window the partner forces a recovery with the design-to-partner latency cut to 4 flits, so at the
100-flit round trip a value kept from before the recovery lies above the new bound.

The ``lane_latency_x4`` and ``lane_latency_x2`` tests repeat ``perf_latency`` with MAX_WIDTH x4
or x2 on both ports, in both builds, and take the same two figures against the bounds of "Link
training and recovery", section Latency and width change time. A monitor rebuilds every flit from
the PIPE pins by the byte mapping of section Flit bytes on the lanes of that chapter, and takes the
active group from the lanes that carry no LT0. Each sample starts one cycle later than the one
before, and each port gets as many samples as a flit has cycles, so the host writes meet every
phase of the slot.

The ``lane_change_`` and ``lane_repair_time_`` tests run the traffic of the lane tests and time one
width change or repair of port 0 against the bound of the same section, at STABLE_BLOCKS 16. The
time ends at the later of the port's first payload or NOP flit at the new width on its pins and
the partner model's entry to L0 at that width. A change starts in the cycle the lanes fail. The
seed draws a wait of up to 64 cycles before the loss and up to a microsecond before the heal, which
moves them across the phases of flits, blocks, slots and the microsecond tick. The
due point of a repair and the mark of a lane lie inside the design, so their time starts at the
first LT1 on the port's pins or the partner's entry to its lane test, whichever comes first, and
neither comes before the event. A second figure runs from the heal to the same end, against the heal bound with the
PHY model's lock time of 16 cycles and REPAIR_TIME of 10 us.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Test
     - Stimulus
     - Figures (bound in cycles)
   * - ``lane_latency_x4``, ``lane_latency_x2``
     - 64-byte host writes and 4-byte partner writes on an idle link, one at a time on each port
     - ``lane_tx_write_latency_x4`` (52), ``_x2`` (60), ``lane_rx_write_latency_x4`` and ``_x2``
       (40)
   * - ``lane_change_x8_x4_port_rt8``, ``_rt100``
     - port receive lane 5 lost at x8
     - ``lane_change_x8_x4_port_rt8`` (576), ``_rt100`` (1,496)
   * - ``lane_change_x8_x4_partner_rt8``, ``_rt100``
     - partner receive lane 2 lost at x8
     - ``lane_change_x8_x4_partner_rt8`` (576), ``_rt100`` (1,496)
   * - ``lane_change_x8_x2_rt8``, ``_rt100``
     - port receive lane 1 and partner receive lane 6 lost together at x8
     - ``lane_change_x8_x2_rt8`` (784), ``_rt100`` (1,704)
   * - ``lane_change_x4_x2_rt8``, ``_rt100``
     - port receive lane 5 lost, then at x4 partner receive lane 0
     - ``lane_change_x4_x2_rt8`` (788), ``_rt100`` (1,708)
   * - ``lane_change_x8_x4_mark_rt8``, ``_rt100``
     - port receive lane 3 keeps lock with a bit error rate of 1e-3, LANE_ERROR.LIMIT 20, so the
       lane is marked bad (BAD_LANES is checked)
     - ``lane_change_x8_x4_mark_rt8`` (572), ``_rt100`` (1,492)
   * - ``lane_repair_time_x4_x8_rt8``, ``_rt100``
     - lane 5 of ``lane_change_x8_x4_port`` healed at x4
     - ``lane_repair_time_x4_x8_rt8`` (472), ``_rt100`` (1,392), ``lane_repair_heal_x4_x8_rt8``
       (4,960), ``_rt100`` (6,064)
   * - ``lane_repair_time_x2_x8_rt8``, ``_rt100``
     - both lanes of ``lane_change_x8_x2`` healed at x2
     - ``lane_repair_time_x2_x8_rt8`` (480), ``_rt100`` (1,400), ``lane_repair_heal_x2_x8_rt8``
       (4,968), ``_rt100`` (6,072)
   * - ``lane_repair_time_x2_x4_rt8``, ``_rt100``
     - port receive lane 1 of ``lane_change_x8_x2`` healed at x2, partner receive lane 6 still lost
     - ``lane_repair_time_x2_x4_rt8`` (584), ``_rt100`` (1,504), ``lane_repair_heal_x2_x4_rt8``
       (5,072), ``_rt100`` (6,176)

Every change and repair test also checks LANE_STATUS, OLD_WIDTH and the width changes counted as
the other lane tests do, and each repair test checks that the link returned no earlier than
REPAIR_TIME after the heal, with two recoveries in all.

On their listed seeds and on 67000 to 67002 (``make regress ONLY='^lane_(latency|change|repair_time)'
SEEDS=3 SEED_BASE=67000``) every figure stayed within its bound. The latency figures are the worst
sample over both ports and are the same in both builds.

.. list-table:: Lane timing figures in cycles
   :header-rows: 1
   :widths: 46 27 27

   * - Figure
     - Measured
     - Bound
   * - ``lane_tx_write_latency_x4``, ``_x2``
     - 30, 38
     - 52, 60
   * - ``lane_rx_write_latency_x4``, ``_x2``
     - 16, 16
     - 40, 40
   * - ``lane_change_x8_x4_port_rt8``, ``_rt100``
     - 488 to 490, 1,405 to 1,407
     - 576, 1,496
   * - ``lane_change_x8_x4_partner_rt8``, ``_rt100``
     - 504 to 507, 1,424 to 1,427
     - 576, 1,496
   * - ``lane_change_x8_x2_rt8``, ``_rt100``
     - 676 to 678, 1,411 to 1,414
     - 784, 1,704
   * - ``lane_change_x4_x2_rt8``, ``_rt100``
     - 696 to 701, 1,616 to 1,619
     - 788, 1,708
   * - ``lane_change_x8_x4_mark_rt8``, ``_rt100``
     - 468, 1,385
     - 572, 1,492
   * - ``lane_repair_time_x4_x8_rt8``, ``_rt100``
     - 393 to 397, 1,121 to 1,193
     - 472, 1,392
   * - ``lane_repair_time_x2_x8_rt8``, ``_rt100``
     - 397 to 405, 1,201 to 1,321
     - 480, 1,400
   * - ``lane_repair_time_x2_x4_rt8``, ``_rt100``
     - 501 to 513, 1,225 to 1,297
     - 584, 1,504
   * - ``lane_repair_heal_x4_x8_rt8``, ``_rt100``
     - 4,467 to 4,469, 5,343 to 5,451
     - 4,960, 6,064
   * - ``lane_repair_heal_x2_x8_rt8``, ``_rt100``
     - 4,445 to 4,453, 5,249 to 5,371
     - 4,968, 6,072
   * - ``lane_repair_heal_x2_x4_rt8``, ``_rt100``
     - 4,573 to 4,587, 5,439 to 5,555
     - 5,072, 6,176

The port sent its first LT1 of a repair 4,093 to 4,363 cycles after the heal, where the lock, its
own view and REPAIR_TIME take 4,052. The rest lies within the microsecond that the heal bound
allows for the timer's tick and the first step of the repair.

The ``perf_stalled_reads`` tests add use case 3's reads to the writes of the ``perf_writes`` and
``perf_host_writes`` tests. Partner writes run on both ports and host writes on one port at a
time, and each window of 26,000 cycles opens once a burst of 32 reads per port holds every tag.
Each read is 964 bytes starting 4 bytes below a 128-byte boundary, with MAX_READ_REQUEST at 128
bytes, so the burst uses the port's 32 read slots and 512 R beats and splits into 288 MRds for 256
tags. The partner answers each MRd after a latency drawn uniformly from 0 to 1,600 cycles. Tags in
use are counted from the partner's side. Because requests return to the host bridge in grant
order, a request holds its tag at least from its arrival at the partner until its own final
completion and every older one have been sent and have crossed the channel. Each window must reach
256 on both ports and have cycles in which all 256 are in use while an accepted read still has an
MRd that has not reached the partner. The tests print that share of the window and the read load,
which is about 0.5 reads per microsecond, with MRd headers under 0.3% of the host-to-link rate and
completions about 2% of the link-to-host rate. While its host writes run, a port sends one MRd per
MWr as the arbiter rotates between classes, which is too slow to fill the tags within the
partner's latency. The writing port's host writes therefore pause until both ports hold every tag
and resume as the window opens. With ``+fill_under_writes`` they keep running and the reads
alternate on AR, and the writing port then holds at most about 215 tags. At the 100-flit round trip
the partner advertises 255 non-posted headers, because 32 a round trip cannot keep up with the tags
coming back.

The two ``perf_stalled_reads_latency`` tests take host and partner write samples on both ports
only while all 256 tags are in use and MRds wait, with partner latency from 1,000 to 1,600 cycles
so that this state lasts long enough. In the ``_np_blocked`` test the partner also returns no
non-posted credit after its 256th MRd of the burst, so the port has none left, while posted
credit keeps coming back. A sample counts only when the state held on its port throughout, and
eight must count on each port. These tests find the flit that carries each write by delineating
the TLPs on both PIPE directions.

Every payload share test also prints where the flit slots of its window went, for each port and
each direction (``tx`` from the design to the partner, ``rx`` from the partner to the design):

.. code-block:: text

   SLOTS figure direction window N new N selective N go_back N unowed N nop_window_full N
         nop_blocked N nop_filling N nop_idle N no_flit N
   EVENTS figure direction uncorrectable N lost_naks N lost_resends N go_backs N go_back_naks N
          recoveries N

A monitor reads both PIPE directions of the port, decodes the link control of every flit with the
reference codec and takes from the channel model which flits it made uncorrectable. Each
direction's window opens at the first flit boundary after the share window opens and lasts as many
cycles. Every cycle of it is counted once, as a beat of a flit of one cause or as a cycle without
a flit, and the test fails unless the causes add up to the window. A slot is four cycles, so a
count can end in .25, .50 or .75 only where the wire has gaps.

.. list-table::
   :header-rows: 1
   :widths: 18 41 41

   * - Cause
     - ``tx``
     - ``rx``
   * - ``new``
     - payload flit with the next new sequence
     - the partner's new payload flit
   * - ``selective``
     - resend owed by a first selective NAK
     - the partner's resend of a requested slot
   * - ``go_back``
     - resend owed by a go-back
     - the partner's resend from its resend pointer
   * - ``unowed``
     - resend that no NAK, go-back, recovery or ack timer owes, which is a fault
     - never
   * - ``nop_window_full``
     - NOP with 128 flits unacked
     - NOP with the partner's window full
   * - ``nop_blocked``
     - NOP with a host W beat offered and not taken in one of the four cycles before it
     - NOP with a TLP queued at the partner that the design's credits do not admit
   * - ``nop_filling``
     - NOP with host W beats taken and none refused in those four cycles
     - never
   * - ``nop_idle``
     - NOP with no host W beat offered in those four cycles
     - NOP with nothing queued at the partner
   * - ``no_flit``
     - training flits (training and recovery) and cycles without a flit
     - the same

The host W channel is shared, so in the tests with both ports busy a W beat may be meant for
the other port. In the ``tx`` direction the causes come from the wires alone. The monitor keeps
A, S and the NAKed flags of the design's transmitter by the rules of "Replay", section
Transmitter, from the acks and NAKs of the partner flits that reached the design intact, and
counts the resends each flit is owed: one for a first selective NAK or a repeat NAK taken as
one, one for every go-back from a NAK, from the end of a recovery, or from the ack timer (a
resend of A after 1,000 cycles without ack progress). Because the transmitter acts on a NAK some cycles after its last beat, new flits
that leave up to 16 cycles after a go-back NAK are owed to it, a request resend up to 12 cycles
after the go-back that clears its request still counts as selective, and what a flit is owed is
dropped only 32 cycles after its ack. In the ``rx`` direction the partner model records why it
sent each flit.

The events count over the same window, each against the direction of the flits it concerns:
``uncorrectable`` flits of that direction, ``lost_resends`` among them, ``lost_naks`` (flits of
the other direction made uncorrectable while they carried a NAK for this one), ``go_backs`` of
its transmitter (in ``rx`` the partner's own count), the go-back-N NAKs its receiver put on the
wire intact (``go_back_naks``), and ``recoveries`` (runs of training flits after payload or NOP
flits on this wire). The monitor also prints a line for every ``unowed`` resend and for a
recovery of the design that neither a run of RECOVERY_RUN (8) uncorrectable partner flits nor a
TS1 of the partner comes before. The plusarg ``+slot_trace`` prints every flit and go-back of the
windows, and ``dv/scripts/slot_table.py`` collects the share, slot and event figures of a set of
logs into one table.

Payload share at x4 and x2
~~~~~~~~~~~~~~~~~~~~~~~~~~

A flit takes 8 cycles at x4 and 16 at x2, so at width w the share is taken of the narrowed raw
rate, 64 bytes a cycle times w/8 (32 bytes at x4 and 16 at x2). The targets are those of x8, 85%
without errors and 84% with one flit in 100 uncorrectable. The flit format does not change with
the width, so the ceiling stays at 89.4%.

The ``lane_perf_writes`` tests set MAX_WIDTH, the partner's cap and lost lanes on both ports
before training from detect, and wait until each port and its partner are in L0 at the width and
group that the testbench's width rule gives. A lost lane is an idle lane of the channel model,
either toward the port (a receive lane of the port) or toward the partner. The traffic is then
that of ``perf_writes``, 512-byte posted writes both ways on both ports, with the same warm-up and
window. All four shares (both directions of both ports) are taken in one window. At x4 the two
ports together need 54.4 bytes a cycle of the host slave's W channel, which carries 64, so unlike
x8 the transmit share is not bound by the shared channel. The test fails if ERROR_COUNT16 or the
partner's count of width changes moves during the window, or if LANE_STATUS or the partner shows
another width or group at its end. It prints the recoveries and partner lane tests of the window.

The round trip counts x8 flit times of four cycles at every width, as the channel model does, so
the 8-flit round trip is the board's 32-cycle channel and the 100-flit round trip is 400 cycles.
Each port has its own set-up, which covers both x4 groups and every x2 group across the set.

.. list-table::
   :header-rows: 1
   :widths: 26 8 10 24 24 8

   * - Test
     - Width
     - Round trip
     - Port 0
     - Port 1
     - Builds
   * - ``lane_perf_writes_x4_rt8``
     - x4
     - 8
     - MAX_WIDTH 4, group 0
     - lane 2 lost toward the port, group 1
     - both
   * - ``lane_perf_writes_x4_rt100``
     - x4
     - 100
     - partner cap 4, group 0
     - lane 1 lost toward the partner, group 1
     - both
   * - ``lane_perf_writes_x4_rt8_noisy``
     - x4
     - 8, noisy
     - lane 6 lost toward the port, group 0
     - lane 3 lost toward the partner, group 1
     - default
   * - ``lane_perf_writes_x2_rt8``
     - x2
     - 8
     - MAX_WIDTH 2, group 0
     - lane 0 lost toward the port and lane 5 toward the partner, group 1
     - both
   * - ``lane_perf_writes_x2_rt100``
     - x2
     - 100
     - partner cap 2, lane 1 lost toward the port and lane 2 toward the partner, group 2
     - lanes 1 and 5 lost toward the port and lane 3 toward the partner, group 3
     - both

The noisy test runs in the default build only. The channel's noisy mode makes 5% of the flits
correctable, and without FEC in the lite build these become uncorrectable, which is about six
times the error rate of use case 1.

The slot monitor frames flits as at x8, so these tests print no SLOTS or EVENTS lines. Instead
each port gets three lines over the same window. The ``tx`` lines give the flits the design sent,
how many of them the channel made uncorrectable, the new payload flits the partner took, the
partner's selective and go-back-N NAKs and NAK timer expiries, and the design's NOP flits with the
host W beats of that port's writes taken and refused. The ``rx`` line gives the partner's flits,
the uncorrectable ones and the partner's resends and go-backs. The host W channel carries the
beats in AW order, so the testbench follows the AW addresses to tell which port a W beat belongs
to. A port whose writes wait behind another port's stalled write sends NOPs, which shows as NOP
flits with few NAKs.

``lane_perf_writes_x4_rt8_noisy`` is listed as a known issue on seed 66001, where port 1 reaches
83.8% host to link. Its window had 33 uncorrectable flits toward the partner and three go-backs
from a full hold buffer, because a lost resend costs a go-back (Replay, section Receiver), and the
32-flit hold buffer makes that cost the same number of flit slots at every width. Port 0 sent 92
NOPs in the same window while its writes waited behind port 1's on the host W channel.

Long use case 1 run
-------------------

``uc1_long`` is the acceptance run of use case 1, on both ports in each build. The traffic mixes
host writes (30% with sparse strobes), host reads, configuration reads and writes, DMA writes with
5% MSIs, and DMA reads, with RO and IDO each on a quarter of the DMA requests, backpressure on every
AXI channel and gaps in the received PIPE data. Both directions of both channels are noisy: 0.8%
of the flits get 4 to 16 bad bytes, 0.05% start a burst of 2 to 4 bad flits, and in the default
build 5% get a correctable error of 1 to 3 bytes. The lite build has no FEC, so there the
correctable errors are left out to keep the rate near one flit in 100.

The run goes in epochs of 20,000 cycles of traffic. Each epoch drains, waits until every MWr has
reached the partner, and runs the full scoreboard and the replay wire checks. The logs of the
models are then cleared and the next epoch starts, because the end-of-test checks grow with the
square of the traffic they look at. The run ends once each port has sent and received at least
100,000 new payload flits, counted by the partner without resends, and fails if that takes more
than 400 epochs. Addresses fall in 64 pages of each region, which keeps the model memories small
and makes DMA reads meet earlier writes often. ``+flits=N`` sets a smaller goal for a quick run.

Coverage
--------

``make coverage`` runs in CI. It builds the testbench once per configuration under Verilator, with
line and branch coverage and the covergroups: the default and lite top levels and each unit
testbench that has a run to make. It then runs every run of ``dv/tests/list.txt`` that is neither
listed as a known issue nor marked ``no-coverage``, one run per core, and merges the coverage data
of the runs that pass. The figures are those of the runs it made. The marks were set by ``make
coverage-choose`` from the data of ``make coverage COVERAGE_ALL=1``, which runs every listed run. It
keeps the tests that the cover points without a bin name, then adds runs, cheapest for what they add
with their build, until every line, branch and bin that the whole list hits is hit by a kept run,
and every bin that a cover point of the table above names by two kept runs where two runs hit it. A
second run of any other point would add nothing to the figures, and the two for a named bin keep a
small change to one test from failing the target. On the release RTL with its lane tests, 73 of the
319 runs gave exactly the figures of all 319, and the lite builds of the replay and lane testbenches
are no longer built. A new run is not marked, so it joins the coverage runs until the marks are
chosen again. The bifurcation bins and the bins of the lock step limit and error 16 came after the
last choice, and the marks were not chosen again for them, because that takes a coverage run of
every listed run. Each of these bins is hit by a run that was already kept, as the cover point table
names them. The lite run of ``bif_mode_refused`` was kept as well, so that two runs reach the
refusal bins (7 s under Verilator). Only one kept run is built to reach each of the four mismatch
bins, where the rule above keeps two, because the lite runs of those tests are marked
``no-coverage``. Until the marks are chosen again, a change to one of those four tests can fail the
target. The runs from a random start state use the default build with Verilator's random initial
values, which fill every variable left without a value, the testbench's as well as the design's.
Verilator seeds its random generator in its own way, so a seed gives different stimulus there than
in ``make test``. A run that fails, or that reaches the wall-clock limit of ``COVERAGE_TIMEOUT``
(900 s), fails the target. Each known issue is skipped and named in the summary. Three tests reach
cover points that no other test reaches. ``coverage_lock_step_limit`` is described with the lane
bins (section Cover points). ``coverage_idle_resets`` applies each reset of the interface chapter
with no request in flight, then an access in the first cycle after it and traffic under the
scoreboard. ``coverage_status_errors`` has the partner answer a host read with UR, which must end
with SLVERR, and sends a partner write above the DMA window, which must not reach AXI. Both errors
are logged, the port is not contained, and a later host read gets OKAY.

The target fails below 90% of the RTL's lines or below 90% of its branches. It also fails on any
cover point of the table above that was missed. A cover point is hit when every bin it names was
hit in the merged data. A coverpoint or cross named without a bin stands for all of its bins. A
cover point without a bin is hit when every test it names passed. A bin may be waived in
``dv/coverage/exclusions.txt`` with its reason on the same line, and so may a range of RTL lines.
The covergroup bins are read from the coverage data, because Verilator's ``get_coverage()``
returns 0. The error bins count an error when software reads its ERROR_STATUS bit set or its
ERROR_COUNT above zero, because the correctable errors are masked out of ERROR_STATUS by default.

Verilator counts statements and decisions, not every line. A line point is a block of statements
in an ``always``, ``initial``, function or task, and each arm of a ``case`` is one. A branch point
is each arm of an ``if`` and each arm of a conditional operator, in procedural code or in a
continuous assignment. These are not counted:

* a continuous assignment without a conditional operator, and a net declaration with an assigned
  value
* a conditional operator that Verilator folds into the logic around it (we have seen this inside a
  concatenation)
* module instances and generate constructs, so a file of only instances and plain continuous
  assignments has no points at all and is named as such in the summary
* the terms of a condition, toggles and state machine transitions, which are not measured
* assertions

The summary in ``build/coverage/summary.txt`` gives the line and branch figures of each RTL file
and of the whole RTL, every covergroup bin hit or missed, and each cover point of the table above
as hit, missed or waived. ``make coverage`` builds the two top levels first, each with every core,
and then keeps one task per core busy: each unit testbench's build with its runs first, because
these take longest, and then the top-level runs in the order of the list. ``make coverage
ONLY=REGEX`` runs a subset, which then fails on whatever the subset does not reach.
``make verilator-seeds ONLY=REGEX SEEDS=N SEED_BASE=B`` builds the default top level the same
way and runs the chosen tests on the seeds that ``make regress`` would pick, outside CI.

The last full run of ``make coverage`` was the coverage step of ``make ci`` on a clean clone of
the release, with eight jobs on a machine that ran a seed sweep beside it. It built both top
levels and the nine unit testbenches (the replay testbench in both builds), ran the 233 listed runs
that were not known issues, and took 1,328 s of wall clock. The use case 1
cover point misses its two MSI bins with RO and IDO, which no CI test sends and which are waived in
``dv/coverage/exclusions.txt``. Its figures over the 233 passing runs:

.. list-table:: Coverage, ``make coverage``
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - Result
     - Target
   * - RTL lines
     - 3,420 of 3,462 (98.8%)
     - 90%
   * - RTL branches
     - 1,891 of 1,916 (98.7%)
     - 90%
   * - Test plan cover points
     - 33 hit by their bins, 11 without a bin whose tests passed, 1 with two bins waived
     - all
   * - Covergroup bins
     - 168 of 177 hit
     - reported only
   * - Wall clock, eight jobs, beside a seed sweep
     - 1,328 s
     - 15 minutes on 8 cores

The replay stall bin of ``error_cg`` is missed because no test reads ERROR_COUNT15 after an ack
timeout.

The bifurcation bins and the bins of the lock step limit and error 16 were measured on a subset,
with the coverage script on a list of the default build's runs of the tests that their cover
points name: ``coverage_lock_step_limit``, ``bif_lane_loss``, ``bif_uc1_short``,
``bif_mode_change``, ``bif_mode_refused``, the four mismatch tests and the two soft reset tests.
All 11 runs passed, and every bin of ``bif_cg``, ``lane_cg.trigger.lock_step_limit`` and
``error_cg.error_bit.width_change`` was hit, so each of the 12 new cover points was hit. The lite
runs of ``coverage_lock_step_limit`` and ``bif_mode_refused`` passed too, and hit the lock step
bin and the three refusal bins. The other cover points were missed, as a subset misses them. A
full ``make coverage`` has not been run with these bins.

Proofs
------

``make formal`` proves the properties below at small sizes and runs the same checkers, bound at
full size, in the simulator. The sizes, contracts and rules of each proof are in
``formal/README.rst``.

.. list-table::
   :header-rows: 1
   :widths: 30 30 20 20

   * - Property
     - Units
     - Depth
     - Result
   * - Replay sequence, ack and NAK rules, replay and hold slots conserved
     - replay transmitter and receiver, both builds
     - unbounded
     - proved
   * - A queued selective NAK is resent within 22 free cycles, the ack timer fires within its period
     - replay transmitter, both builds
     - unbounded
     - proved
   * - After the ack timer fires, A is resent within 18 free cycles
     - replay transmitter, both builds
     - 36 cycles
     - no counterexample
   * - Header and data credits of the posted and non-posted class in exactly one place: advertised and unused, freed and unadvertised, or held in the receive checker and queues, with the initial data credit of the Flow control chapter (the posted buffer less 48 bytes a header)
     - receive checker, ordering queues, credit manager
     - unbounded (k-induction, depth 3)
     - proved
   * - TLP starts and ends conserved through the receive checker, every payload end on its header's route, given a well-formed unpacker stream
     - receive checker, ordering queues
     - unbounded
     - proved
   * - Every tag in exactly one of free list, outstanding and quarantine, no tag granted twice, 8 tags
     - tag tracker
     - 22 cycles
     - no counterexample
   * - Non-posted requests and completions pass earlier posted writes only as the ordering table allows, a posted write waits for at most one pick of each other class
     - transmit queues and arbiter
     - 11 cycles
     - no counterexample
   * - The width decision picks only lanes in both frozen masks within both caps, the widest usable group and the lowest among equals, and no width exactly when no group is usable
     - width decision function of the lane unit
     - every input (combinational)
     - proved
   * - The transmit gearbox followed by the receive gearbox returns every beat unchanged and in order, none lost or added, at every width and group
     - lane transmitter and receiver, wired lane to lane
     - 22 cycles
     - no counterexample

The checkers run in the replay, tag tracker and arbiter unit testbenches and, in ``make test``, in
the top-level runs marked ``checkers``: ``host_read`` (seed 5), ``dma_read`` (17), ``dma_write``
(4), ``err_malformed`` (41), ``err_link_down`` (48) and ``err_cpl_timeout`` (47), all passing. The width checker runs in the
lane unit testbench and the gearbox checker in its own harness under 200,000 random cycles. The ack timer bound first
failed when the timer expired in the cycle that a go-back NAK of a later sequence was taken, and
the transmitter went back from that sequence. It now goes back from A, and the bounded run passes.
The unpacker's own stream (each payload header followed by one run of beats of its
length) is checked in the simulator only.

What is not covered
-------------------

The top-level tests do not yet cover narrow multi-beat host bursts, the admission timeout racing
a freed slot, containment in the cycle a tag would be granted, an error during the release reset,
the turns of R and B between a port and the bridge's own answers (the testbench cannot see when
such an answer becomes free to leave). Posted writes passing non-posted requests that wait for
credit are covered by ``perf_stalled_reads_latency_np_blocked``. A completion in the cycle after
its timeout is covered by the tag tracker's unit testbench only, and link down in the middle of a
multi-completion read by ``replay_link_down_multi_cpl``.

Results
-------

The last run of ``make ci`` on a clean clone, as CI runs it, passed every listed test, unit and
top level, in both builds and from a random start state (319 passed, the nine listed known
issues failing as listed). The figures below come from the performance, error and review
containment tests on their listed seeds and, for the tests that pass, two to four more, on the
revision before the release. The README's results table gives the figures of the release, over the
listed seeds and its seed sweep. Each test alone runs as ``make test ONLY=NAME``.

.. list-table:: Measured figures
   :header-rows: 1
   :widths: 40 20 20 20

   * - Figure
     - Port 0
     - Port 1
     - Target
   * - Receive payload share, 8 and 100 flits of round trip, both ports busy
     - 89.3 to 89.4%
     - 89.3 to 89.4%
     - 85%
   * - Transmit payload share, 8 and 100 flits, both ports busy (known issue)
     - 49.6 to 49.7%
     - 49.5 to 49.7%
     - 85%
   * - Transmit payload share, 8 and 100 flits, one port at a time
     - 89.2%
     - 89.1 to 89.2%
     - 85%
   * - Receive payload share, 8 flits, one flit in 100 uncorrectable (listed seeds and 37000 to
       37019)
     - 87.0 to 88.8%
     - 87.0 to 88.8%
     - 84%
   * - Transmit payload share, 8 flits, one flit in 100 uncorrectable, both ports busy (known
       issue)
     - 49.5%
     - 49.7%
     - 84%
   * - Transmit payload share, 8 flits, one flit in 100 uncorrectable, one port at a time (listed
       seeds and 37000 to 37019)
     - 84.8 to 88.5%
     - 84.0 to 88.7%
     - 84%
   * - Receive payload share, 100 flits, one flit in 100 uncorrectable (known issue)
     - 43.3%
     - 36.7%
     - 84%
   * - Transmit payload share, 100 flits, one flit in 100 uncorrectable, both ports busy (known
       issue)
     - 30.4%
     - 32.2%
     - 84%
   * - Transmit payload share, 100 flits, one flit in 100 uncorrectable, one port at a time
       (known issue)
     - 38.7 to 44.0%
     - 33.2 to 43.6%
     - 84%
   * - Host write, AXI accept to first PIPE beat (worst of 8)
     - 21 cycles
     - 21 cycles
     - 48 cycles
   * - Partner write, last PIPE beat to AXI AW (worst of 8)
     - 14 cycles
     - 14 cycles
     - 40 cycles
   * - Transmit payload share, one port at a time, while reads hold all 256 tags of both ports, 8
       and 100 flits (seeds 81, 82 and 34000 to 34004)
     - 88.5 to 89.2%
     - 88.5 to 89.2%
     - 85%
   * - Receive payload share, both ports, while reads hold all 256 tags, 8 and 100 flits
     - 88.0%
     - 88.0%
     - 85%
   * - Transmit and receive payload share, 8 flits, one flit in 100 uncorrectable, while reads hold
       all 256 tags (seeds 83 and 34003)
     - 87.5 to 87.8% and 86.4 to 87.3%
     - 87.1 to 88.3% and 85.4 to 87.1%
     - 84%
   * - Share of the window in which all 256 tags are in use and MRds wait for one
     - 2.9 to 8.4%
     - 2.9 to 8.4%
     - above 0
   * - Host write, AXI accept to first PIPE beat, all 256 tags in use and MRds waiting, with and
       without the partner's NP credit used up (worst of 8 to 11 samples per port)
     - 23 cycles
     - 23 cycles
     - 48 cycles
   * - Partner write, last PIPE beat to AXI AW, in the same state
     - 14 to 18 cycles
     - 14 to 18 cycles
     - 40 cycles
   * - Last host response after containment (worst over the error and review containment tests)
     - 485 cycles
     -
     - 2,000 cycles
   * - Healthy port rate from the containment and from the release, relative to before (lowest
       over the listed seeds of the error tests, and of the review containment tests)
     -
     - 98.9% and 99.3%, 96.7%
     - 95%
   * - Last host response after containment with 32 reads and 512 beats outstanding
     - 917 to 994 cycles
     -
     - 2,000 cycles
   * - Go-back-N fall-backs in the host read stream, one flit in 100 lost (hold buffer full)
     - 0 (0)
     - 0 (0)
     - 0 hold buffer
   * - Completion flood events for 944 completions in one burst
     - 3
     -
     - 1 to 4
   * - Release held after containment with a 3,000 to 4,000-cycle memory
     - 3,834 to 3,942 cycles
     -
     - until quiesced

The transmit share is bounded near 50% because both ports share the host slave's one W channel,
the limit recorded in the design review. At 100 flits with errors the 32-flit hold buffer overruns,
also as the design review expects. With one port busy the ordering queues hand
each header over with the final beat of the TLP before it, and the arbiter's two-entry output queue
picks the next TLP while the packer still holds the last, so the transmit share is 89.1 to 89.2%
without errors. The arbiter unit test's ``back_to_back`` case checks that twelve queued 512-byte
writes leave in 96 cycles, and its ``short_back_to_back`` case that 128-byte writes leave one beat
a cycle.

The slot breakdown of the two noisy 8-flit tests on seeds 35000 to 35019 shows where the share
goes (``make regress ONLY='^(perf_host_writes_rt8_noisy|perf_writes_rt8_noisy)$' SEEDS=20
SEED_BASE=35000`` and ``make verilator-seeds`` with the same arguments, each port's window in
``dv/tests/cases/noisy_share_seeds.txt``). Per window of 5,000 slots, averaged over the 40
windows of each test in the simulator:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Slots
     - Host to link, one port
     - Link to host, both ports
   * - Selective resends
     - 44.1
     - 44.5
   * - Go-back resends
     - 29.0
     - 55.4
   * - NOPs
     - 41.6
     - 2.1 (partner window full)
   * - Training in recovery
     - 31.2
     - 31.6
   * - Share, lowest to highest
     - 83.3 to 87.5%
     - 84.9 to 88.6%

No resend was unowed in the 160 port windows of both sweeps, and every recovery of the design
followed a run of four uncorrectable flits. A go-back after a lost resend or a lost NAK costs about
43 slots, as the Replay chapter expects, and a recovery about 37 slots of training. Link to host,
every recovery also makes the partner go back from A, because the design drops the payload flits
that arrive in recovery. A lost go-back NAK, or a lost resend of E in go-back-N, leaves the port
waiting for its NAK timer, and the partner sends up to a full window of 128 flits and then NOPs,
about 200 slots in all (seed 35014 port 1 in the simulator, seed 35019 port 1 under Verilator). The
one-port host-to-link windows send 21 to 57 NOPs each although the host offers a W beat in every
cycle, about half of them in cycles in which the port refuses W. The error-free
``perf_host_writes_rt8`` (seed 70) sends 44 and 50 of them. The misses of 84% in these runs were
port 1 of ``perf_host_writes_rt8_noisy`` seed 35019 in the simulator (83.3%) and port 1 of
``perf_writes_rt8_noisy`` seed 35019 under Verilator (83.0%).

These runs came before the transmit changes of this revision. With the two-entry output queue,
RECOVERY_RUN at 8 and the repeat NAK at 32 cycles, the same tests on seeds 37000 to 37019 give
84.0 to 88.7% host to link and 87.0 to 88.8% link to host in the simulator, and 86.2 to 88.6% and
86.9 to 88.9% under Verilator, with no recovery in any window. Per window of 5,000 slots the host
to link side now spends 45.2 slots on selective resends, 30.1 on go-back resends and 3.3 on NOPs,
and the link to host side 47.1 and 10.9. Over the 80 windows 35 NAKs and 44 resends were lost, and
37 go-backs followed. Seed 35019 of both tests passes in the simulator. That sweep ran before the
slot monitor took repeat NAKs by the transmitter's rule, so 17 resends that followed a lost NAK
were counted as owed by nothing. Each was a repeat taken as a first NAK, and the monitor now
counts such a resend as selective (checked on seeds 37000 and 37001).

With random traffic on both ports, two error-free windows of 12,000 cycles of port 1 differed by up
to 8.7%, about as much as the 5% the rate check allows, so every containment test gives port 1 the
steady load. With port 0's random host requests beside it, ``+spread_window`` still found the second
window at 95.4 to 116.6% of the first (five error tests on seeds 9101 to 9103), because port 0's
random writes took a varying share of the shared W channel. With port 0 paced, the second lies at
99.4 to 100.9% of the first over every error test with a rate check on seeds 9101 to 9110 (100 runs,
``make regress ONLY='^err_' REGRESS_BUILDS='^default$' SEEDS=10 SEED_BASE=9101`` with
``+spread_window`` added to ``SIM_RUN``), and at 99.5 to 100.8% for the three error tests of the
lite build on the same seeds (30 runs, ``REGRESS_BUILDS='^lite$'``). In the same runs port 1 kept
98.6 to 100.8% of its rate from the containment and 99.1 to 100.8% from the release. In
``review_contain_full_read_budget``, where port 0 carries nothing but its stuck reads, two such
windows differ by at most 2.7%.

The four runs of ``uc1_long`` (seeds 101 and 102 in the default build, 103 and 104 in the lite
build) passed. Each reached 100,013 to 101,792 new payload flits from the partner and 105,716 to
120,027 to the partner per port in 33 or 34 epochs (695,000 to 721,000 cycles), with 1,552 to
1,744 uncorrectable flits per channel direction, and took 210 to 237 s.

The four runs of ``uc1_long_lanes`` (seeds 711 and 712 in the default build, 713 and 714 in the
lite build) passed, each with four width changes a port (x8 to x4, back to x8, to x2 and back to
x8). They reached 101,277 to 112,319 payload flits per port and direction in 42 to 45 epochs
(884,000 to 946,000 cycles) and took 200 to 261 s. The payload shares, latencies and width change
times at x4 and x2 are given with their tests in section Measurements.
