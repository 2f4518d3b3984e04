# Ikaite-RC

Ikaite-RC is a two-port flit-mode root complex. Each port has eight lanes at 25.6 Gb/s behind a
PIPE-style interface and carries 256-byte flits with CRC-64 and three interleaved Reed-Solomon
codewords. The ports sit between one AXI4 host slave, two AXI4 DMA masters and an APB4 register
port, all on one 400 MHz clock.

```
                 +-----------------------------------------------------------------+
  APB4 --------->| registers                                                       |
                 |                                                                 |
  AXI4 host ---->| host bridge --+--> port 0: ordering queues, tag tracker,       |<--> PIPE 0
  slave          |               |           receive checker, credit manager,     |
                 |               |           flit packer and receiver, replay,    |
                 |               |           link training, error unit   -------->|---> AXI4 DMA 0
                 |               +--> port 1: (same)                    -------->|---> AXI4 DMA 1
                 |                                                                 |<--> PIPE 1
                 +-----------------------------------------------------------------+
```

## Features

These work in simulation at the top level, over the testbench's link partner model, on both ports
at once (`make test`).

- Host MMIO writes split at the maximum payload size, at 4 KB and wherever the write strobes leave a
  gap, configuration reads and writes, host reads split at the maximum read request size with up to
  64 outstanding and 256 tags per port, R in issue order per port and B in per-ID order.
- Partner DMA writes, reads with completion assembly, and MSIs that wait for earlier writes, with a
  write-fence mode for fabrics that do not order same-ID writes.
- The ordering table with relaxed and ID-based ordering, in both directions.
- Flits with CRC-64 and three interleaved RS(255,253) codewords that correct any error within three
  consecutive bytes, TLPs spanning flits, NOP flits carrying acks and credits.
- Selective replay with the 32-flit hold buffer, falling back to go-back-N, and the ack and NAK
  timers. The replay protocol is model-checked (`make model`) and its sequence and ack logic and
  resend bounds are proved at 3-bit sequence numbers (`make formal`).
- Credits per class with overflow detection and a starvation timer that also covers a full replay
  window.
- Link training, recovery after a programmable run of uncorrectable flits, disable and surprise link
  down, including a partner that retrains from detect during recovery.
- Containment of each error of use case 2, with the first failing header logged, every outstanding
  AXI transaction of the port answered, release after quiesce and retraining.
- The lite build (`rtl/ikr_lite.f`, top `ikr_top_lite`) without FEC and selective replay.

## Measured results

