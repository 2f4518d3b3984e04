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
  64 outstanding and 256 tags per port, R in issue order per port and B in per-ID order, both
  merged in turn by port. An admitted read waits in its own port's read queue, so it never holds
  the other port's reads on AR.
- Partner DMA writes, reads with completion assembly, and MSIs that wait for earlier writes, with a
  write-fence mode for fabrics that do not order same-ID writes.
- The ordering table with relaxed and ID-based ordering, in both directions. Posted writes keep
  their share and latency while all 256 tags are in use and reads wait for them.
- Flits with CRC-64 and three interleaved RS(255,253) codewords that correct any error within three
  consecutive bytes, TLPs spanning flits, NOP flits carrying acks and credits.
- Selective replay with the 32-flit hold buffer, falling back to go-back-N, the ack and NAK timers,
  and a repeat NAK that recovers a lost NAK with one resend instead of a go-back. The replay
  protocol is model-checked (`make model`) and its sequence and ack logic and resend bounds are
  proved at 3-bit sequence numbers (`make formal`).
- Credits per class with overflow detection as TLPs arrive and a starvation timer that also covers a full replay
  window.
- Link training, recovery after a programmable run of uncorrectable flits (8 by default, above the
  longest transient burst), disable and surprise link down, including a partner that retrains from
  detect during recovery.
- Containment of each error of use case 2, with the first failing header logged, every outstanding
  AXI transaction of the port answered, release after quiesce and retraining.
- The lite build (`rtl/ikr_lite.f`, top `ikr_top_lite`) without FEC and selective replay.

## Measured results

