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
  64 outstanding and 256 tags per port, R in issue order per port and B in per-ID order, both merged in turn by port.
- Partner DMA writes, reads with completion assembly, and MSIs that wait for earlier writes, with a
  write-fence mode for fabrics that do not order same-ID writes.
- The ordering table with relaxed and ID-based ordering, in both directions.
- Flits with CRC-64 and three interleaved RS(255,253) codewords that correct any error within three
  consecutive bytes, TLPs spanning flits, NOP flits carrying acks and credits.
- Selective replay with the 32-flit hold buffer, falling back to go-back-N, and the ack and NAK
  timers. The replay protocol is model-checked (`make model`) and its sequence and ack logic and
  resend bounds are proved at 3-bit sequence numbers (`make formal`).
- Credits per class with overflow detection as TLPs arrive and a starvation timer that also covers a full replay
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
| The same, host to link, one port at a time | 84.3 to 87.8% on seeds 72 and 8000 to 8019, 83.4 and 83.9% on port 0 of seeds 9100 and 9310, and 81.9% on port 0 of seed 72 under Verilator's own stimulus in `make coverage` (known issue) | 84% | `make test ONLY='^perf_host_writes_rt8_noisy$'`, `make regress ONLY='^perf_host_writes_rt8_noisy$' SEEDS=20 SEED_BASE=8000` |
| The same, host to link, both ports | 49.5 to 49.7% (known issue) | 84% | `make test ONLY='^perf_writes_rt8_noisy_tx$'` |
| Posted write payload share with 1 flit in 100 uncorrectable, 100-flit round trip | 30.5 to 49.4% in its three tests (known issue) | 84% | `make test ONLY='^perf_.*rt100_noisy'` |
| Idle-link posted write, AXI accept to first PIPE beat | 21 cycles | 48 | `make test ONLY='^perf_latency$'` |
| Idle-link posted write, last received PIPE beat to AXI AW | 14 cycles | 40 | `make test ONLY='^perf_latency$'` |
| Last outstanding response after containment | at most 485 cycles | 2,000 | `make test ONLY='^(err_\|review_contain_)'` |
| The same with 32 reads and 512 beats outstanding on the port | 763 to 1,020 cycles | 2,000 | `make test ONLY='^review_contain_full_read_budget$'` |
| Other port's throughput over 12,000 cycles from the containment, and from the release, relative to the 12,000 cycles before the error, contained port under a paced load | 98.8 to 100.8% and 99.1 to 100.9% in the error tests on their listed seeds, 98.6 to 100.8% and 99.1 to 100.8% on seeds 9101 to 9110 (with `+spread_window`), 99.7 to 101.7% in the review containment tests | 95% | `make test ONLY='^(err_\|review_contain_)'`, `make regress ONLY='^err_' REGRESS_BUILDS='^default$' SEEDS=10 SEED_BASE=9101` |
| The same, two error-free windows of the other port before the error | 99.4 to 100.9% on seeds 9101 to 9110 (99.5 to 100.8% in the lite build), against 95.4 to 116.6% with random host requests on the contained port (five error tests on seeds 9101 to 9103) | | the same `make regress` with `+spread_window` added to `SIM_RUN` |
| Use case 1, mixed traffic on both ports through the noisy channel, every TLP once and in order | passes on 25 seeds per build, 100,067 to 120,949 payload flits per port and direction, 37 to 93 s a run | 100,000 flits | `make regress ONLY='^uc1_long$'` |
| RTL line and branch coverage under Verilator, all passing runs of both builds | 98.8% (3,356 of 3,397) and 98.7% (1,870 of 1,894) over 205 runs | 90% | `make coverage` |
| Test plan cover points | 31 hit by their bins, 8 without a bin whose tests passed, 1 with its two MSI bins waived | all, or waived with a reason | `make coverage` |
| `make ci` wall clock on a clean clone, 8 cores, nothing else running | 24.1 minutes, of which coverage 7.0 | 30 minutes | `bash .ci/run` |
| Mutants killed, of 32 | 30, one proved equivalent, one waived | every row killed, proved or waived (at most two) | `make mutants` |
| Replay sequence and ack proofs, 3-bit sequence numbers, and NAK resend bound | proved, unbounded | | `make formal` |
| Ack timer resend bound | no counterexample in 36 cycles | | `make formal` |
| Receive credit place invariant (posted and non-posted headers), TLP starts and ends through the receive checker | proved, unbounded | | `make formal` |
| Tag ownership at 8 tags, transmit ordering table | no counterexample in 22 and 11 cycles | | `make formal` |
| Replay protocol models, message, receive pipeline and transmit pipeline | no error, 833,445, 2,171 and 162,987 states, each in about a minute or less | under 5 minutes each | `make model` |
| Full design, slow corner, worst setup slack after fan-out buffering | +210.7 ps, no failing endpoint of 225,272 | no negative slack | `make synth` |
| The same by the synthesis estimate with wires and clock tree | +8.3 ps, from the flit packer's region builder to the credit manager's transmit credit room | no negative slack | `make synth` |
| Full design size | 844,183 cells, 256,742 um², 680 macros | | `make synth` |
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