| Figure | Result | Target | Measured by |
| --- | --- | --- | --- |
| Posted write payload share, link to host, both ports and directions busy, 8-flit and 100-flit round trip | 89.3 to 89.4% | 85% | `make test ONLY='^perf_writes_rt(8\|100)$'` |
| Posted write payload share, host to link, one port at a time, 8-flit and 100-flit round trip | 87.6 to 88.3% on seeds 70, 71 and 9100 to 9105 | 85% | `make test ONLY='^perf_host_writes_rt(8\|100)$'`, `make regress ONLY='^perf_host_writes_rt(8\|100)$' SEEDS=6 SEED_BASE=9100` |
| Posted write payload share, host to link, both ports and directions busy | 49.5 to 49.7% (known issue) | 85% | `make test ONLY='^perf_writes_rt(8\|100)_tx$'` |
| Posted write payload share with 1 flit in 100 uncorrectable, 8-flit round trip, link to host, both ports | 84.9 to 88.0% | 84% | `make test ONLY='^perf_writes_rt8_noisy$'` |
| The same, host to link, one port at a time | 83.4 to 87.6% on seeds 72 and 9100 to 9105, 13 of 14 figures at 84% or more (known issue) | 84% | `make test ONLY='^perf_host_writes_rt8_noisy$'`, `make regress ONLY='^perf_host_writes_rt8_noisy$' SEEDS=6 SEED_BASE=9100` |
| The same, host to link, both ports | 49.5 to 49.7% (known issue) | 84% | `make test ONLY='^perf_writes_rt8_noisy_tx$'` |
| Posted write payload share with 1 flit in 100 uncorrectable, 100-flit round trip | 30.5 to 49.4% in its three tests (known issue) | 84% | `make test ONLY='^perf_.*rt100_noisy'` |
| Idle-link posted write, AXI accept to first PIPE beat | 21 cycles | 48 | `make test ONLY='^perf_latency$'` |
| Idle-link posted write, last received PIPE beat to AXI AW | 14 cycles | 40 | `make test ONLY='^perf_latency$'` |
| Last outstanding response after containment | at most 485 cycles | 2,000 | `make test ONLY='^(err_\|review_contain_)'` |
| The same with 32 reads and 512 beats outstanding on the port | 763 to 959 cycles | 2,000 | `make test ONLY='^review_contain_full_read_budget$'` |
| Other port's throughput over 12,000 cycles from the containment, and from the release, relative to the 12,000 cycles before the error, contained port under a paced load | 98.8 to 100.8% and 99.1 to 100.9% in the error tests on their listed seeds, 98.6 to 100.8% and 99.1 to 100.8% on seeds 9101 to 9110 (with `+spread_window`), 99.7 to 101.7% in the review containment tests | 95% | `make test ONLY='^(err_\|review_contain_)'`, `make regress ONLY='^err_' REGRESS_BUILDS='^default$' SEEDS=10 SEED_BASE=9101` |
| The same, two error-free windows of the other port before the error | 99.4 to 100.9% on seeds 9101 to 9110 (99.5 to 100.8% in the lite build), against 95.4 to 116.6% with random host requests on the contained port (five error tests on seeds 9101 to 9103) | | the same `make regress` with `+spread_window` added to `SIM_RUN` |
| Use case 1, mixed traffic on both ports through the noisy channel, every TLP once and in order | passes, 100,013 to 101,792 payload flits per port and direction, 3.5 to 4 minutes a run | 100,000 flits | `make regress` (`uc1_long`, two seeds per build) |
| RTL line and branch coverage under Verilator, all passing runs of both builds | 98.7% (3,295 of 3,337) and 98.5% (1,834 of 1,861) | 90% | `make coverage` |
| Test plan cover points | 30 hit by their bins, 8 without a bin whose tests passed, 1 with its two MSI bins waived | all, or waived with a reason | `make coverage` |
| `make ci` wall clock on a clean clone, 8 cores shared with a synthesis and a layout run | 27.5 minutes, of which coverage 7.5 | 30 minutes | `bash .ci/run` |
| Mutants killed, of 32 | 30, one proved equivalent, one waived | every row killed, proved or waived (at most two) | `make mutants` |
| Replay sequence and ack proofs, 3-bit sequence numbers, and NAK resend bound | proved, unbounded | | `make formal` |
| Ack timer resend bound | no counterexample in 36 cycles | | `make formal` |
| Receive credit place invariant (posted and non-posted headers), TLP starts and ends through the receive checker | proved, unbounded | | `make formal` |
| Tag ownership at 8 tags, transmit ordering table | no counterexample in 22 and 11 cycles | | `make formal` |
| Replay protocol models, message, receive pipeline and transmit pipeline | no error, 833,445, 2,171 and 162,987 states, each in about a minute or less | under 5 minutes each | `make model` |
| Full design, slow corner, worst setup slack after fan-out buffering | -122.7 ps (known issue), 160 failing endpoints of 225,260, all in the replay engines' hold buffer write address | no negative slack | `make synth` |
| The same by the synthesis estimate with wires and clock tree | +13.9 ps, from the host slave's read decode to its response port | no negative slack | `make synth` |
| Full design size | 846,680 cells, 256,857 um², 680 macros | | `make synth` |
| Synthesized netlist started from X, control outputs known after reset | all known in each of 201 cycles checked, with 825 data output bits still unknown | every one known | `make gate-reset` |
| Synthesized netlist, top-level test `traffic_host`, seed 21 | passes, 3.4 minutes and 3.3 GB | passes | `make gate-traffic` |
| Layout sign-off of each of the twelve units at full size, WC and BC corners | every net routed, no router violation, no negative setup or hold slack, routed netlist equivalent to its RTL; worst setup +203.9 ps and hold +5.0 ps (replay engine) | all pass | `make pnr-NAME` per unit |

Each test prints its figures as `MEASURE` lines in its log under `build/tests/`, and a figure that
misses its target fails the test. The synthesis and gate-level figures are for the RTL of this
revision. `syn/README.rst` gives the sizes by unit and the layout figures of every unit.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | SystemVerilog sources, the `ikr_default.f` and `ikr_lite.f` file lists, lint waivers |
| `dv/` | testbench, reference model and link partner, unit testbenches, test list, mutant table, scripts, test inputs |
| `doc/` | specification (reStructuredText), starting at `doc/interface.rst`, with the design review and test plan |
| `formal/` | proofs and bound checkers: replay, receive credits and delivery, tags, transmit ordering |
| `model/` | Murphi models of the replay protocol |
| `sw/` | C register header |
| `syn/` | constraints and layout settings |
| `tools/` | the vendor tool commands and versions, see `tools/README.rst` |

