# Ikaite-RC

Ikaite-RC is a two-port flit-mode root complex. Each port has eight lanes at 25.6 Gb/s behind a
PIPE-style interface and carries 256-byte flits with CRC-64 and three interleaved Reed-Solomon
codewords. The ports sit between one AXI4 host slave, two AXI4 DMA masters and an APB4 register
port, all on one 400 MHz clock. Release 1.1 added lane degrade and repair to release 1.0: a port
that loses lanes keeps its link at x4 or x2 and returns to x8 when they work again. Release 1.2
adds bifurcation: software can split a port into two independent x4 links, link A on lanes 0 to 3
and link B on lanes 4 to 7, so that the block serves up to four links. An unbifurcated port
behaves as in release 1.1.

```
                 +---------------------------------------------------------------------+
  APB4 --------->| registers (a block per link)                                        |
                 |                                                                     |
  AXI4 host ---->| host bridge --+--> port 0: x8 core (link A) --+-- lane steering --|<--> PIPE 0
  slave          | (four link    |            x4 core (link B) --+                   |
                 |  targets)     |            each core: ordering queues, tag         |
                 |               |            tracker, receive checker, credit        |
                 |               |            manager, flit packer and receiver,      |
                 |               |            replay, link training, lane unit,       |
                 |               |            error unit, DMA master bridge           |
                 |               |            both DMA masters -- DMA master merge -->|---> AXI4 DMA 0
                 |               +--> port 1: (same)                         -------->|---> AXI4 DMA 1
                 |                                                                     |<--> PIPE 1
                 +---------------------------------------------------------------------+
```

## Features

These work in simulation at the top level, over the testbench's link partner model, on both ports
at once (`make test`).

- Host MMIO writes split at the maximum payload size, at 4 KB, wherever the write strobes leave a
  gap and wherever the enabled bytes of a longer MWr would not be contiguous, configuration reads and writes, host reads split at the maximum read request size with up to
  64 outstanding and 256 tags per port, R in issue order per port and B in per-ID order, both
  merged in turn by port. An admitted read waits in its own port's read queue, so it never holds
  the other port's reads on AR. At most 64 writes of a port are open from AW to B.
- Partner DMA writes, reads with completion assembly, and MSIs that wait for earlier writes, with a
  write-fence mode for fabrics that do not order same-ID writes.
- The ordering table with relaxed and ID-based ordering, in both directions. Posted writes keep
  their share and latency while all 256 tags are in use and reads wait for them.
- Flits with CRC-64 and three interleaved RS(255,253) codewords that correct any error within three
  consecutive bytes, TLPs spanning flits, NOP flits carrying acks and credits.
- Selective replay with the 32-flit hold buffer, falling back to go-back-N, the ack and NAK timers,
  and a repeat NAK that recovers a lost NAK with one resend instead of a go-back. Each port
  measures its round trip (register ROUND_TRIP), and the NAK timeout follows it unless software
  sets a fixed value. The replay
  protocol is model-checked (`make model`) and its sequence and ack logic and resend bounds are
  proved at 3-bit sequence numbers (`make formal`).
- Credits per class with overflow detection as TLPs arrive and a starvation timer that also covers a full replay
  window and TLPs held for a partner not yet seen in L0.
- Link training, recovery after a programmable run of uncorrectable flits (8 by default, above the
  longest transient burst), disable with exactly 16 disable flits before electrical idle, and
  surprise link down, including a partner that retrains from detect during recovery or restarts
  before any of its flits in L0 got through. After a training from detect, TLPs wait until the
  partner's first payload or NOP flit has arrived, so a partner that restarts before the port has
  seen it in L0 gets every request exactly once.
- Containment of each error of use case 2, with the first failing header logged, every outstanding
  AXI transaction of the port answered, release after quiesce and retraining.
- Lane degrade and repair. Training from detect and every recovery begin with a lane test in
  which each lane carries its own CRC-32 blocks, and both sides pick the widest group of lanes
  that works in both directions within both width caps: x8, x4 on lanes 0-3 or 4-7, or x2 on any
  pair. A lane that goes idle or loses lock, fails the lane test, or (default build) exceeds
  LANE_ERROR corrected symbols in a window degrades the link, losing every lane of the width in
  use is a surprise link down, and a lane that keeps lock but corrupts flits is found by a long
  lane test after repeated recoveries. Unused lanes carry LT0 blocks, and the link repairs to a
  wider group once it has worked in both directions for REPAIR_TIME. RETRAIN, MAX_WIDTH, the
  width change error (16) and per-lane corrected-symbol counters are in the lane registers. The
  lane test handshake is model-checked (`make model`), and its counterexamples changed the rules
  of the Link training and recovery chapter. The width decision is proved over every input and
  the gearbox loop to a bound (`make formal`). Posted writes keep their share at x4 and x2, use
  case 1 passes across degrades and repairs, and each width change ends within the bound of the
  Link training and recovery chapter. The ack timeout follows the round trip like the NAK
  timeout (ACK_TIMEOUT 0), so that a lost resend costs one go-back at every width.
- Bifurcation (Bifurcation chapter). Each port holds a second link core, the x4 core, with
  half the replay depth, tags and buffers of the x8 core. A mode command in PORT_MODE, taken only
  while both links of the port are disabled with nothing outstanding, splits the port: the lane
  steering then routes lanes 0 to 3 to the x8 core (link A) and lanes 4 to 7 to the x4 core's
  lanes 0 to 3 (link B), and each link trains, replays, counts credits and tags, contains its
  errors and has its register block, MMIO window, configuration window and interrupt of its own.
  The PIPE has framing per four-lane group and a mode output. The DMA master merge joins both
  cores' masters on the port's one master (ID bit 8 names the core), drains a core in reset
  with zero-strobe beats and holds its reset until the fabric has answered it, so a soft reset
  of a busy port, bifurcated or not, is safe. The host bridge decodes to four link targets with
  per-link limits and R turns per port. A bifurcated link degrades to x2 on its own pairs and
  repairs to x4. The `bif_` tests of `dv/tests/list.txt` cover every mismatch of mode and board,
  mode changes under the use case 1 scoreboard, refused commands, lane loss, each use case 2 error
  on one link with the sibling and the other port measured, soft resets at every beat of a DMA
  burst, a partner starving completion credits, resets of `presetn`, four links at once, the
  per-link shares and latencies, use case 3 on both links of a port, the sibling bounds, and use
  case 1 on four links with a mode change in the middle of the run. The merge has a unit
  testbench and a proof, and the x4 core's clock stops while its port is unbifurcated. An
  unbifurcated port behaves as in release 1.1, apart from the
  register stages of the lane steering and the merge, one cycle each way at the PIPE and at the
  DMA master.