### Results

The full sweep ran every random test of both builds on seeds 8000 to 8019, 20 seeds per test and
build (2,462 runs, `make regress SEEDS=20 SEED_BASE=8000`, uc1_long on its own). It ran on the
revision before the host bridge, ordering queue, receive credit, replay receiver and link training
changes of the table below, on a shared machine.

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

`uc1_long` passed on 25 seeds per build (8000 and 8101 to 8124, one run fixed as above), with
100,461 to 103,019 flits a run from the partner to the port and 115,321 to 120,949 from the port
in the default build, and 100,067 to 104,778 and 103,080 to 111,263 in the lite build, 37 to 93 s a
run (`make regress ONLY='^uc1_long$'`).

Each change made after the sweep was run on new seeds of the tests it touches before it was
merged, and the merged revision ran every random test of both builds on seeds 8500 and 8501 (300
runs, `make regress SEEDS=2 SEED_BASE=8500`, uc1_long left out): 288 passed, and the 12 failures
are the six listed performance tests at their known figures.

| Change | New seeds run | Result |
| --- | --- | --- |
| Host bridge: availability sampled at the handshake, B in turn by port, requester ID taken in the grant cycle | `reset_soft` 7100 to 7109, both builds; host, traffic, containment, reset and recovery tests on 7200 to 7202 and 7300 and 7301 | 215 of 215 passed |
| Ordering queues: next header with the final beat | host-to-link performance tests on 9100 to 9105; containment, traffic, recovery and `uc1_noisy_traffic` on 9101 to 9103; `reset_presetn` 9100 to 9109 | all passed but `perf_host_writes_rt8_noisy` 9100 (known issue) |
| Receive credits counted at the checker's input, tag flush of any length | receive path and tag tracker units, error, review, traffic and DMA tests on 7100 to 7102 | 121 of 123 passed, the two failures being the old rate check, since replaced |
| Replay receiver write address | replay, FEC, recovery, `uc1_noisy_traffic` and performance tests on 9310 and 9311 | all passed but listed performance figures and `perf_host_writes_rt8_noisy` 9310 (known issue) |
| Link training from_detect rule | the four `_far` tests on 8201 to 8210 in both builds; recovery, link, `uc1_noisy_traffic` and replay tests on 8301 to 8303 | 173 of 173 passed |
| Containment rate windows and paced load (testbench) | every error test on 9101 to 9113, the review containment tests on 9101 to 9110 | all passed |
| Link partner model: both rules of ending the handshake and the from_detect rule (testbench) | `model_loopback` on 9400 to 9419 in both builds; link, noisy, `_far`, recovery and `uc1_noisy_traffic` tests on 9400 to 9403 in both builds | 120 of 120 passed |
| Replay transmit directed tests T1 and T2 (testbench) | replay unit tests on 8100 to 8109 in both builds; replay, FEC, recovery and `uc1_noisy_traffic` on 8100 to 8102 | all passed |

## Known issues