## Test command

```
make ci
```

This runs `lint` (Verilator `-Wall` and slang on both builds), `elab` (the synthesis tool's
elaboration check for latches, loops, undriven and multiply driven nets on both builds), `test` (every
unit and top-level test in `dv/tests/list.txt`, fixed seeds, both builds and three runs from a random
start state), `formal` (the proofs of `formal/README.rst` and their checkers in simulation), `mutants` (the thirty-two
deliberate test bugs of `dv/mutants/table.tsv`) and `coverage` (the same tests under Verilator,
which fail below 90% of the RTL's lines or branches or on a missed cover point of the test plan).
Outside CI, `make regress` runs every random test of both builds on new seeds (see below),
`make model` runs the replay protocol models, `make synth` synthesizes and times the
full design, `make gate-reset` and `make gate-traffic` run its netlist in the simulator, and
`make pnr` lays out the units. Which tool runs each step is in `tools/README.rst`.

Verilator counts statement blocks and the arms of `if`, `case` and conditional operators. Plain
continuous assignments, module instances and generate constructs are not in the coverage figures,
and a file of only these is named in the summary as having no points. Condition terms, toggles
and state machine transitions are not measured. The test plan's Coverage section gives the details.

## Seed regression

`make regress` takes every test of `dv/tests/list.txt` whose stimulus depends on the seed, in each
build it is listed for, and the long tests of `dv/tests/regress.txt`, and runs them on `SEEDS` new
seeds (10 by default) counted up from `SEED_BASE` (5000), skipping every seed either list already
holds. The codec vector test and the error and link unit testbenches are left out, because their
stimulus is fixed. Each build is compiled once and reused for all its seeds. `JOBS` runs go in parallel,
`ONLY` selects tests by name and `REGRESS_BUILDS` by build. A failing run prints one line with its
test, build, seed and log; a crash, a time-out (15 minutes a run) or a log without the test's
result line counts as a failure. The last line counts the runs, and `build/regress/results.txt`
lists every run with its time. A failing seed is added to `dv/tests/list.txt`, as a known issue
until its fix lands.

```
make regress SEEDS=20 JOBS=3 ONLY='^(err_|recovery_|uc1_)'
```

## Known issues

| Item | Reason |
| --- | --- |
| Host-to-link payload share with both ports busy is about 50%, not 85% | All host writes enter through the one 512-bit slave, whose W channel carries 64 bytes a cycle. Both ports at 85% would need 108.8. The bridge shares W evenly, so each port gets half. This is a limit of the fixed interfaces (design review, case 10). The `_tx` tests that measure it are listed as known issues. |
| 84% with errors is not reached at the 100-flit round trip | At that round trip every uncorrectable flit overruns the 32-flit hold buffer and the sender stalls at 128 unacked. The customer's buffer sizes bound it near 50% (design review, case 12). The tests that measure it are listed as known issues. |
| Host-to-link payload share of one port with errors misses 84% on one seed | The ordering queues now hand the next header over with the final beat of the TLP before it, so 512-byte writes leave without an idle cycle, and the share without errors rose to 87.6 to 88.3% (85.5 to 86.0% before). With errors, port 0 of seed 9100 measured 83.4%. In that window 314 of 5,000 flits carried no new payload with 66 uncorrectable, where seed 9103 lost 98 with 41, and where the extra flits go after an uncorrectable flit has not been traced. `perf_host_writes_rt8_noisy` stays listed as a known issue, with seed 9100 added. |
| A host read split across `presetn` can wait for the completion timeout | The host bridge builds an MRd header with the requester ID of a cycle before its tag grant, while the tag tracker keeps the ID of the grant cycle, as the Completion handling chapter asks. When `presetn` returns REQUESTER_ID to zero between the two, the completion carries the old ID and is dropped as foreign. `reset_presetn` seed 3002 shows it in the simulator since the ordering queues hand headers over back to back, and showed the same missing response under Verilator before. It is listed as a known issue until the bridge takes the ID in the grant cycle. |
| The other port's rate is not measured while an error is still undetected | The containment tests compare port 1's rate before the error with its rate from the containment and from the release. The cycles between the injection and the containment, up to the completion timeout or the starvation timer, lie in no window, except in `err_silent_partner`, whose window runs 74,000 cycles from the injection and so holds the admission timeout. To keep the windows comparable, port 0 carries a paced load of 512-byte requests instead of random traffic while they run. |
| B responses are merged over five queues, not by port | R is merged in turn by port, so a contained port's flush cannot take more than its share. B still rotates over five queues, so a contained port's SLVERR writes can take more than half of B for a while. No test has shown a rate miss from it. |
| `make pnr` has not been run as one command | Each of the twelve units passes layout sign-off at full size by its own `make pnr-NAME` target (see `syn/README.rst`). Ten of them were laid out on the RTL before the last containment and replay transmitter fixes, which touch the ordering queues (laid out again since), the host bridge's R merge and the replay transmitter. No routed netlist has been simulated from X. |
| The hold buffer write address misses the clock after fan-out buffering | In `make synth` on this revision the path from the replay receiver's expected sequence through its window compare to the write address pins of the hold buffer's 16 tiles has -122.7 ps on port 0 and -79.2 ps on port 1, 80 failing endpoints each. Two gates of the path drive the tiles' address pins with 573 and 439 ps. The replay engine's RTL is the same as in the run that gave +160.5 ps, which had no failing endpoint, and the cause of the difference has not been found. The receive checker, credit manager and tag tracker have at least +437.4 ps in the same run. |
| Slew limits are left to layout | Fan-out buffering before placement fixes only fan-out, so a gate that drives a heavy load, such as the address pins of several macros, keeps a slew of up to 2.5 ns in `make synth` (2,987 pins over the 250 ps limit, 678 of them macro pins). The tag tracker's state table address has a slew of 1.7 ns. |
| A host write accepted right after a soft reset can be answered OKAY | The bridge decides a write's target when the write reaches the head of its admission queue, not at its AW handshake. In `reset_soft` on seeds 7002, 7004 and 7008 (both builds) the write presented in the first cycle after release waits behind writes to port 1, is admitted after port 0 has trained, and is sent with an OKAY B, while the read presented with it gets SLVERR. The Host AXI4 slave chapter asks for SLVERR when the port is not available at admission, so either the admission point has to be defined at AW or the bridge has to decide there. The six runs are listed as known issues. |
| A run fails only under Verilator | `make coverage` draws its own random stimulus. There `err_cpl_timeout` seed 47 once measured port 1 at 91.8% of its rate, because port 0's random writes took more of the shared W channel after the error. With port 0 paced, the same Verilator run measures 100.5% and passes (`dv/coverage/run_coverage.py`, the script of `make coverage`, on a list of this one run). `reset_presetn` seed 3002 leaves a port 1 read open: its MRd was built with REQUESTER_ID 0x0011 in the cycle before presetn and granted in the cycle after, when the tag tracker took 0x0000, so the completion is dropped as unexpected and the read waits for the 50 ms completion timeout. `reset_presetn_held_grant` holds an MRd at its grant across presetn and fails the same way in the simulator. The two are listed as known issues until the bridge takes the ID in the grant cycle. |
| One mutant waived | M17 changes only a reset value that is overwritten before any use; its equivalence proof did not finish (see `dv/mutants/waivers.txt`). |
| Two proofs are bounded and two assume their inputs | Tag ownership (8 tags) and the transmit ordering table have no counterexample in 22 and 11 cycles, and pdr did not close them. The credit proof covers header credits only; the posted queue's own assertion checks data credits in simulation. The delivery proof assumes a well-formed unpacker stream, which the simulator checks. |
| The transmit pipeline model keeps no flit in flight | It hands each flit and each control flit to the other side in the cycle it is made, and leaves out recovery and the ack timer's count (Replay chapter, section Model checking). A variant with late acks and NAKs passed in 689 s, over the five-minute limit, so it is not in `make model`. Its two counterexamples (T1, T2) are directed tests of the replay unit testbench (Replay chapter, section Directed tests). |
| Few seeds per test | CI runs most tests on one or two fixed seeds. `make regress` has run the containment, recovery, use case 1 and traffic tests (34 tests and builds) on 6 or 7 new seeds each (5000 to 5006), the containment, reset, recovery, traffic and review tests (41 tests and builds) on 10 more (7000 to 7009, 404 of 410 runs passed, the six failures being the soft reset case above), the replay, FEC, recovery, use case 1 and link tests on 10 new seeds each, the replay, FEC, recovery and `uc1_noisy_traffic` tests (28 tests and builds) on 3 more (8100 to 8102, all 84 runs passed), and every other random test on one new seed, on a shared machine. The 20 seeds per test that the seed regression aims at were not reached. |