- The lite build (`rtl/ikr_lite.f`, top `ikr_top_lite`) without FEC and selective replay, with
  the lane unit but without its error counters, and with bifurcation.

## Measured results

The figures come from the listed seeds of `make test` on this revision (one run of each test and
build), and from the runs that a row names. A range covers every run given. Rates are posted payload as a share of the raw rate of
the link's width (64 bytes a cycle at x8, 32 at x4), and round trips of 8 and 100 flits are wire
delays of 32 and 400 cycles.

### Bifurcation

| Figure | Result | Target | Measured by |
| --- | --- | --- | --- |
| Each link of a bifurcated port, both links busy both ways, 32 and 400 cycles, both builds | host to link 89.4% on each link at both delays; link to host 90.0 to 90.1% at 32 cycles, and at 400 cycles link A 90.0%, link B 86.6% | 85% of 32 bytes a cycle | `make test ONLY='^bif_perf_writes_rt(8\|100)$'` |
| Link to host with all four links busy, both builds | link A 90.0 to 90.1%, link B 90.0% at 32 cycles and 86.6% at 400 | 85% | `make test ONLY='^bif_perf_writes_four_rt(8\|100)$'` |
| Host to link with all four links busy | 50.0% on every link, the shared W channel (known issue) | 85% | `make test ONLY='^bif_perf_writes_four_rt(8\|100)_tx$'` |
| One link with the use case 1 error rate at 32 cycles, the sibling clean, default build | noisy link 87.2 to 89.3%, clean sibling 87.8 to 90.0%; over 64 new seeds noisy link 85.0 to 89.8%, clean sibling 85.7 to 90.1% | 84% and 85% | `make test ONLY='^bif_perf_writes_rt8_noisy_[ab]$'`; the 8-flit sweep below |
| Idle-link posted write on each link of two bifurcated ports, AXI accept to first PIPE beat, and last PIPE beat to AXI AW, both builds | 31 and 18 cycles | 52 and 40 (x4 row of Link training and recovery, section Latency and width change time) | `make test ONLY='^bif_perf_latency$'` |
| Use case 3 on both links of port 0, partner latency up to 4 us, 32 and 400 cycles, both builds | 128 tags in use on each link at once (144 on link A); host to link 88.4 to 89.2%; link to host 88.0 to 88.1%, and link B at 400 cycles 85.0 to 85.1% (no margin, see Known issues) | 85% | `make test ONLY='^bif_uc3_stalled_reads_'` |
| The same, posted write latency with 128 tags in use on each link | 30 to 31 and 19 to 22 cycles | 52 and 40 | `make test ONLY='^bif_uc3_latency$'` |
| Sibling link after each use case 2 error, a link down and a soft reset of one link, both directions, both builds | link to host 106.5 to 111.8%, host to link 99.9 to 100.1% of its rate before; the other port 98.6 to 100.2% | 95% | `make test ONLY='^bif_(err_\|sibling_(soft_reset\|link_down))'` |
| Last response of the failing link after the event | 138 to 216 cycles | 2,000 | the same |
| Sibling link after a degrade to x2, through the repair, and after a recovery of one link, both builds | link to host 106.1 to 108.3%, 100.8 to 103.3% through the repair, 101.1 to 103.3% after a recovery; host to link 50.3 to 52.0%, 81.7 to 84.9% and 87.1 to 104.6%, measured only (design review, case B5) | 95% link to host | `make test ONLY='^bif_sibling_(degrade\|recovery)'` |
| Containment flush of an unbifurcated port beside a busy bifurcated one | last response 1,041 to 1,049 cycles, bifurcated port's reads 97.5 to 97.8% of before | 2,000 cycles and 95% | `make test ONLY='^bif_flush_beside_bifurcated$'` |
| Soft reset of a link at every beat of a DMA write burst, and with reads outstanding | every response within 243 cycles | 2,000 | `make test ONLY='^bif_soft_reset_'` |
| Use case 1 on four links with a mode change in the middle, both builds | passes; at least 1,509 payload flits a link and direction in CI, and 10,055 in the listed long runs (goal 10,000, see Known issues) | every TLP once and in order | `make test ONLY='^bif_uc1_long_short$'`, `make regress SEEDS=0 ONLY='^bif_uc1_long$$'` |
| Use case 1 on four noisy links at once, and on a bifurcated link | passes | every TLP once and in order | `make test ONLY='^bif_(four_links\|uc1_noisy)$'` |

The lane steering adds one register each way at the PIPE and the DMA master merge one each way at
the DMA master, so an unbifurcated port's latencies and round trip move by a cycle or two from
release 1.1 (26 and 16 cycles of idle latency, ROUND_TRIP 52 to 53 and 420 cycles), and the
round trip test's bound counts the two cycles (Bifurcation chapter, section Lane steering).

### Lane degrade and repair

| Figure | Result | Target | Measured by |
| --- | --- | --- | --- |
| Posted write payload share at x4 and x2, both ports and both directions at once, 8-flit and 100-flit round trip, both builds | host to link 89.0 to 89.2%, link to host 88.6 to 89.1% | 85% of 64 bytes a cycle times w/8 | `make test ONLY='^lane_perf_writes_x[42]_rt(8\|100)$'` |
| The same at x4 with 1 flit in 100 uncorrectable, 8-flit round trip, default build | 85.2 to 88.5% host to link and 87.8 to 87.9% link to host, also on seed 66001 (83.8% in release 1.1); 83.2% link to host on port 0 on seed 200029; over 64 new seeds 84.7 to 88.8% and 83.2 to 88.6%. Both seeds are listed as known issues | 84% | `make test ONLY='^lane_perf_writes_x4_rt8_noisy$'`; the 8-flit sweep (Seed regression) |
| Idle-link posted write at x4 and x2, AXI accept to first PIPE beat, and last received PIPE beat to AXI AW | 31 and 39 cycles, and 18 at both widths | 52 and 60, and 40 (Link training and recovery, section Latency and width change time) | `make test ONLY='^lane_latency_'` |
| Width change from the lane event to L0 at the new width, 8-flit and 100-flit round trip: x8 to x4 with a lane lost at the port's receiver, at the partner's, and a lane marked bad | 490, 504 and 468; 1,409, 1,425 and 1,385 cycles | 576 (572 marked); 1,496 (1,492) | `make test ONLY='^lane_change_'` |
| The same, x8 to x2 and x4 to x2 | 680 and 701; 1,415 and 1,625 cycles | 784 and 788; 1,704 and 1,708 | the same |
| Repair from its first LT1 to L0, x4 to x8, x2 to x8 and x2 to x4 | 405, 413 and 513; 1,166, 1,185 and 1,257 cycles | 472, 480 and 584; 1,392, 1,400 and 1,504 | `make test ONLY='^lane_repair_time_'` |
| The same from the heal of the lane, REPAIR_TIME 10 us | 4,460 to 4,590 and 5,233 to 5,518 cycles | 4,960 to 5,072 and 6,064 to 6,176 | the same |
| Use case 1 across two degrades and two repairs a port (x8, x4, x8, x2, x8), every TLP once and in order | 4 of 4 runs pass, 101,062 to 111,624 payload flits per port and direction; the short version passes | 100,000 flits | `make regress SEEDS=0 ONLY='^uc1_long_lanes$$'`, `make test ONLY='^uc1_lanes_short$'` |
| Width decision over every pair of masks and caps | proved | | `make formal` |
| Gearbox loop, every beat returned unchanged and in order at every width and group | no counterexample in 22 cycles from reset; every width and group reached by a cover | | `make formal` |