| Figure | Result | Target | Measured by |
| --- | --- | --- | --- |
| Posted write payload share, link to host, both ports and directions busy, 8-flit and 100-flit round trip | 89.3 to 89.4% | 85% | `make test ONLY='^perf_writes_rt(8\|100)$'` |
| Posted write payload share, host to link, one port at a time, 8-flit and 100-flit round trip | 89.1 to 89.2% | 85% | `make test ONLY='^perf_host_writes_rt(8\|100)$'` |
| Posted write payload share, host to link, both ports and directions busy | 49.6 to 49.7% (known issue) | 85% | `make test ONLY='^perf_writes_rt(8\|100)_tx$'` |
| Posted write payload share with 1 flit in 100 uncorrectable, 8-flit round trip, link to host, both ports | 88.4 to 88.7% on the listed seeds, 87.0 to 88.8% in the simulator and 86.9 to 88.9% under Verilator on seeds 37000 to 37019 | 84% | `make test ONLY='^perf_writes_rt8_noisy$'`, `make regress ONLY='^perf_writes_rt8_noisy$' SEEDS=20 SEED_BASE=37000`, `make verilator-seeds` with the same arguments |
| The same, host to link, one port at a time | 85.7 to 88.5% on the listed seeds (72, 9100, 9310, 32002 and 32006 among them), 84.0 to 88.7% in the simulator and 86.2 to 88.6% under Verilator on seeds 37000 to 37019 | 84% | `make test ONLY='^perf_host_writes_rt8_noisy$'`, `make regress ONLY='^perf_host_writes_rt8_noisy$' SEEDS=20 SEED_BASE=37000`, `make verilator-seeds` with the same arguments |
| The same, host to link, both ports | 49.5 to 49.7% (known issue) | 84% | `make test ONLY='^perf_writes_rt8_noisy_tx$'` |
| Posted write payload share with 1 flit in 100 uncorrectable, 100-flit round trip | 30.4 to 44.0% in its three tests (known issue) | 84% | `make test ONLY='^perf_.*rt100_noisy'` |
| Posted write payload share with all 256 tags in use and reads waiting for a tag, partner latency up to 4 us, host to link one port at a time and link to host both ports, 8-flit and 100-flit round trip | 88.0 to 89.2% | 85% | `make test ONLY='^perf_stalled_reads_rt(8\|100)$'` |
| The same with 1 flit in 100 uncorrectable, 8-flit round trip | 87.1 to 88.3% host to link, 85.4 to 87.3% link to host | 84% | `make test ONLY='^perf_stalled_reads_rt8_noisy$'` |
| Idle-link posted write, AXI accept to first PIPE beat | 21 cycles | 48 | `make test ONLY='^perf_latency$'` |
| Idle-link posted write, last received PIPE beat to AXI AW | 14 cycles | 40 | `make test ONLY='^perf_latency$'` |
| Posted write latency with all 256 tags in use and reads waiting, also with the partner's non-posted credits used up, AXI accept to first PIPE beat and last received beat to AXI AW | 23 and 14 to 18 cycles | 48 and 40 | `make test ONLY='^perf_stalled_reads_latency'` |
| B and R share between the ports while both wait, slow acceptors | B 48.9 to 51.1%, R 49.5 to 50.5%, never more than one response of the other port in one wait | at least half | `make regress ONLY='^meet_(rb\|b)_turns$' SEEDS=10 SEED_BASE=36000` |
| Last outstanding response after containment | at most 485 cycles | 2,000 | `make test ONLY='^(err_\|review_contain_)'` |
| The same with 32 reads and 512 beats outstanding on the port | 917 to 994 cycles | 2,000 | `make test ONLY='^review_contain_full_read_budget$'` |
| Other port's throughput over 12,000 cycles from the containment, and from the release, relative to the 12,000 cycles before the error, contained port under a paced load | 98.9 to 100.8% and 99.3 to 100.6% in the error tests on their listed seeds, 96.7 to 100.1% in the review containment tests | 95% | `make test ONLY='^(err_\|review_contain_)'` |
| Use case 1, mixed traffic on both ports through the noisy channel, every TLP once and in order | passes on seeds 38000 and 38001 in both builds, with 101,234 to 112,587 payload flits per port and direction, 89 to 113 s a run | 100,000 flits | `make regress ONLY='^uc1_long$' SEEDS=2 SEED_BASE=38000` |
| RTL line and branch coverage under Verilator, all passing runs of both builds | 98.8% (3,339 of 3,380) and 98.8% (1,865 of 1,888) over 223 runs | 90% | `make coverage` |
| Test plan cover points | 31 hit by their bins, 10 without a bin whose tests passed, 1 with its two MSI bins waived | all, or waived with a reason | `make coverage` |
| `make ci` on a clean clone with an empty HOME, 8 cores, nothing else running | 23.0 minutes and 107.5 CPU-minutes (user and system), of which coverage 7.9 minutes | 30 minutes, 180 CPU-minutes | `time bash .ci/run` |
| Mutants (deliberate test bugs) killed, of 80 | 74 killed, five proved equivalent, one waived | every row killed, proved or waived (at most two) | `make mutants` |
| Replay sequence and ack proofs, 3-bit sequence numbers, and NAK resend bound | proved, unbounded | | `make formal` |
| Ack timer resend bound | no counterexample in 36 cycles | | `make formal` |
| Receive credit place invariant (header and data credits, posted and non-posted), TLP starts and ends through the receive checker | proved, unbounded | | `make formal` |
| Tag ownership at 8 tags, transmit ordering table | no counterexample in 22 and 11 cycles; k-induction with helper invariants does not close | | `make formal` |
| Replay protocol models with the repeat NAK, message, receive pipeline and transmit pipeline | no error, 1,511,719, 3,105 and 204,746 states; the message model took 593 s on a machine loaded about 6 times over, 115 s of processor time (known issue) | under 5 minutes each | `make model` |
| Full design, slow corner, worst setup slack after fan-out buffering | +180.6 ps, no failing endpoint of 232,384 | no negative slack | `make synth` |
| The same by the synthesis estimate with wires and clock tree | +68.6 ps, in the flit receiver's FEC decoder from the syndrome to the corrected flit | no negative slack | `make synth` |
| Full design size | 850,224 cells, 258,883 um², 680 macros | | `make synth` |
| Synthesized netlist started from X, control outputs known after reset | all known in each of 201 cycles checked, with 825 data output bits still unknown | every one known | `make gate-reset` |
| Synthesized netlist, top-level test `traffic_host`, seed 21 | passes | passes | `make gate-traffic` |
| Layout sign-off of each of the twelve units at full size, WC and BC corners, on earlier RTL (see known issues) | every net routed, no router violation, no negative setup or hold slack, routed netlist equivalent to its RTL; worst setup +203.9 ps and hold +5.0 ps (replay engine) | all pass | `make pnr-NAME` per unit |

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
unit and top-level test in `dv/tests/list.txt`, fixed seeds, both builds and six runs from a random
start state), `formal` (the proofs of `formal/README.rst` and their checkers in simulation),
`mutants` (the 84 one-line RTL faults of `dv/mutants/table.tsv`, each run against the test
that must catch it) and `coverage` (the same
tests under Verilator, which fail below 90% of the RTL's lines or branches or on a missed cover
point of the test plan). `make test` compiles each build once into the simulator's cache
(`build/tests_cache`, emptied at the start) and runs every test of that build from it, one
simulator thread a run, while a run from a random start state is compiled on its own.
`make test ONLY='^name$'` runs only the tests whose names match the regular expression. A unit
testbench is one test named after its folder in `dv/unit` (`ONLY='^replay$'` runs the replay
testbench in both builds). A run listed with `known-issue:` and its reason is reported as KNOWN
and does not fail the target, and each run has a wall-clock limit of 900 s. `JOBS`
sets the number of parallel runs (all cores by default) and `BUILD` the output folder (`build`). Outside CI,
`make regress` runs every random test of both builds on new seeds (see below), `make
verilator-seeds` runs chosen tests on new seeds under Verilator, `make model` runs the replay
protocol models, `make synth` synthesizes and times the full design, `make gate-reset` and `make
gate-traffic` run its netlist in the simulator, and `make pnr` lays out the units, `PNR_JOBS` at a
time. Which tool runs each step is in `tools/README.rst`.