| Item | Reason |
| --- | --- |
| Host-to-link payload share with both ports busy is about 50%, not 85% | All host writes enter through the one 512-bit slave, whose W channel carries 64 bytes a cycle. Both ports at 85% would need 108.8. The bridge shares W evenly, so each port gets half. This is a limit of the fixed interfaces (design review, case 10). The `_tx` tests that measure it are listed as known issues. |
| 84% with errors is not reached at the 100-flit round trip | At that round trip every uncorrectable flit overruns the 32-flit hold buffer and the sender stalls at 128 unacked. The customer's buffer sizes bound it near 50% (design review, case 12). The tests that measure it are listed as known issues. |
| Host-to-link payload share of one port with errors misses 84% on some channel draws | Port 0 of seeds 9100 and 9310 measures 83.4 and 83.9%. On seed 9100 its 314 slots without new payload over 5,000 flits are 62 selective resends, 138 go-back resends after three lost resends, 77 slots in two recoveries started by bursts, and 37 NOPs. A lost resend means a flit NAKed twice, which the requirements answer with go-back-N, and each such go-back costs about 46 slots at the 32-flit hold buffer. The replay engine spends no slot the Replay chapter lets it save. Both seeds are listed as known issues, and so is seed 72 under Verilator, whose own stimulus gives port 0 81.9% there. |
| The other port's rate is not measured while an error is still undetected | The containment tests compare port 1's rate before the error with its rate from the containment and from the release. The cycles between the injection and the containment, up to the completion timeout or the starvation timer, lie in no window, except in `err_silent_partner`, whose window runs 74,000 cycles from the injection and so holds the admission timeout. To keep the windows comparable, port 0 carries a paced load of 512-byte requests instead of random traffic while they run. |
| Unit layouts predate this revision | Each of the twelve units passed layout sign-off at full size by its own `make pnr-NAME` target (see `syn/README.rst`), but on earlier RTL. This revision changes the host bridge, the transmit streamer and arbiter, the receive checker, credit manager and tag state pipeline, the replay receiver and link training, and none of these was laid out again. `make pnr` has not been run as one command, and no routed netlist has been simulated from X. |
| Slew limits are left to layout | Fan-out buffering before placement fixes only fan-out, so a gate that drives a heavy load, such as the address pins of several macros, keeps a slew of up to 2.48 ns in `make synth` (2,883 pins over the 250 ps limit, 292 of them macro pins). |
| The timing of the hold buffer's write enable rests on buffering | The write address now comes from a register, but the write enable still passes through the replay receiver's window compare to 16 tile pins (+1,141 ps in the run that measured it). An earlier state of this revision showed that a change elsewhere can move such a path by hundreds of picoseconds in `make synth`. |
| A partner that restarts before the port has seen it in L0 gets a recovery, not a link down | The port takes from_detect as a restart only after the first good payload or NOP flit from the partner (Link training and recovery, section Surprise link down). Before that, its replay state is still at its starting values and matches the restarted partner, so nothing is lost, but a partner that lost every flit it sent in L0 can receive a request twice. |
| One mutant waived | M17 changes only a reset value that is overwritten before any use; its equivalence proof did not finish (see `dv/mutants/waivers.txt`). |
| Two proofs are bounded and two assume their inputs | Tag ownership (8 tags) and the transmit ordering table have no counterexample in 22 and 11 cycles, and pdr did not close them. The credit proof covers header credits only; the posted queue's own assertion checks data credits in simulation. The delivery proof assumes a well-formed unpacker stream, which the simulator checks. |
| The transmit pipeline model keeps no flit in flight | It hands each flit and each control flit to the other side in the cycle it is made, and leaves out recovery and the ack timer's count (Replay chapter, section Model checking). A variant with late acks and NAKs passed in 689 s, over the five-minute limit, so it is not in `make model`. Its two counterexamples (T1, T2) are directed tests of the replay unit testbench (Replay chapter, section Directed tests). |
| The full seed sweep predates this revision's fixes | The 20-seed sweep below ran on the revision before them. Each fix was then run on new seeds of the tests it touches (table below), and the merged revision ran every random test on two more seeds (8500 and 8501), but not again on 20. |
| The test plan has no row for the B turn rule | B is now merged in turn by port, like R. An assertion in the host bridge bounds each owner's wait, and no test measures the B share. |
