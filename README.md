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
| Posted write payload share, host to link, both ports and directions busy, 8-flit and 100-flit round trip | 49.5 to 49.7% (known issue) | 85% | `make test ONLY='^perf_writes_rt(8\|100)_tx$'` |
| Posted write payload share, host to link, one port at a time, 8-flit and 100-flit round trip | 85.5 to 86.0% | 85% | `make test ONLY='^perf_host_writes_rt(8\|100)$'` |
| Posted write payload share with 1 flit in 100 uncorrectable, 8-flit round trip, link to host, both ports | 84.9 to 88.0% | 84% | `make test ONLY='^perf_writes_rt8_noisy$'` |
| The same, host to link, both ports | 49.5 to 49.7% (known issue) | 84% | `make test ONLY='^perf_writes_rt8_noisy_tx$'` |
| The same, host to link, one port at a time | 82.0 to 85.5% (known issue) | 84% | `make test ONLY='^perf_host_writes_rt8_noisy$'` |
| Posted write payload share with 1 flit in 100 uncorrectable, 100-flit round trip, link to host, both ports | 37.0 to 39.7% (known issue) | 84% | `make test ONLY='^perf_writes_rt100_noisy$'` |
| The same, host to link, both ports | 30.5 to 30.9% (known issue) | 84% | `make test ONLY='^perf_writes_rt100_noisy_tx$'` |
| The same, host to link, one port at a time | 42.0 to 49.4% (known issue) | 84% | `make test ONLY='^perf_host_writes_rt100_noisy$'` |
| Idle-link posted write, AXI accept to first PIPE beat | 21 cycles | 48 | `make test ONLY='^perf_latency$'` |
| Idle-link posted write, last received PIPE beat to AXI AW | 14 cycles | 40 | `make test ONLY='^perf_latency$'` |
| Last outstanding response after containment | at most 1,229 cycles | 2,000 | `make test ONLY='^(err_\|review_contain_)'` |
| The same with 32 reads and 512 beats outstanding on the port | 880 to 959 cycles | 2,000 | `make test ONLY='^review_contain_full_read_budget$'` |
| Other port's throughput over 12,000 cycles from the error, relative to before | 104.6 to 158.8% in the error tests, at least 97.2% in the review containment tests | 95% | `make test ONLY='^(err_\|review_contain_)'` |
| Use case 1, mixed traffic through the noisy channel, every TLP once and in order | passes, 100,013 to 101,792 payload flits per port and direction, 3.5 to 4 minutes a run | 100,000 flits | `make regress` (`uc1_long`, two seeds per build) |
| RTL line and branch coverage, procedural code, all passing tests | 98.6% and 98.1% | 90% | `make coverage` |
| Mutants killed, of 30 | 28, one proved equivalent, one waived | every row killed, proved or waived (at most two) | `make mutants` |
| Replay proofs at 3-bit sequence numbers | all proved, unbounded, but the ack timer resend bound (see known issues) | | `make formal` |
| Receive credit place invariant, posted and non-posted headers, and TLP starts and ends through the receive checker | proved, unbounded | | `make formal` |
| Tag ownership at 8 tags, transmit ordering table | no counterexample in 22 and 11 cycles | | `make formal` |
| Full design, slow corner, worst setup slack after fan-out buffering | +216.8 ps, no failing endpoint of 207,316 | no negative slack | `make synth` |
| The same by the synthesis estimate with wires and clock tree | +10.8 ps, in the unpacker's TLP start loop | no negative slack | `make synth` |
| Full design size | 823,491 cells, 201,400 um², 384 macros | | `make synth` |