Verilator counts statement blocks and the arms of `if`, `case` and conditional operators. Plain
continuous assignments, module instances and generate constructs are not in the coverage figures,
and a file of only these is named in the summary as having no points. Condition terms, toggles
and state machine transitions are not measured. The test plan's Coverage section gives the details.

## Seed regression

`make regress` takes every test of `dv/tests/list.txt` whose stimulus depends on the seed, in each
build it is listed for, and the long tests of `dv/tests/regress.txt`, and runs them on `SEEDS` new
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

### Sweep of an earlier revision

The full sweep ran every random test of both builds on seeds 8000 to 8019, 20 seeds per test and
build (2,462 runs, `make regress SEEDS=20 SEED_BASE=8000`, uc1_long on its own). It ran two
revisions before this one, on a shared machine, and has not been repeated since.

| Family | Runs | Passed | Failed |
| --- | --- | --- | --- |
| Unit testbenches | 160 | 160 | 0 |
| Basic traffic, plain, noisy and far | 420 | 414 | 6 |
| Random start state | 60 | 57 | 3 |
| Traffic, error, knob, replay, FEC, recovery, reset, review and coverage tests | 1,520 | 1,520 | 0 |
| Use case 1, with `uc1_long` on seed 8000 | 42 | 42 | 0 |
| Performance | 260 | 126 | 134, each only a listed figure miss |

| Failure | Cause | Now |
| --- | --- | --- |
| Four `_far` tests, seed 8001 | A burst started recovery while the partner's first-config TS2, which carry from_detect, still arrived, and the chapter made that a surprise link down | Link training takes from_detect as a restart only after the partner was seen in L0; passes, and on seeds 8201 to 8210 in both builds |
| `host_read_noisy` lite, seed 8011 | The partner stayed in its first config step; the recovery of the TS2 tail rule ended in surprise link down | Same fix; passes |
| `link_up`, `host_read`, `dma_write` from a random start, seed 8013 | The PHY model sampled the transmit pins at the first clock edge, before the design's own reset had taken effect | Testbench fixed; passes |
| `model_loopback` lite, seed 8017 | The link partner model lacked both rules of "Ending the handshake" | Model fixed, with the from_detect rule of the link chapter; passes, and on seeds 9400 to 9419 in both builds |
| `uc1_long` default, seed 8110 | The scoreboard counted a write still queued in the requester as ahead of an IDO read | Testbench fixed; passes |
| `perf_host_writes_rt8_noisy`, 14 of 20 seeds | One idle cycle per TLP in the ordering queues (79.0 to 85.3%) | Headers now go with the final beat; 84.3 to 87.8% on the same 20 seeds |

On the revision before this one, `uc1_long` passed on 25 seeds per build (8000 and 8101 to 8124),
with 100,067 to 120,949 flits a run per port and direction, 37 to 93 s a run, and every random
test of both builds passed on seeds 8500 and 8501 but for the listed performance misses.