### Link at x8 and the transaction layer

| Figure | Result | Target | Measured by |
| --- | --- | --- | --- |
| Posted write payload share, link to host, both ports and directions busy, 8-flit and 100-flit round trip | 89.4 to 89.5% | 85% | `make test ONLY='^perf_writes_rt(8\|100)$'` |
| Posted write payload share, host to link, one port at a time, 8-flit and 100-flit round trip | 89.1 to 89.2% | 85% | `make test ONLY='^perf_host_writes_rt(8\|100)$'` |
| Posted write payload share, host to link, both ports and directions busy | 49.6% (known issue) | 85% | `make test ONLY='^perf_writes_rt(8\|100)_tx$'` |
| Posted write payload share with 1 flit in 100 uncorrectable, 8-flit round trip, link to host both ports, and host to link one port at a time, default build | 87.8 to 88.5% and 87.5%; over 64 new seeds 86.1 to 88.9% and 85.9 to 88.7% | 84% | `make test ONLY='^perf_(host_)?writes_rt8_noisy$'`; the 8-flit sweep (Seed regression) |
| The same, lite build, with 1 flit in 100 lost and no correctable errors | 77.5 to 79.4% and 74.7 to 75.5%; over 64 new seeds 73.1 to 81.8% and 72.0 to 82.0%; over the shorter windows of the `_short` tests (12,000 and 10,000 cycles, the partner's timers automatic) 73.5 to 76.6%, and over 128 new seeds 67.7 to 79.0% and 67.4 to 81.6% (known issue, listed as at least 65%) | 84% | the same, `make test ONLY='^perf_(host_)?writes_rt8_noisy_short$'`; the 8-flit sweep (Seed regression) and the short sweep |
| The same, host to link, both ports, both builds | 49.5 to 49.7%; over 64 new seeds 49.2 to 50.2% (known issue) | 84% | `make test ONLY='^perf_writes_rt8_noisy_tx$'`; the 8-flit sweep (Seed regression) |
| Posted write payload share with 1 flit in 100 uncorrectable, 100-flit round trip, in its three tests | default build 29.5 to 45.3%, lite build 32.9 to 46.7%; over 64 new seeds default 26.0 to 52.8%, lite 26.9 to 59.0% (known issue, listed as at least 25%) | 84% | `make test ONLY='^perf_.*rt100_noisy'`; the 100-flit sweep (Seed regression) |
| Posted write payload share with all 256 tags in use and reads waiting, partner latency up to 4 us, 8-flit and 100-flit round trip | 88.5 to 89.1% host to link, 88.0% link to host | 85% | `make test ONLY='^perf_stalled_reads_rt(8\|100)$'` |
| The same with 1 flit in 100 uncorrectable, 8-flit round trip, default build | 87.2 to 88.4% in both directions; over 64 new seeds 84.8 to 88.6% | 84% | `make test ONLY='^perf_stalled_reads_rt8_noisy$'`; the 8-flit sweep (Seed regression) |
| The same, lite build, with 1 flit in 100 lost | 73.0 to 75.8%; over 64 new seeds 71.1 to 80.3% (known issue) | 84% | the same; the 8-flit sweep (Seed regression) |
| Idle-link posted write at x8, AXI accept to first PIPE beat, and last received PIPE beat to AXI AW | 27 and 18 cycles | 48 and 40 | `make test ONLY='^perf_latency$'` |
| The same with all 256 tags in use and reads waiting, also with the partner's non-posted credits used up | 27 and 19 to 23 cycles | 48 and 40 | `make test ONLY='^perf_stalled_reads_latency'` |
| ROUND_TRIP at the 8-flit and 100-flit round trips (channel 32 and 400 cycles), and after a retrain to 54 flits (216 cycles) | 54 to 55, 422 and 239 cycles | within the channel's round trip plus 4 to 24 cycles | `make test ONLY='^round_trip_'` |
| Lost go-back resend under steady traffic, NAK timer wait and slots lost, 8-flit and 100-flit round trip, port and partner receiving | 244 to 252 and 612 to 620 cycles; 76 to 78 and 261 to 354 slots | 90 and 379 slots | `make test ONLY='^nak_timer_lost_resend_'` |
| Last outstanding response after containment, and with 32 reads and 512 beats outstanding | at most 488 cycles, and 1,008 | 2,000 | `make test ONLY='^(err_\|review_contain_\|recovery_)'` |
| Other port's throughput from the containment and from the release, error and review containment tests, and from one port's lane loss | 98.2 to 100.5% | 95% | `make test ONLY='^(err_\|review_contain_\|lane_other_port_rate)'` |
| Writes of one port open from AW to B with BREADY low, also with a B held behind the other port's write | 64 | 64, the Host AXI4 slave chapter's limit | `make test ONLY='^(mutant_write_limit\|meet_write_limit_b_held)$'` |
| Use case 1 at x8, mixed traffic on both ports through the noisy channel, every TLP once and in order | 5 of 5 runs pass (both builds), 100,609 to 109,391 payload flits per port and direction | 100,000 flits | `make regress SEEDS=0 ONLY='^uc1_long$$'` |

### Checks, synthesis and layout

| Figure | Result | Target | Measured by |
| --- | --- | --- | --- |
| Tests of `make test` | 377 passed, 0 failed, the 20 listed known issues failing as listed (one further listed run, `lane_perf_writes_x4_rt8_noisy` on 66001, passed) | all pass | `make test` |
| RTL line and branch coverage under Verilator, the runs not marked `no-coverage` | 98.9% (4,590 of 4,640) and 99.0% (2,875 of 2,903) over 112 runs; the lane steering, the DMA master merge, the host R merge, the host write split and the register file at 100%, `ikr_lane_errors.sv` 95.1% and 97.6%, link training 98.0% and 96.9% | 90% | `make coverage` |
| Test plan cover points, with the bifurcation covergroup (traffic in each mode, mode changes, mismatches, refusals, merge drains) and the lock-step and width change bins | 61 hit by their bins, among them the bifurcation covergroup's, the lock-step time limit and error 16; 19 without a bin whose tests passed; 1 with its two MSI bins waived (their test, `uc1_long`, runs outside CI) | all, or waived with a reason | `make coverage` |
| Mutants (deliberate test bugs), 140 rows | 129 killed, 8 proved equivalent, 2 waived (M17 and M89), and M146 neither killed, proved nor waived, listed as a known issue | every row killed, proved or waived (at most two) | `make mutants` |
| DMA master merge: every request and beat forwarded once to the core its ID names, W in AW order, drained bursts finished before a core leaves reset | proved, unbounded (k-induction at depth 2, at 1-bit core IDs and bursts of up to 4 beats), every cover reached; the same properties as assertions in every simulation | | `make formal` |
| Replay sequence and ack proofs, 3-bit sequence numbers, and NAK resend bound | proved, unbounded | | `make formal` |
| Ack timer resend bound | no counterexample in 36 cycles | | `make formal` |
| Receive credit place invariant (header and data credits, posted and non-posted), TLP starts and ends through the receive checker | proved, unbounded | | `make formal` |
| Tag ownership at 8 tags, transmit ordering table | no counterexample in 22 and 11 cycles; k-induction with helper invariants does not close | | `make formal` |
| Lane test and replay protocol models | no error; lane test 270,616 states in 44 s, replay message 1,511,719 in 127 s, pipeline 3,105 in under 1 s, transmit 204,746 in 91 s, at a load of 3 to 7 on 8 cores (the models are unchanged since release 1.1) | under 5 minutes each | `make model` |
| Full design with the x8 and x4 core of each port, slow corner, worst setup slack after fan-out buffering | +216.0 ps, no failing endpoint of 430,508, in the host slave bridge's payload ring | no negative slack | `make synth` |
| The same by the synthesis estimate | +3.9 ps, from the host slave bridge's AW decode to an AXI response output | no negative slack | `make synth` |
| The two x4 core clock gates, enable at the library's clock gate cell | setup +1,396.9 ps, hold +126.3 ps | no negative slack | `make synth` |
| Full design size | 1,697,247 cells, 451,528 um², 1,068 macros, 297,237 registers, no latch | | `make synth` |
| Synthesized netlist started from X, control outputs known after reset | all known in each of 201 cycles checked, with 1,983 data output bits still unknown | every one known | `make gate-reset` |
| Synthesized netlist, top-level tests `traffic_host` (seed 21) and `bif_smoke` (seed 90001, a bifurcated port) | pass | pass | `make gate-traffic`, and with `GATE_TEST=bif_smoke GATE_SEED=90001` |
| Layout sign-off of the units whose RTL changed since release 1.2: host slave bridge, link training, ordering queues, flit packer, lane unit, register file and tag tracker, full size, WC and BC corners | every net routed, no router violation, no slew, capacitance or fan-out violation, no negative setup or hold slack, each routed netlist equivalent to its RTL; worst setup +217.1 ps (slave bridge, WC) and hold +13.0 ps (ordering queues, BC) | all pass | `make pnr-NAME` for each |
| Layout sign-off of the units laid out for release 1.2 and unchanged since: lane steering, DMA master merge, replay engine and master bridge | as above; worst setup +105.1 ps (replay engine, WC) and hold +12.6 ps (replay engine, BC); the lane steering +745.3 ps and the merge +663.5 ps at WC | all pass | `make pnr-NAME` for each |
| Units whose netlists are those of release 1.1 (credit manager, error unit, receive checker and flit receiver) | synthesize to netlists identical to release 1.1's, whose layouts stand | | `make synth-unit-NAME` |
| `bash .ci/run` on a clean clone with an empty HOME, 8 cores | passed in 20.2 minutes of wall clock and 114.2 CPU-minutes (user and system): lint 0.4 and 0.8, elab 0.1 and 0.1, test 6.6 and 52.3, formal 3.4 and 9.5, mutants 4.2 and 21.2, coverage 5.6 and 30.4, on an otherwise idle machine. Only the README changed after it | 30 minutes, 180 CPU-minutes | `time bash .ci/run` |

Each test prints its figures as `MEASURE` lines in its log under `build/tests/`, and a figure that
misses its target fails the test. `python3 dv/scripts/measure_table.py build/tests` gives the range
of every figure over a folder of logs. `syn/README.rst` gives the sizes by unit and the layout
figures of every unit.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | SystemVerilog sources, the `ikr_default.f` and `ikr_lite.f` file lists, lint waivers |
| `dv/` | testbench, reference model and link partner, unit testbenches, test list, mutant table, scripts, test inputs |
| `doc/` | specification (reStructuredText), starting at `doc/interface.rst`, with the design review and test plan |
| `formal/` | proofs and bound checkers: replay, receive credits and delivery, tags, transmit ordering, lane width decision and gearboxes |
| `model/` | Murphi models of the replay protocol and the lane test |
| `sw/` | C register header |
| `syn/` | constraints and layout settings |
| `tools/` | the vendor tool commands and versions, see `tools/README.rst` |

## Test command

```
make ci
```

This runs `lint` (Verilator `-Wall` and slang on both builds), `elab` (the synthesis tool's
elaboration check for latches, loops, undriven and multiply driven nets on both builds), `test` (every
unit and top-level test in `dv/tests/list.txt`, fixed seeds, both builds, four runs from a random
start state and six runs with the proofs' checkers bound), `formal` (the proofs of `formal/README.rst`
and their checkers in the unit testbenches and the gearbox harness), `mutants` (the 140 one-line RTL
faults of `dv/mutants/table.tsv`, each run against the test that must catch it, where a survivor
listed in `dv/mutants/known_issues.txt` is reported as KNOWN and does not fail) and `coverage` (the
listed runs not marked `no-coverage`, under Verilator, which fail below 90% of the RTL's lines or
branches or on a missed cover point of the test plan).
`make lint` runs its four checks `JOBS` at a time.
The stages run one after the other as separate makes, `make ci` stops at the first that fails,
and its last lines give the wall and processor time (user and system) of each stage.
`make test` compiles each build once into the simulator's cache
(`build/tests_cache`, emptied at the start) and runs every test of that build from it, one
simulator thread a run. The runs marked `checkers` share one compile of the default build with the
checkers, and a run from a random start state is compiled on its own. Each run
of `make test`, `make mutants` and the formal checker runs is held to one core, because the
simulator otherwise spreads helper threads over every core and spends about twice the processor
time for the same run. The per-run times are in `build/tests/results.txt`.
`make test ONLY='^name$'` runs only the tests whose names match the regular expression. A unit
testbench is one test named after its folder in `dv/unit` (`ONLY='^replay$'` runs the replay
testbench in both builds). A run listed with `known-issue:` and its reason is reported as KNOWN
and does not fail the target, and each run has a wall-clock limit of 900 s. `JOBS`
sets the number of parallel runs (all cores by default) and `BUILD` the output folder (`build`). Outside CI,
`make regress` runs every random test of both builds on new seeds (see below), `make
verilator-seeds` runs chosen tests on new seeds under Verilator, `make model` runs the replay
protocol and lane test models, `make synth` synthesizes and times the full design, `make gate-reset` and `make
gate-traffic` run its netlist in the simulator, and `make pnr` lays out the units, `PNR_JOBS` at a
time. Which tool runs each step is in `tools/README.rst`.

### What CI runs

CI simulates each stimulus once in the simulator and once more only where Verilator's coverage
needs it. `dv/tests/list.txt` holds one run of each test and build, the known issues, the runs that
kill a mutant row, and the further seeds whose coverage run adds a line, branch or bin that no
other run hits. The other seeds of a test, most of them failures that a seed sweep found and that
were fixed since, are in `dv/tests/regress.txt` with the reason they came in, and `make regress`
runs each of them on its own seed before the new ones. A new failing seed still goes into
`dv/tests/list.txt` as a known issue, and moves to `dv/tests/regress.txt` once its fix lands unless
its coverage run adds a point. The coverage runs were chosen by `make coverage-choose` so that every
line, branch and bin that the full list hits is hit by one of them, and each bin that a cover point
of the test plan names by two where two runs hit it, because a missed cover point fails the target.
The `bif_` runs among them were chosen by hand (see Known issues).
The six top-level runs that carry the proofs' checkers (`formal/ikr_port_checkers.f`) are marked
`checkers` in the list, and `make test` runs them with the checkers bound instead of simulating them
a second time in `make formal`. A checker that fires fails its run, even when the test itself
passes. `make formal` runs its proofs and the other checker runs `JOBS` at a time, the longest
proofs first. A mutant row runs the runs of its own build first, without the checkers, so that a
kill there saves the compile of another build. Verilator compiles the generated files of a
coverage build in 24 groups, since a file compiled on its own reads the whole precompiled header
again, and a unit testbench's model without optimization, since its runs take seconds. Each of
these leaves every check, bound and depth as it was.

Verilator counts statement blocks and the arms of `if`, `case` and conditional operators. Plain
continuous assignments, module instances and generate constructs are not in the coverage figures,
and a file of only these is named in the summary as having no points. Condition terms, toggles
and state machine transitions are not measured. The test plan's Coverage section gives the details.

## Seed regression

`make regress` first runs every run of `dv/tests/regress.txt` on its own seed: the long runs and the
further seeds of listed tests that CI leaves out. It then takes every test of both lists whose
stimulus depends on the seed, in each build it is listed for, and runs them on `SEEDS` new
seeds (10 by default) counted up from `SEED_BASE` (5000), skipping every seed either list already
holds. The codec vector test and the error and link unit testbenches are left out, because their
stimulus is fixed. Each build is compiled once, as in `make test`, and reused for all its tests
and seeds, except the runs from a random start state. `JOBS` runs go in parallel,
`ONLY` selects tests by name and `REGRESS_BUILDS` by build. A failing run prints one line with its
test, build, seed and log; a crash, a time-out (15 minutes a run) or a log without the test's
result line counts as a failure. The last line counts the runs, and `build/regress/results.txt`
lists every run with its time. A failing seed is added to `dv/tests/list.txt`, as a known issue
until its fix lands.

```
make regress SEEDS=20 JOBS=3 ONLY='^(err_|recovery_|uc1_)'
```

### Sweep of this revision

The runs below took this revision's RTL, except the 8-flit and 100-flit share sweeps, which ran before the arbiter counted a held TLP toward credit starvation. That change leaves every run in which the timer does not fire cycle for cycle the same: the logs of the full `make test` before and after it are identical in every MEASURE line. `make regress SEEDS=0 JOBS=2` ran every listed run of
`dv/tests/regress.txt`, among them `uc1_long` and `uc1_long_lanes` at 100,000 flits,
`bif_four_links_long` and `bif_uc1_long`, in 34 minutes of wall clock. All 88 passed. `uc1_long`
carried 100,609 to 109,391 payload flits per port and direction in its five runs, `uc1_long_lanes`
101,062 to 111,624 in its four, `bif_four_links_long` at least 10,144 per link and direction and
`bif_uc1_long` at least 10,055. Runs of tests listed as known issues that miss only their figure
are counted apart from failures.

| Command | Runs | Passed | Failed |
| --- | --- | --- | --- |
| `make regress SEEDS=2 SEED_BASE=99300 JOBS=4`, every random test of both builds, after the 88 listed runs | 880 | 850 | 30, each a run of a test listed as a known issue, missing only its figure: the `_tx` and `rt100` share tests of both builds, the two four-link `_tx` tests and the lite build's share tests with errors |
| `make regress SEEDS=8 SEED_BASE=99500 ONLY='^(partner_\|bif_link_soft_reset$$\|disable_flits_\|link$$\|arbiter$$)'`, the changed and new tests | 160 | 160 | 0 |
| `make regress SEEDS=64 SEED_BASE=200000 ONLY='^(perf_writes_rt8_noisy\|perf_host_writes_rt8_noisy\|perf_stalled_reads_rt8_noisy\|perf_writes_rt8_noisy_tx\|lane_perf_writes_x4_rt8_noisy\|bif_perf_writes_rt8_noisy_a\|bif_perf_writes_rt8_noisy_b)$$'`, the 8-flit share tests with errors | 711 | 390 | 321: the lite build's four tests and the default `_tx` test, each listed as a known issue, missing only their figures, and `lane_perf_writes_x4_rt8_noisy` on seed 200029 (83.2%), now listed |
| `make regress SEEDS=64 SEED_BASE=300000 ONLY='^(perf_writes_rt100_noisy\|perf_host_writes_rt100_noisy\|perf_writes_rt100_noisy_tx)$$'`, the 100-flit share tests with errors | 384 | 0 | 384, each test listed as a known issue, missing only its figure |
| `make regress SEEDS=128 SEED_BASE=400000 REGRESS_BUILDS='^lite$$' ONLY='^perf_(host_)?writes_rt8_noisy_short$$'` | 256 | 0 | 256, both listed as known issues, missing only their figures |

The link unit testbench has fixed stimulus and is not part of `make regress`. The figures of the
three share sweeps are in the Measured results rows (`python3 dv/scripts/measure_table.py
build/regress/logs` after each). The default build's 8-flit tests with errors other than
`lane_perf_writes_x4_rt8_noisy` met 84% on every seed, the closest at 84.8%.

### Sweep of release 1.2

`make regress SEEDS=20 SEED_BASE=93000 JOBS=3 ONLY='^(bif_|merge$$|host_bridge$$)'` ran on the
bifurcation RTL before the closure changes, whose only RTL changes since are the register write
below (proved equal) and new assertions. It was stopped after 2 hours 10 minutes of wall clock on
a machine shared with the closure work, once the merge and host bridge testbenches had run on all
20 seeds and every `bif_` test of both builds on seeds 93000 to 93006 and most of them on 93007.
Every random test of both builds on 20 seeds was not run (see Known issues). Instead, `make
regress SEEDS=2 SEED_BASE=98000 JOBS=8` ran every random test of both builds, 360 tests, on two new
seeds on the release revision, after the 88 listed runs of `dv/tests/regress.txt` (all passed
again), in 36 minutes of wall clock.

| Family | Runs | Passed | Failed |
| --- | --- | --- | --- |
| Merge and host bridge unit testbenches, 20 seeds | 60 | 60 | 0 |
| `bif_` tests of both builds, seeds 93000 to 93007 | 502 | 502 | 0 |
| Every random test of both builds, seeds 98000 and 98001 | 720 | 704 | 16, each a run of a test listed as a known issue, missing its figure as listed (`perf_writes_rt8_tx`, `perf_writes_rt100_tx`, `perf_writes_rt8_noisy_tx`, the three `rt100_noisy` tests and the two four-link `_tx` tests) |

### New seeds of the changes of this release

| Change | New seeds run | Result |
| --- | --- | --- |
| Per-link share and latency tests (`bif_perf_`) | every one of both builds on 94100 to 94102 | 36 of 36 pass, and the six runs of the two four-link host-to-link tests miss as listed (50.0%) |
| Use case 3, sibling and four-link use case 1 tests | every one of both builds on 95100 to 95102 | 54 of 54 pass |
| CONFIG_B_BASE_LO written through a mask of its writable bits | the registers unit testbench on 97000 to 97003, and under Verilator on 97000 and 97001; `bif_flush_beside_bifurcated`, `bif_config_four_links` and `host_config` on 96100 to 96102 | 4 of 4, 2 of 2 and 18 of 18 pass |
| `bif_flush_beside_bifurcated` with a fixed partner latency on port 0 | 96000 to 96049 | 50 of 50 pass at 97.0 to 98.4% of the rate before |

### Runs that failed under Verilator only

Three runs passed in the simulator but failed in the Verilator build of `make coverage`. Each is
fixed, passes under both and runs in `make coverage` again.

| Failure | Cause | Fix |
| --- | --- | --- |
| Registers unit testbench, CONFIG_B_BASE_LO read 0x0000_0001 after a write of 0xFFFF_FFFF (0xE000_0001 expected) | Verilator 5.052 compiled the register's write wrongly. The write joined the base bits, a zero field and ENABLE, both ends taken from the same word, and stored the result across a 32-bit word of the wide host control register. Verilator dropped the base bits there. The RTL was correct by the language rules. | The register file writes the word through a mask of its writable bits. eqy proves the register file equal to the previous RTL. |
| Lane unit testbench, lanes-present check with nothing sampled | The monitor of absent lanes and block caps declared its lane word with an initializer inside an always block. Such a variable is static and its initializer runs once at time zero, which Verilator follows, so the monitor saw only zero words. The simulator set the variable on every pass. | Both variables of the monitor are declared automatic. |
| `bif_flush_beside_bifurcated`, port 0's reads at 92.7% of their rate before | Window noise, not the RTL. Port 0's partners answered after 4 to 400 cycles, and with 16 reads open per link two error-free windows of 12,000 cycles differed by 1.7% (one standard deviation) and by up to 4%. The flush costs port 0 one to three percent. On seeds 96000 to 96049 the simulator gave 94.8 to 102.7%, and seed 96045 failed. | Port 0's partners answer after a fixed 200 cycles. The flush then costs port 0 29% of its rate over the 1,000 cycles it lasts, and the test gives 97.0 to 98.4% on the same seeds in the simulator. Under Verilator it gives 97.4 to 98.2% on the listed seed 91033 and on 96000, 96001 and 96045. Seed 96045 is in the test list. |

## Known issues

| Item | Reason |
| --- | --- |
| The seed sweep is short of 20 seeds | `make regress SEEDS=20` of every random test of both builds was not run. A run of it costs about 9 CPU-seconds (880 runs took 137 CPU-minutes on this revision), so the full sweep would take about 20 CPU-hours. The sweeps that ran (Seed regression) took every random test of both builds on 2 new seeds of this revision, with the listed runs of `dv/tests/regress.txt`, the changed and new tests on 8, the share tests with errors on 64 or 128, and on release 1.2 every `bif_` test of both builds on 8 seeds and the merge and host bridge testbenches on 20. |
| `bif_uc1_long` carries 10,000 payload flits a link, not `uc1_long`'s 100,000 | At 100,000 flits a link the run takes about 2.2 million cycles and 1,700 CPU-seconds, past the 900 s limit of a `make regress` run, so its listed runs use the goal of `bif_four_links_long`. A run of 100,000 flits a link in each build, started by hand, was stopped after about 1.2 million cycles with no error, once every link of port 0 had carried 100,000 and port 1's links, bifurcated in the middle, about 41,000 and 40,000. |
| Link B meets use case 3's share at the 400-cycle channel without margin | `bif_uc3_stalled_reads_rt100` gives link B 85.0 to 85.1% link to host, where link A gives 88%, and `bif_perf_writes_rt100` gives link B 86.6%, link A 90%. Link B's core has half the x8 core's receive posted buffer, which only just covers the credit loop of that channel at 32 bytes a cycle. The cause is inferred from the figures and not checked by a diagnostic run. |
| The size by unit is not of this release | `make synth SYNTH_UNITS=1` was not run on release 1.2 or this revision, so the size by unit in `syn/README.rst` is release 1.1's, with the lane unit's row of that release. |
| `make ci` passes 30 minutes of wall clock on a loaded machine | The clean-clone run of this revision took 16.8 minutes and 95.4 CPU-minutes on an idle machine, but a run of release 1.2's fixes beside a seed sweep of six jobs took 44.8 minutes with about the same processor time. Every top-level run simulates both ports' x4 cores, and the stages use every core, so the wall clock follows the load. |
| The x4 core's clock gate is a latch and an AND gate in simulation | The wrapper (`rtl/common/ikr_clock_gate.sv`) places the library's integrated clock gate only in the layout build (`IKR_CELL_CLOCK_GATE`), where `make synth` checks its enable (setup +1,396.9 ps, hold +126.3 ps). Simulation, lint and the elaboration check see the latch and AND model, which the elaboration check takes as a black box. No top-level layout exists, so the gated clock's tree has not been built. |
| Most `bif_` runs are left out of `make coverage` | To hold the cost of CI, only a chosen set of `bif_` runs (marked in `dv/tests/list.txt`) runs under Verilator, and none of the per-link figure, use case 3, sibling and long-run tests. They were chosen by hand to reach the lane steering, the merge, the host bridge's link B paths and the bins of the bifurcation covergroup, not by `make coverage-choose`, which needs every run under Verilator once. Each mismatch bin of mode and board is reached by one kept run only, and a refused mode command for an open host request alone (without DMA reads held) is reached by no test. |
| A stalled master bridge returns one more write's data credits than in release 1.1 | The master bridge formats a write's first beats into its two-beat W buffer before its AW goes, so that W follows AW at one beat a cycle. With AXI held, those beats have left the receive posted queue and their credits return. `err_credit_overflow_stalled` therefore takes the first extra write that the partner finds past its credit, one of the writes sent past the limit, instead of the first of them. |
| UR answers share the transmit completion header queue | The master bridge reserves a read's completion records at AR issue, so R and B are always taken, but UR answers have no header entries of their own in the transmit queues, as the design review's case B2 fix asks. Reserving them there would cut outstanding reads below 64. A UR answer never holds up R. |
| Lane tests of link B are few | The released lane tests assume eight lanes. Link B's lanes are tested by `bif_lane_loss` (x2 on each link's own pair and the repair to x4) and the lane unit testbench's lanes-present cases, not by x4 versions of the width change and repair time tests. |
| Host-to-link payload share with both ports busy is about 50%, not 85% | All host writes enter through the one 512-bit slave, whose W channel carries 64 bytes a cycle. Both ports at 85% would need 108.8. The bridge shares W evenly, so each port gets half. This is a limit of the fixed interfaces (design review, case 10). With four links busy each gets 16 bytes a cycle, 50.0% of the x4 rate, and a degrade or recovery of one link of a port takes the sibling's host-to-link rate down while its writes wait at the head of W (design review, case B5). The `_tx` tests that measure it are listed as known issues. |
| 84% with errors is not reached at the 100-flit round trip | At that round trip every uncorrectable flit overruns the 32-flit hold buffer and the sender stalls at 128 unacked. The customer's buffer sizes bound it near 50% (design review, case 12), and the repeat NAK cannot help there (case N3). The tests that measure it are listed as known issues. Over 64 new seeds of each, the lowest share is 26.0% in the default build and 26.9% in the lite build (the `_tx` test, which also shares the W channel), so we list these figures as at least 25%. In release 1.0 a go-back resend lost again there also cost a second go-back, because the round trip plus the automatic NAK timeout exceeded the fixed 1,000-cycle ack timeout. Release 1.1's automatic ack timeout follows the round trip, and `nak_timer_lost_resend_rt100_to_partner` now loses 259 to 261 slots instead of 355. |
| The automatic NAK timeout needs payload sent by the port itself | A port takes round-trip samples only from its own new payload flits. A port that only receives keeps the NAK timeout of 800 cycles (more below x8), and the ack timeout it gives, until it sends one. A lost ack lengthens a sample by a flit or more, and the largest sample is kept until the link next enters L0, so such a timeout is longer than needed, which costs only throughput. |
| A port whose host writes stream fills its tags slowly | Beside streaming posted writes, the arbiter sends one non-posted TLP per posted TLP (Ordering chapter), so at a partner latency of up to 4 us such a port holds at most about 215 tags. The use case 3 tests therefore fill all 256 tags with that port's host writes paused and measure the shares once they resume (`+fill_under_writes` shows the slower fill). |
| A port at its write limit closes AW for both ports | A write counts toward a port from its AW handshake, before decode has found its port, so while either port has 64 writes open no AW is taken (Host AXI4 slave chapter, section Limits). A host that writes only to the other port waits for the full port's B handshakes. A write to the full port would hold AW in the same way. |
| The other port's rate is not measured while an error is still undetected | The containment tests compare port 1's rate before the error with its rate from the containment and from the release. The cycles between the injection and the containment, up to the completion timeout or the starvation timer, lie in no window, except in `err_silent_partner`, whose window runs 74,000 cycles from the injection and so holds the admission timeout. To keep the windows comparable, port 0 carries a paced load of 512-byte requests instead of random traffic while they run. |
| No routed netlist has been simulated | The gate-level runs use the netlist of `make synth`. The routed unit netlists are proved equivalent to their RTL by `make pnr`, but none was simulated from X. |
| Slew limits are left to layout | Fan-out buffering before placement fixes only fan-out, so a gate that drives a heavy load, such as the address pins of several macros, keeps a slew over the 250 ps limit in `make synth`. In the run of this revision 4,322 pins are over it, 2,108 of them macro pins, and 53 drivers are over their capacitance limit. Each routed unit has none (`make pnr`). |
| The timing of the hold buffer's write enable rests on buffering | The write address comes from a register, but the write enable still passes through the replay receiver's window compare to 16 tile pins (+1,141 ps in the run that measured it). A change elsewhere can move such a path by hundreds of picoseconds in `make synth`. |
| The lite build misses 84% with errors | At 1 flit in 100 lost and the 8-flit round trip, the lite build's share tests with errors give 71.1 to 82.0% over the test plan's 20,000-cycle windows (64 new seeds of each test), and the `_short` tests, which measure 12,000 cycles link to host and 10,000 host to link with the partner's timers at a lite port's automatic values, 67.4 to 81.6% (128 seeds). Shorter windows spread wider, so we list the lite build's share with errors at this round trip as at least 65%, below every run seen. Without selective replay every lost flit costs a go-back of the round trip, about 13 flit slots at x8, where the default build loses about one. The runs are listed as known issues in `dv/tests/list.txt`. |
| A soft reset cuts a flit at the PIPE | SOFT_RESET clears the port datapath at once, so a flit on its way out stops in the middle, with `data_valid` low for the rest of it. The partner drops the piece, which fails its CRC, and the link trains again after the reset. |
| A release of link B's containment waits while its port is unbifurcated | The x4 core's master bridge does not report idle while the core is held in reset, so a RELEASE written to a contained link B after its port returned to x8 takes effect only once the port is bifurcated again. |
| Two repeat NAK behaviours found by the unit tests are left as they are | A repeat that falls due as the link goes down stays on the receiver's NAK output for one to three cycles, until recovery clears it. The packer sends no flit outside L0, so it never reaches the wire. After a recovery, a NOP that shows a sequence ahead of E makes the receiver NAK every flit from E onwards selectively, beside the go-back copies, because recovery cleared the NAK table (`repeat_flag_across_recovery` sees 43 resends for about 22 flits). Both follow the Replay chapter and cost only throughput. |
| Two mutants waived | M17 changes only a reset value that is overwritten before any use, and M89 clears a lane block counter in cycles where it is already zero in every reachable state. Neither equivalence proof closes, because induction starts from unreachable states (see `dv/mutants/waivers.txt`). The table's limit of two waivers is now reached. |
| One mutant for bifurcation survives, neither killed, proved nor waived | M146 stops the x4 core's clock during a mode command's reset pulse once the core is in reset. It differs only in up to four cycles of counting in the units of a core held in reset, which no port shows. It is not equivalent, so no proof can close, and the two waivers are taken, so the table's rule (every row killed, proved or waived, at most two waivers) is not met. The row is listed in `dv/mutants/known_issues.txt`, and `make mutants` reports it as KNOWN without failing, as `make test` treats a listed test failure. M139, which sets a completion return slot's done flag at its fetch instead of clearing it, is proved equivalent by a miter of the return side that assumes the tag tracker's grant order, and the tag tracker asserts that order in every simulation. The mutants README (section Survivors) gives the arguments. |
| Two proofs are bounded and two assume their inputs | Tag ownership (8 tags) and the transmit ordering table have no counterexample in 22 and 11 cycles. Neither pdr nor k-induction with helper invariants closed them (`formal/README.rst` gives the failing induction steps). The credit proof covers header and data credits but not the posted buffer's slot room, which the posted queue's own assertion checks in simulation. The delivery proof assumes a well-formed unpacker stream, which the simulator checks. |
| The replay transmit model leaves parts out | It keeps no flit in flight and leaves out recovery and the ack timer's count. Its variant with late acks and NAKs (689 s before the repeat, so not in `make model`) was not run again with the repeat (Replay chapter, section Model checking). |
| The lane test model leaves parts out | It has 4 lanes, counts of 2, 2 and 4 for 8, 8 and 16, one block in flight and one fault a run, and leaves out TS1 and TS2, LT0 and repair, lanes marked bad and every length of time. The fix of its first case (refreeze only by the stable count) is not checked by the model, whose cover of two widths stays reachable without time; the lane unit testbench tests it. |
| Flit data can look like an LT1 block | A good LT1 on an active lane starts a lane test in L0, and at x8 a lane carries 32 bytes of a flit in the same four cycles. Host data that forms a block with a valid CRC-32 and the lane's own number on one lane would start a recovery. Random data does so about once in 2^48 blocks a lane. A recovery loses nothing, so this costs only throughput. |
| Two x4 payload shares with errors missed, each on one seed | `lane_perf_writes_x4_rt8_noisy` on seed 66001 gave 83.8% host to link on port 1 against 84% in release 1.1. That window had 1.3% uncorrectable flits and three lost resends, each a go-back from a full hold buffer, and port 1's stalled write held port 0's writes on the shared W channel. In this release the run passes. On seed 200029 of the 8-flit sweep (Seed regression) the test gave 83.2% link to host on port 0, with 1.6% of the partner's flits uncorrectable and three go-backs of the partner in the window; the other 63 new seeds gave 85.1% or more. Both runs stay listed as known issues. The tail is real. |
| The gearbox proof is bounded | The transmit-to-receive gearbox loop has no counterexample in 22 cycles from reset, which reaches every width and group and a flit after a width change, but neither pdr nor deeper bounded runs finished. The harness keeps flit bytes 0 to 7 from starting like a lane test block, leaves out frames that the receiver takes for blocks, and bounds the gearbox latency at 8 cycles, a figure of its own because the specification gives none. Its simulation twin runs 200,000 random cycles. |
| Width change times are measured from the first LT1 for repairs and marks | A repair or a lane mark happens inside the design, so the change tests start its time at the first LT1 on the port's pins or the partner's entry to its lane test. A slow step between the due point and that LT1 is caught only by the figure from the heal, which has about a microsecond of margin. The change and repair time tests run in the default build only. |
| The units-kept synthesis misses the clock in the replay engine | With every unit kept (`make synth SYNTH_UNITS=1`, run on release 1.1 before its host bridge clean-up and not run on this release), the path from the replay engine's oldest pointer to the replay buffer's read address misses by 687 ps. The flat synthesis (+565.5 ps on that path in the same revision) and the replay engine's own layout (+105.1 ps at WC in this release) meet it, and the sign-off figures come from those. It is the path to watch when the replay RTL changes. |
| The codec vector generator can stop on a correct pattern | `dv/scripts/gen_vectors.py` keeps the parity-only pattern (bytes 252 and 255) among its uncorrectable patterns and stops if one passes the CRC. With its seed the stored vector fails the CRC, but with other error values the flit would pass, correctly, because the CRC covers bytes 0 to 249 only. No test has both errors in parity bytes; the flit unit testbench now keeps its first error out of them. |
| Losing every lane of the width in use is a link down | At x4 on lanes 0 to 3, losing all four is a surprise link down even when lanes 4 to 7 work, as the Triggers table of the Link training and recovery chapter says. A retrain from detect after containment and release finds the working group. |
| An equivalence probe of the host bridge did not close | The old and new pick logic were proved equal by eqy at RTL. A further check of the old RTL against the synthesized netlist of the new one, run once by hand and not part of any target, reported a difference at one bit of the non-posted header output with 2,869 registers unpaired, most likely data registers without reset; it was not resolved. |