Each test prints its figures as `MEASURE` lines in its log under `build/tests/`, and a figure that
misses its target fails the test. The ranges cover the listed seeds and, for the tests that pass,
two to four more. `uc1_long` is listed in `dv/tests/regress.txt`, outside CI, and its runs took
210 to 237 s each on the shared machine. The synthesis figures were taken on the RTL shortly
before the receive register stage of the replay engine was taken out again (see the known
issues), and `syn/README.rst` gives the layout results.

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
start state), `formal` (the proofs of `formal/README.rst` and their checkers in simulation) and `mutants` (the thirty
deliberate test bugs of `dv/mutants/table.tsv`). Outside CI, `make regress` runs every random test
of both builds on new seeds (see below), `make coverage` measures line, branch
and covergroup coverage under Verilator, `make model` runs the replay protocol models, `make synth`
synthesizes and times the full design and `make pnr` lays out one unit. Which tool runs each step is
in `tools/README.rst`.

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
| Host-to-link payload share of one port with errors is 82.0 to 85.5%, not 84% | The host slave takes a W beat in about 86% of cycles although the testbench offers one every cycle, so the clean share is only 85.5 to 86.0%, and each uncorrectable flit then costs two to three flit slots of new payload. `perf_host_writes_rt8_noisy` is listed as a known issue. |
| The other port's rate after containment is a coarse check | Every containment test gives port 1 a steady load of 512-byte requests, but port 0's random host requests still share the host slave with it. In the error tests two error-free windows of port 1 then differ by 91.6 to 109.7% (130.3% in one `err_silent_partner` run), while its rate rises by up to 58.8% once port 0 leaves the host slave, so only a large drop would fail. Only `review_contain_full_read_budget`, with nothing else on port 0, measures within 2.7%. The spread is measured by `make test SIM_RUN='... +spread_window' ONLY='^err_'`. |
| Coverage is not part of CI | One `make coverage` run took 58 minutes on a shared 8-core machine, mostly compiling the testbench twice under Verilator, which is over the half-hour CI aim. In that run `fec_single_byte` in the lite build hit the 1,800 s limit under Verilator (it passes in the simulator), and the covergroups had not been added yet, so no bin figures have been measured. |
| Coverage figures count procedural code only | Verilator counts no line outside procedural blocks, so continuous assignments and instance-only files are not in the 98.6%. |
| `make pnr` passes for the credit manager only | The replay engine's layout stops with router violations at the register-file macro pins and with hold repair at its buffer limit on paths from the block's ports (see `syn/README.rst`). A register stage in front of the hold buffer was tried for the hold paths and taken out again, because it turned two passing tests into failures whose cause was not found. No other unit has been laid out, and no routed netlist has been simulated from X. |
| One mutant waived | M17 changes only a reset value that is overwritten before any use; its equivalence proof did not finish (see `dv/mutants/waivers.txt`). |
| Credit overflow is seen late while the receive queues are stalled | The check runs when a TLP reaches the receive checker, so a partner that overflows while the DMA master is held off is flagged only once AXI moves again. |
| The transmit pipeline model keeps no flit in flight | It hands each flit and each control flit to the other side in the cycle it is made, and leaves out recovery and the ack timer's count (Replay chapter, section Model checking). Its two counterexamples are not yet directed tests. |
| The ack timer resend bound fails | When the ack timer expires in the cycle that a go-back NAK of a later sequence is taken, the transmitter goes back from that sequence, so older unacked flits wait one more timer period. Only a partner that NAKs beyond its own ack reaches it (`formal/known_issues.txt`). |
| Few seeds per test | CI runs most tests on one or two fixed seeds. `make regress SEEDS=20 JOBS=3` has so far run the containment, recovery, use case 1 and traffic tests (34 tests and builds) on 6 or 7 new seeds each (5000 to 5006), 267 runs, on a shared machine. Only `err_frozen_ack` failed (seed 5003: host writes to the contained port without B), and it passes since the containment drop fix. The containment, reset and recovery tests (19 in the default build and 5 in the lite build) then ran on seeds 6101 to 6103 and passed. Every other random test and build (78) ran on one new seed (5001) and passed. |