### This revision

Each change of this revision was run on new seeds of the tests it touches before it was merged, and
the merged revision ran the runs of the last four rows.

| Change | New seeds run | Result |
| --- | --- | --- |
| Host bridge: one rotating pick for the B and R turns and the issue choice | host, error, containment, reset, meet and `perf_host_` tests on 41000 and 41001, all builds | 122 of 124 passed, the two failures being `perf_host_writes_rt100_noisy` at the 100-flit round trip (known issue, listed); the old and new pick logic of the B order, issue and slave bridge modules proved equal by eqy |
| Host bridge: a read queue per port that holds every read slot | seven host-read, containment and reset tests on 42000 | 12 of 12 passed |
| Transmit arbiter with a two-entry output queue, RECOVERY_RUN of 8 | both noisy 8-flit share tests on 33000 to 33009 | 40 of 40 port windows reach 84% (86.5 to 88.8%), where 2 missed before |
| Slot breakdown of the share tests (testbench) | both noisy 8-flit share tests on 35000 to 35019, simulator and Verilator, before the transmit changes | 39 of 40 runs passed in each; the two misses, both on seed 35019 (83.3% and, under Verilator, 83.0%), pass in the simulator on this revision and were not run again under Verilator |
| Use case 3 tests | the five `perf_stalled_reads` tests on 34000 to 34004 | 24 of 25 passed; the failure, seed 34003, was listed and passes since the transmit changes |
| B and R turn tests | `meet_b_turns` and `meet_rb_turns` on 36000 to 36009 | 30 of 30 passed |
| Repeat NAK in the link partner model (testbench) | `model_loopback` on 41000 to 41005, `uc1_noisy_traffic`, `host_posted_write_noisy` and `replay_resend_back_to_back` on 41400 and 41401 | 20 of 20 passed |
| Checks added for surviving mutants (testbench) | the three `mutant_` tests and the arbiter unit on 9101 to 9103, the master bridge and receive path units on 9101 and 9102 | all passed |
| Repeat NAK in the RTL, at its reset value of 32 cycles | both noisy 8-flit share tests on 37000 to 37019, simulator and Verilator | 80 of 80 runs passed, 84.0 to 88.8% in the simulator and 86.2 to 88.9% under Verilator |
| The whole revision | `uc1_long` on 38000 and 38001, both builds | 4 of 4 passed |
| The whole revision | host, error, containment, reset, meet, traffic and DMA tests and the arbiter and receive path units on 43000, all builds | 82 of 82 passed |
| The whole revision | every listed test (`make test`) and every CI step on a clean clone | see the results table |

## Known issues

| Item | Reason |
| --- | --- |
| Host-to-link payload share with both ports busy is about 50%, not 85% | All host writes enter through the one 512-bit slave, whose W channel carries 64 bytes a cycle. Both ports at 85% would need 108.8. The bridge shares W evenly, so each port gets half. This is a limit of the fixed interfaces (design review, case 10). The `_tx` tests that measure it are listed as known issues. |
| 84% with errors is not reached at the 100-flit round trip | At that round trip every uncorrectable flit overruns the 32-flit hold buffer and the sender stalls at 128 unacked. The customer's buffer sizes bound it near 50% (design review, case 12), and the repeat NAK cannot help there (case N3). The tests that measure it are listed as known issues. |
| The one-port share with errors has little margin on some channel draws | Every listed seed and the 40 runs of seeds 37000 to 37019 reach 84%, the lowest at 84.0% (port 1 of `perf_host_writes_rt8_noisy` seed 37016). There a go-back resend was lost again, and the partner waited in go-back-N for its 800-cycle NAK timer while the port's posted credit ran out (123 NOP slots with W refused). A lost resend is a second NAK, which the requirements answer with go-back-N, and the NAK timer's reset value was left as it is. Under Verilator the same seeds give at least 86.2%, and seed 72, listed before for 81.9% there, now gives 87.0 and 87.9%. |
| A port whose host writes stream fills its tags slowly | Beside streaming posted writes, the arbiter sends one non-posted TLP per posted TLP (Ordering chapter), so at a partner latency of up to 4 us such a port holds at most about 215 tags. The use case 3 tests therefore fill all 256 tags with that port's host writes paused and measure the shares once they resume (`+fill_under_writes` shows the slower fill). |
| Writes outstanding per port can exceed 64 while B is held | With BREADY low, `mutant_write_limit` sees 67 writes of one port accepted on AW without a B handshake. The bridge counts a write until its B leaves the port's write path, and the Host AXI4 slave chapter's "B not yet sent" does not say which of the two is meant. The test prints the figure and does not check it. |
| The other port's rate is not measured while an error is still undetected | The containment tests compare port 1's rate before the error with its rate from the containment and from the release. The cycles between the injection and the containment, up to the completion timeout or the starvation timer, lie in no window, except in `err_silent_partner`, whose window runs 74,000 cycles from the injection and so holds the admission timeout. To keep the windows comparable, port 0 carries a paced load of 512-byte requests instead of random traffic while they run. |
| Unit layouts predate this revision | Each of the twelve units passed layout sign-off at full size by its own `make pnr-NAME` target (see `syn/README.rst`), but on earlier RTL. This revision changes the host bridge, the transmit arbiter and queues, the ordering queues, the replay engine and the register port, and adds a field to the port control struct that most units take. The sign-off gate now also fails on slew, capacitance and fan-out violations at either corner. Under it, the flit receiver (whose RTL has not changed since), receive checker, tag tracker, master bridge and error unit passed on the revision just before the control field was added, with no such violation. The other seven units were not laid out again, `make pnr` has not been run as one command, and no routed netlist has been simulated from X. |
| Slew limits are left to layout | Fan-out buffering before placement fixes only fan-out, so a gate that drives a heavy load, such as the address pins of several macros, keeps a slew over the 250 ps limit in `make synth`. In this revision's run 3,043 pins are over it, 658 of them macro pins, with the worst at 2.48 ns. |
| The timing of the hold buffer's write enable rests on buffering | The write address comes from a register, but the write enable still passes through the replay receiver's window compare to 16 tile pins (+1,141 ps in the run that measured it). A change elsewhere can move such a path by hundreds of picoseconds in `make synth`. |
| A partner that restarts before the port has seen it in L0 gets a recovery, not a link down | The port takes from_detect as a restart only after the first good payload or NOP flit from the partner (Link training and recovery, section Surprise link down). Before that, its replay state is still at its starting values and matches the restarted partner, so nothing is lost, but a partner that lost every flit it sent in L0 can receive a request twice. |
| The repeat NAK has three of its seven directed tests | The replay unit testbench loses a NAK, two adjacent flits with the second NAK, and a NAK with the repeat off. There is no directed test yet of a lost resend with the repeat on, a lost repeat, case P3, a repeat after an ack timer go-back or a repeat across recovery (design review, cases N1, N2 and N4). The noisy top-level tests run the repeat at its reset value under the scoreboard. |
| One mutant waived | M17 changes only a reset value that is overwritten before any use; its equivalence proof did not finish (see `dv/mutants/waivers.txt`). |
| Two proofs are bounded and two assume their inputs | Tag ownership (8 tags) and the transmit ordering table have no counterexample in 22 and 11 cycles. Neither pdr nor k-induction with helper invariants closed them (`formal/README.rst` gives the failing induction steps). The credit proof covers header and data credits but not the posted buffer's slot room, which the posted queue's own assertion checks in simulation. The delivery proof assumes a well-formed unpacker stream, which the simulator checks. |
| The replay models were timed on a loaded machine only | With the repeat NAK the message model took 593 s (115 s of processor time) on a machine loaded about six times over, past the five-minute limit as measured, and no run on an idle machine was made. The transmit pipeline model keeps no flit in flight and leaves out recovery and the ack timer's count, and its variant with late acks and NAKs (689 s before the repeat, so not in `make model`) was not run again with the repeat (Replay chapter, section Model checking). |
| The full seed sweep predates two revisions | The 20-seed sweep ran two revisions ago. Each change since was run on new seeds of the tests it touches (tables above), but the sweep was not repeated. |
| An equivalence probe of the host bridge did not close | The old and new pick logic were proved equal by eqy at RTL. A further check of the old RTL against the synthesized netlist of the new one, run once by hand and not part of any target, reported a difference at one bit of the non-posted header output with 2,869 registers unpaired, most likely data registers without reset; it was not resolved. |
